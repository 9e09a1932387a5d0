# Top-level tests of poisoned merges, maintenance by set and way under traffic, dropped dirty
# data, suspended preloads and two-bank interleaving.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_poison_merge:default:301 \
  top_poison_merge_min:min:302:top_poison_merge
