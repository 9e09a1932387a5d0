# Top-level smoke tests of the prefetcher: one partition prefetches under stride streams, and the
# prefetch counters are read right after CNT_CLEAR.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_pf_smoke:default:1301 \
  top_pf_smoke_b2s4:b2s4:1302:top_pf_smoke \
  top_pf_clear_timing:default:1303
