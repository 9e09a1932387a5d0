# utility monitor and allocation engine tests of the top-level harness

# one bank with the most sampled sets, and four banks with the fewest at 8 ways
TB_PARAMS_umon_b1 := NUM_BANKS=1 UMON_SAMPLED_SETS=64
TB_PARAMS_umon_s16 := NUM_WAYS=8 UMON_SAMPLED_SETS=16
$(eval $(call tb_build,umon_b1))
$(eval $(call tb_build,umon_s16))

UMON_TESTS := \
  top_umon_counters:default:41 \
  top_umon_counters_max:max:42:top_umon_counters \
  top_umon_counters_min:min:43:top_umon_counters \
  top_umon_counters_p8:p8:44:top_umon_counters \
  top_umon_counters_b1:umon_b1:45:top_umon_counters \
  top_umon_counters_s16:umon_s16:46:top_umon_counters \
  top_dr7_sampling_all_banks:default:47 \
  top_dr7_sampling_all_banks_max:max:48:top_dr7_sampling_all_banks \
  top_alloc_epochs:default:49 \
  top_alloc_epochs_min:min:50:top_alloc_epochs \
  top_alloc_epochs_b2s4:b2s4:58:top_alloc_epochs \
  top_alloc_commit_fill:default:51 \
  top_alloc_commit_fill_min:min:52:top_alloc_commit_fill \
  top_perf_realloc_stall:default:53 \
  top_isolation_umon:default:54
$(foreach t,$(UMON_TESTS),$(eval $(call tb_test,$(call tb_field,$(t),1),$(call tb_field,$(t),2),$(call tb_field,$(t),3),$(call tb_field,$(t),4))))

# Long forms, run by make test-long and left out of make test. The test plan gives each one's
# reason and where the test now runs in CI.
TESTS_LONG += \
  top_umon_counters_max \
  top_umon_counters_p8 \
  top_umon_counters_b1 \
  top_umon_counters_s16 \
  top_alloc_epochs_b2s4

# Their simulator runs are long forms too, while CI runs each of them once in the coverage run of
# its harness build, which gives both its result and its coverage.
TESTS_LONG += \
  top_umon_counters \
  top_umon_counters_min \
  top_alloc_epochs \
  top_alloc_epochs_min \
  top_perf_realloc_stall \
  top_isolation_umon
