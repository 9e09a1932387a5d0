# Top-level tests of poisoned merges, maintenance by set and way under traffic, dropped dirty
# data, suspended preloads and bank interleaving.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_poison_merge:default:301 \
  top_poison_merge_min:min:302:top_poison_merge
TB_TESTS += \
  top_maint_set_way_traffic:default:303 \
  top_maint_set_way_traffic_2:default:321:top_maint_set_way_traffic \
  top_maint_set_way_traffic_min:min:304:top_maint_set_way_traffic \
  top_maint_set_way_traffic_m4:m4:305:top_maint_set_way_traffic \
  top_maint_invalidate_dirty:default:306 \
  top_maint_invalidate_dirty_2:default:322:top_maint_invalidate_dirty \
  top_maint_invalidate_dirty_min:min:307:top_maint_invalidate_dirty
TB_TESTS += \
  top_lock_suspend_walk:default:308 \
  top_lock_suspend_walk_2:default:309:top_lock_suspend_walk \
  top_lock_suspend_walk_3:default:310:top_lock_suspend_walk \
  top_lock_suspend_walk_min:min:311:top_lock_suspend_walk \
  top_lock_suspend_walk_m4:m4:312:top_lock_suspend_walk \
  top_lock_suspend_walk_b2s4:b2s4:323:top_lock_suspend_walk
TB_TESTS += \
  top_banks_interleave:default:313 \
  top_banks_interleave_min:min:314:top_banks_interleave \
  top_banks_interleave_b2s4:b2s4:316:top_banks_interleave \
  top_banks_random:default:315 \
  top_banks_random_b2s4:b2s4:317:top_banks_random \
  top_banks_random_b2s4_2:b2s4:318:top_banks_random \
  top_line_atomic_b2s4:b2s4:320:top_line_atomic
