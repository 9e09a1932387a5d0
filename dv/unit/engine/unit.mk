ENGINE_TB := dv/unit/engine

# sources the shared file lists do not name yet are added here, and only those
ENGINE_RTL := $(RTL)/engine/sbk_eng_walk.sv $(RTL)/engine/sbk_eng_track.sv \
  $(RTL)/engine/sbk_eng_queue.sv $(RTL)/engine/sbk_lock.sv $(RTL)/engine/sbk_maint.sv \
  $(RTL)/engine/sbk_scrub.sv $(RTL)/checkers/sbk_port_queue_sva.sv \
  $(RTL)/checkers/sbk_engine_sva.sv $(RTL)/checkers/sbk_engine_bind.sv
ENGINE_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
ENGINE_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(ENGINE_LISTED),$(ENGINE_RTL)) \
  dv/unit/common/tb_random_pkg.sv $(ENGINE_TB)/tb_engine_pkg.sv $(ENGINE_TB)/tb_engine_bank.sv $(ENGINE_TB)/tb_engine.sv

ENGINE_MINIMA := -G NUM_BANKS=1 -G NUM_WAYS=8 -G NUM_PARTITIONS=8
ENGINE_MIXED := -G NUM_BANKS=2 -G NUM_WAYS=12 -G NUM_PARTITIONS=12
ENGINE_PROOF := -G NUM_BANKS=2 -G NUM_WAYS=4 -G SETS_PER_BANK=4 -G NUM_PARTITIONS=8

# $(call engine_test,NAME,BENCH_TEST,SEED[,OPTIONS])
define engine_test
TESTS += engine_$(1)

test-engine_$(1):
	$$(call sim_test,engine_$(1),tb_engine,$$(ENGINE_SIM_FILES),$(3),+test=$(2) +seed=$(3) $(4))
endef

# default build
$(eval $(call engine_test,preload,preload,1))
$(eval $(call engine_test,release,release,2))
$(eval $(call engine_test,lock_suspend,lock_suspend,3))
$(eval $(call engine_test,maint_range,maint_range,4))
$(eval $(call engine_test,maint_set_way,maint_set_way,5))
$(eval $(call engine_test,maint_partition,maint_partition,6))
$(eval $(call engine_test,maint_ignore,maint_ignore,7))
$(eval $(call engine_test,maint_clean_wait,maint_clean_wait,8))
$(eval $(call engine_test,scrub,scrub,9))
$(eval $(call engine_test,throughput,throughput,10))
$(eval $(call engine_test,init_hold,init_hold,11))
$(eval $(call engine_test,concurrent,concurrent,12))
$(eval $(call engine_test,reset,reset,16))

# other queue depths
$(eval $(call engine_test,concurrent_depth_2,concurrent,17,-G DEPTH=2))
$(eval $(call engine_test,concurrent_depth_8,concurrent,18,-G DEPTH=8))

# partition IDs 12 to 15 outside the build
$(eval $(call engine_test,lock_ignore,lock_ignore,13,-G NUM_PARTITIONS=12))

# smallest build and a mixed one, every test
$(eval $(call engine_test,all_minima,all,14,$(ENGINE_MINIMA)))
$(eval $(call engine_test,all_two_banks,all,15,$(ENGINE_MIXED)))

# the proof build of two banks of 4 sets and 4 ways, every test
$(eval $(call engine_test,all_proof,all,19,$(ENGINE_PROOF)))
