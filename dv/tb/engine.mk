# Top-level tests of fault injection, the scoreboard, the engines, the error log and the counters.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_array_map:default:40 \
  top_array_map_min:min:41:top_array_map \
  top_line_atomic:default:42
TB_TESTS += \
  top_lock_relocate:default:43 \
  top_lock_all_ways:default:44 \
  top_lock_release_race:default:45 \
  top_lock_preload_vs_miss:default:46 \
  top_lock_suspend:default:47 \
  top_lock_other_partition:default:48 \
  top_lock_ranges:default:49 \
  top_maint_ops:default:50 \
  top_maint_traffic:default:51 \
  top_maint_set_way_outside:min:52 \
  top_maint_partition_mask:default:53 \
  top_maint_exclusive:default:54 \
  top_engine_random:default:55 \
  top_reset_engines:default:56
TB_TESTS += \
  top_ecc_data:default:60 \
  top_ecc_tag:default:61 \
  top_dr8_poison_round_trip:default:62 \
  top_tag_stuck:default:63 \
  top_scrub_idle:default:64 \
  top_scrub_traffic:default:65 \
  top_ecc_traffic:default:66 \
  top_dr6_tag_flip_fills_pending:m4:67 \
  top_scrub_every_way:default:1101 \
  top_scrub_every_way_interval8:default:1102 \
  top_scrub_every_way_b2s4:b2s4:1103:top_scrub_every_way
TB_TESTS += \
  top_counters:default:70 \
  top_irq_sources:default:71 \
  top_irq_sources_p8:p8:72:top_irq_sources
TB_TESTS += \
  top_engine_random_min:min:57:top_engine_random \
  top_scrub_traffic_min:min:68:top_scrub_traffic \
  top_irq_sources_min:min:73:top_irq_sources
