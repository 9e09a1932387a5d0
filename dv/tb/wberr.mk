# Failed write-backs of dirty lines that ports wrote: evicted under traffic, with the error log,
# the counts, the interrupt and the later reads of those lines checked against the model, and a
# failed entry forwarded into the next miss of its line.
# This fragment sorts after tb.mk, so it registers its tests with tb_register.
$(call tb_register, \
  top_wb_error_traffic:default:531 \
  top_wb_error_traffic_2:default:532:top_wb_error_traffic \
  top_wb_error_traffic_b2s4:b2s4:533:top_wb_error_traffic \
  top_wb_error_traffic_b2s4_2:b2s4:534:top_wb_error_traffic \
  top_wb_error_forward:default:535 \
  top_wb_error_forward_b2s4:b2s4:536:top_wb_error_forward)
