# Release stress: every feature at once under the scoreboard, at the default build and the proof
# build. The kept form never empties the mask of a traffic partition. The long forms run
# past the first epoch end of the allocation engine.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_release_mix:default:501 \
  top_release_mix_b2s4:b2s4:502:top_release_mix \
  top_release_mix_kept:default:503 \
  top_release_mix_kept_2:default:504:top_release_mix_kept \
  top_release_mix_kept_3:default:1001:top_release_mix_kept \
  top_release_mix_kept_b2s4:b2s4:505:top_release_mix_kept \
  top_release_mix_kept_b2s4_2:b2s4:506:top_release_mix_kept \
  top_release_mix_long:default:511 \
  top_release_mix_long_b2s4:b2s4:512:top_release_mix_long \
  top_release_mix_kept_long:default:513 \
  top_release_mix_kept_long_b2s4:b2s4:514:top_release_mix_kept_long

TESTS_LONG += \
  top_release_mix_long \
  top_release_mix_long_b2s4 \
  top_release_mix_kept_long \
  top_release_mix_kept_long_b2s4

# exclusive pairs whose writes are bypass writes
TB_TESTS += \
  top_release_exclusive_bypass:default:507 \
  top_release_exclusive_bypass_b2s4:b2s4:508:top_release_exclusive_bypass

# OCC after an uncorrectable tag entry whose valid bit reads 0, in a full cache
TB_TESTS += \
  top_release_occ_after_tag_error_b2s4:b2s4:509:top_release_occ_after_tag_error
