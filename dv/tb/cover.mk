# Top-level tests written to reach cover points that no other test reached.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_cover_weights:default:80
