# Top-level tests of a port's wait for an MSHR quota unit and for an eviction buffer entry.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_progress_quota:default:441 \
  top_progress_quota_m4:m4:442:top_progress_quota
TB_TESTS += \
  top_progress_eb:default:443 \
  top_progress_eb_m4:m4:444:top_progress_eb
