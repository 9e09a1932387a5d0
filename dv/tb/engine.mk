# Top-level tests of fault injection, the scoreboard, the engines, the error log and the counters.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_array_map:default:40 \
  top_array_map_min:min:41:top_array_map \
  top_line_atomic:default:42
