BANK_TB := dv/unit/bank

# the bank's sources, read from the unit folder until the design file list names them
BANK_RTL := $(if $(shell grep -sqx 'bank/sbk_bank.sv' $(DESIGN_F) && echo listed),, \
  $(RTL)/bank/sbk_bank_pkg.sv \
  $(filter-out $(RTL)/bank/sbk_bank_pkg.sv,$(sort $(wildcard $(RTL)/bank/*.sv))))

BANK_TB_SOURCES := \
  $(BANK_TB)/sbk_bank_tb_order_pkg.sv \
  $(BANK_TB)/sbk_bank_tb_pkg.sv \
  $(BANK_TB)/sbk_bank_tb_env_pkg.sv \
  $(BANK_TB)/sbk_bank_tb_ctl_if.sv \
  $(BANK_TB)/sbk_bank_tb_test_pkg.sv \
  $(BANK_TB)/sbk_bank_tb_env.sv \
  $(BANK_TB)/sbk_bank_tb_ram_probe.sv \
  $(BANK_TB)/sbk_bank_tb.sv

# the bank's own checkers, until the checker file list names them
BANK_SVA := $(if $(shell grep -sqx 'checkers/sbk_bank_bind.sv' $(SVA_F) && echo listed),, \
  $(wildcard $(RTL)/checkers/sbk_bank_sva.sv $(RTL)/checkers/sbk_mshr_sva.sv $(RTL)/checkers/sbk_bank_bind.sv))

BANK_TB_FILES := -F $(DESIGN_F) $(BANK_RTL) -F $(MACROS_F) -F $(SVA_F) $(BANK_SVA) $(BANK_TB_SOURCES)

# builds: the default one bank of four, and the smallest (one bank, 8 ways, 4 MSHRs)
BANK_DEFAULT :=
BANK_SMALL := -G NUM_BANKS=1 -G BANK_INDEX=0 -G NUM_WAYS=8 -G MSHRS_PER_BANK=4

# $(call bank_test,NAME,BENCH_TEST,SEED,OPTIONS)
define bank_test
TESTS += bank_$(1)

test-bank_$(1):
	$$(call sim_test,bank_$(1),sbk_bank_tb,$$(BANK_TB_FILES),$(3),+test=$(2) +seed=$(3) $(4))
endef

$(eval $(call bank_test,basic,smoke,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr1,dr1,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr2,dr2,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr3,dr3,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr4,dr4,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr5,dr5,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr5_small,dr5,2,$(BANK_SMALL)))
$(eval $(call bank_test,dr6,dr6,1,$(BANK_SMALL)))
$(eval $(call bank_test,tag_stuck,tag_stuck,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,tag_uncorrectable,tag_uncorrectable,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,ecc_data,ecc_data,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,poison_merge,poison_merge,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,poison_merge_small,poison_merge,2,$(BANK_SMALL)))
$(eval $(call bank_test,dr10,dr10,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr11,dr11,1,$(BANK_DEFAULT) $(call sim_random_start,sbk_bank,11)))
$(eval $(call bank_test,dr11_small,dr11,2,$(BANK_SMALL) $(call sim_random_start,sbk_bank,12)))
$(eval $(call bank_test,hit_latency,hit_latency,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,excl,excl,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,lru,lru,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,lru_run,lru_run,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,lru_hazard,lru_hazard,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,bypass,bypass,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,dr2_small,dr2,2,$(BANK_SMALL)))
$(eval $(call bank_test,lru_small,lru,2,$(BANK_SMALL)))
$(eval $(call bank_test,bypass_small,bypass,2,$(BANK_SMALL)))
$(eval $(call bank_test,zero_strobe,zero_strobe,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,zero_strobe_small,zero_strobe,2,$(BANK_SMALL)))
$(eval $(call bank_test,rand_mix,rand_mix,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_mix_small,rand_mix,3,$(BANK_SMALL)))
$(eval $(call bank_test,rand_errors,rand_errors,4,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_masks,rand_masks,5,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_quota_small,rand_quota,6,$(BANK_SMALL)))
$(eval $(call bank_test,rand_oneway,rand_oneway,8,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_ecc,rand_ecc,7,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_ecc_small,rand_ecc,9,$(BANK_SMALL)))
$(eval $(call bank_test,preload,preload,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,preload_small,preload,2,$(BANK_SMALL)))
$(eval $(call bank_test,preload_mask_change,preload_mask_change,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,release,release,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,maint,maint,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,maint_small,maint,2,$(BANK_SMALL)))
$(eval $(call bank_test,scrub,scrub,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,scrub_slots,scrub_slots,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,scrub_slots_small,scrub_slots,2,$(BANK_SMALL)))
$(eval $(call bank_test,scrub_stuck_bit,scrub_stuck_bit,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_engine,rand_engine,10,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_engine_small,rand_engine,11,$(BANK_SMALL)))
$(eval $(call bank_test,rand_engine_ecc,rand_engine_ecc,12,$(BANK_DEFAULT)))
$(eval $(call bank_test,rand_engine_ecc_small,rand_engine_ecc,13,$(BANK_SMALL)))
$(eval $(call bank_test,pf_basic,pf_basic,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_basic_small,pf_basic,2,$(BANK_SMALL)))
$(eval $(call bank_test,pf_limits,pf_limits,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_limits_small,pf_limits,2,$(BANK_SMALL)))
$(eval $(call bank_test,pf_merge,pf_merge,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_fill_error,pf_fill_error,1,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_fill_error_small,pf_fill_error,2,$(BANK_SMALL)))
$(eval $(call bank_test,pf_rand,pf_rand,14,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_rand_small,pf_rand,15,$(BANK_SMALL)))
$(eval $(call bank_test,pf_rand_errors,pf_rand_errors,16,$(BANK_DEFAULT)))
$(eval $(call bank_test,pf_rand_errors_small,pf_rand_errors,17,$(BANK_SMALL)))

# the same bench built by Verilator, which the coverage run needs
# Its three runs take well under a second, so its C++ is compiled without optimization, which
# took a quarter off the build's CPU seconds.
TESTS += bank_verilator

BANK_VERILATOR_DIR := $(TEST_BUILD)/bank_verilator

test-bank_verilator:
	@mkdir -p $(BANK_VERILATOR_DIR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 -j 2 \
	  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
	  --top-module sbk_bank_tb $(BANK_TB_FILES) --Mdir $(BANK_VERILATOR_DIR)/obj -o tb \
	  > $(BANK_VERILATOR_DIR)/build.log 2>&1 || { tail -20 $(BANK_VERILATOR_DIR)/build.log; exit 1; }
	@for test in smoke dr1 dr4; do \
	  $(BANK_VERILATOR_DIR)/obj/tb +test=$$test +seed=1 > $(BANK_VERILATOR_DIR)/$$test.log 2>&1; \
	  status=$$?; cat $(BANK_VERILATOR_DIR)/$$test.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BANK_VERILATOR_DIR)/$$test.log; then \
	    echo "bank_verilator: $$test failed"; exit 1; fi; \
	done
	@echo "PASS bank_verilator: smoke, dr1 and dr4 under Verilator"
