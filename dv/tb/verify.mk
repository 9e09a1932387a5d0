# Error injection in the proof build, whose tag array is built from flops.
# This fragment sorts after tb.mk, so it registers its tests with tb_register.
$(call tb_register, \
  top_array_map_b2s4:b2s4:401:top_array_map \
  top_ecc_data_b2s4:b2s4:402:top_ecc_data \
  top_ecc_tag_b2s4:b2s4:403:top_ecc_tag \
  top_dr8_poison_round_trip_b2s4:b2s4:404:top_dr8_poison_round_trip \
  top_tag_stuck_b2s4:b2s4:405:top_tag_stuck \
  top_scrub_idle_b2s4:b2s4:406:top_scrub_idle \
  top_scrub_traffic_b2s4:b2s4:407:top_scrub_traffic \
  top_ecc_traffic_b2s4:b2s4:408:top_ecc_traffic)

# the victim register under rushed dirty evictions, and pairs of partial-word stores to one line
$(call tb_register, \
  top_victim_register_rush:default:411 \
  top_victim_register_rush_m4:m4:412:top_victim_register_rush \
  top_partial_write_pairs:default:413 \
  top_partial_write_pairs_min:min:414:top_partial_write_pairs)

# model-order bursts in the proof build, where one burst can touch two lines of one set, and bursts
# that meet a fill of their own set
$(call tb_register, \
  top_bursts_b2s4:b2s4:415:top_bursts \
  top_bursts_b2s4_2:b2s4:416:top_bursts \
  top_fill_same_set:default:419 \
  top_fill_same_set_b2s4:b2s4:420:top_fill_same_set)

# port 0's misses against four ports that keep the MSHRs of its bank full
$(call tb_register, \
  top_progress_starvation:default:417 \
  top_progress_starvation_m4:m4:418:top_progress_starvation)
