# Top-level tests of requests that meet on one line: exclusive pairs against normal writes,
# maintenance and fills, relocations and writes, correction passes and writes, failing fills and
# the requests merged into them.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_collide_exclusive:default:601 \
  top_collide_exclusive_b2s4:b2s4:602:top_collide_exclusive \
  top_collide_maint_miss:default:603 \
  top_collide_maint_miss_b2s4:b2s4:604:top_collide_maint_miss \
  top_collide_relocate_write:default:605 \
  top_collide_relocate_write_b2s4:b2s4:606:top_collide_relocate_write \
  top_collide_correction_write:default:607 \
  top_collide_correction_write_b2s4:b2s4:608:top_collide_correction_write \
  top_collide_fill_error_merge:default:609 \
  top_collide_fill_error_merge_b2s4:b2s4:610:top_collide_fill_error_merge
TB_TESTS += \
  top_collide_invalidate_write:default:611 \
  top_collide_invalidate_write_b2s4:b2s4:612:top_collide_invalidate_write
