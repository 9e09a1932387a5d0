# Top-level tests of the stride prefetcher: its registers, stream coverage, the throttle over
# epochs, the miss entry limits, a failed prefetch fill, reset, random traffic and the
# performance targets with prefetching on.
# This fragment sorts before tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_pf_regs:default:1201 \
  top_pf_regs_b2s4:b2s4:1202:top_pf_regs \
  top_pf_stream:default:1211 \
  top_pf_stream_down:default:1212 \
  top_pf_stream_stride3:default:1213 \
  top_pf_throttle_rise:default:1221 \
  top_pf_throttle_fall:default:1222 \
  top_pf_limits_m4:m4:1231 \
  top_pf_fill_error:default:1241 \
  top_pf_reset:default:1251 \
  top_pf_random:default:1261 \
  top_pf_random_b2s4:b2s4:1262:top_pf_random \
  top_pf_random_m4:m4:1263:top_pf_random \
  top_pf_perf_hit_latency:default:1271 \
  top_pf_perf_hit_bw:default:1272 \
  top_pf_perf_miss_bw:default:1273 \
  top_pf_perf_isolation:default:1274 \
  top_pf_perf_progress:default:1275

# An epoch lasts at least 65,536 cycles, so each throttle test runs four of them. The rise test
# also brings a partition down from level 4, so the fall test is a long form, as is the progress
# run with prefetching.
TESTS_LONG += \
  top_pf_throttle_fall \
  top_pf_perf_progress

# meetings of a prefetch with other requests of its line
TB_TESTS += \
  top_pf_collide_read:default:1281 \
  top_pf_collide_write_partial:default:1282 \
  top_pf_collide_write_full:default:1283 \
  top_pf_collide_exclusive:default:1284 \
  top_pf_collide_preload:default:1285 \
  top_pf_collide_maint_range:default:1286 \
  top_pf_collide_maint_partition:default:1287 \
  top_pf_collide_mask_commit:default:1288 \
  top_pf_collide_no_way:default:1289 \
  top_pf_collide_scrub:default:1290
