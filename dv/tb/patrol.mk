# patrol corrections beside port reads, maintenance and reset
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_scrub_stuck_bit:default:1201 \
  top_scrub_stuck_bit_b2s4:b2s4:1202:top_scrub_stuck_bit \
  top_scrub_every_way_reads:default:1203 \
  top_scrub_every_way_reads_b2s4:b2s4:1204:top_scrub_every_way_reads \
  top_scrub_from_reset:default:1205 \
  top_scrub_from_reset_b2s4:b2s4:1206:top_scrub_from_reset
