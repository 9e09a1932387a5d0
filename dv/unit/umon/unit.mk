UMON_TB := dv/unit/umon

# sources the shared file lists do not name yet are added here, and only those
UMON_RTL := $(RTL)/umon/sbk_umon_pkg.sv $(RTL)/umon/sbk_umon_atd.sv $(RTL)/umon/sbk_umon_ctr.sv \
  $(RTL)/checkers/sbk_umon_sva.sv $(RTL)/checkers/sbk_umon_ctr_sva.sv $(RTL)/checkers/sbk_umon_bind.sv
UMON_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
UMON_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(UMON_LISTED),$(filter $(wildcard $(UMON_RTL)),$(UMON_RTL)))

# $(call umon_atd_test,NAME,BENCH_TEST,SEED,BANKS,SAMPLED_SETS[,OPTIONS])
define umon_atd_test
TESTS += umon_atd_$(1)

test-umon_atd_$(1):
	$$(call sim_test,umon_atd_$(1),tb_umon_atd,$$(UMON_SIM_FILES) $$(UMON_TB)/tb_umon_atd.sv,$(3),\
	  -G NUM_BANKS=$(4) -G UMON_SAMPLED_SETS=$(5) +test=$(2) +seed=$(3) $(6))
endef

# default build
$(eval $(call umon_atd_test,random,random,1,4,32))
$(eval $(call umon_atd_test,directed,directed,2,4,32))
$(eval $(call umon_atd_test,reset,reset,3,4,32,$(call sim_random_start,sbk_umon_atd,3)))

# every other build
$(eval $(call umon_atd_test,random_b4_s16,random,11,4,16))
$(eval $(call umon_atd_test,random_b4_s64,random,12,4,64))
$(eval $(call umon_atd_test,random_b2_s16,random,13,2,16))
$(eval $(call umon_atd_test,random_b2_s32,random,14,2,32))
$(eval $(call umon_atd_test,random_b2_s64,random,15,2,64))
$(eval $(call umon_atd_test,random_b1_s16,random,16,1,16))
$(eval $(call umon_atd_test,random_b1_s32,random,17,1,32))
$(eval $(call umon_atd_test,random_b1_s64,random,18,1,64))
$(eval $(call umon_atd_test,directed_b1_s64,directed,19,1,64))
$(eval $(call umon_atd_test,directed_b2_s16,directed,20,2,16))
$(eval $(call umon_atd_test,reset_b1_s64,reset,21,1,64,$(call sim_random_start,sbk_umon_atd,21)))

# the proof build, with fewer sets than the monitors sample
$(eval $(call umon_atd_test,random_proof,random,22,2,16,-G SETS_PER_BANK=4 -G NUM_PARTITIONS=8))
$(eval $(call umon_atd_test,directed_proof,directed,23,2,16,-G SETS_PER_BANK=4 -G NUM_PARTITIONS=8))

# lint and synthesis lint of both blocks at every build, from their own sources, with the checkers
UMON_BUILDS := 1:16 1:32 1:64 2:16 2:32 2:64 4:16 4:32 4:64
UMON_LINT_FILES := $(RTL)/common/sbk_pkg.sv $(RTL)/common/sbk_umon_if.sv $(RTL)/common/sbk_sram_2p.sv \
  $(RTL)/umon/sbk_umon_pkg.sv $(RTL)/umon/sbk_umon_atd.sv $(RTL)/umon/sbk_umon_ctr.sv
UMON_SVA_FILES := $(RTL)/checkers/sbk_umon_sva.sv $(RTL)/checkers/sbk_umon_ctr_sva.sv \
  $(RTL)/checkers/sbk_umon_bind.sv
umon_banks = $(word 1,$(subst :, ,$(1)))
umon_sampled = $(word 2,$(subst :, ,$(1)))

TESTS += umon_lint umon_elab

test-umon_lint:
	@set -e; for build in $(UMON_BUILDS); do \
	  params="-GNUM_BANKS=$${build%%:*} -GUMON_SAMPLED_SETS=$${build##*:}"; \
	  echo "lint: sbk_umon_atd $$params"; \
	  $(VERILATOR_LINT) $(UMON_LINT_FILES) $(UMON_SVA_FILES) $(addprefix -v ,$(MACRO_FILES)) \
	    --top-module sbk_umon_atd $$params; \
	  $(SLANG_LINT) $(UMON_LINT_FILES) $(UMON_SVA_FILES) $(addprefix -v ,$(MACRO_FILES)) \
	    --top sbk_umon_atd $$params; \
	done; \
	for banks in 1 2 4; do \
	  echo "lint: sbk_umon_ctr NUM_BANKS=$$banks"; \
	  $(VERILATOR_LINT) $(UMON_LINT_FILES) $(UMON_SVA_FILES) $(UMON_TB)/lint_umon_ctr.sv \
	    --top-module lint_umon_ctr -GNUM_BANKS=$$banks; \
	  $(SLANG_LINT) $(UMON_LINT_FILES) $(UMON_SVA_FILES) $(UMON_TB)/lint_umon_ctr.sv \
	    --top lint_umon_ctr -GNUM_BANKS=$$banks; \
	done; \
	echo "PASS umon_lint: sbk_umon_atd at 9 builds, sbk_umon_ctr at 3"

test-umon_elab:
	@mkdir -p $(TEST_BUILD)/umon_elab
	@printf '%s\n' $(abspath $(UMON_LINT_FILES)) > $(TEST_BUILD)/umon_elab/atd.f
	@printf '%s\n' $(abspath $(UMON_LINT_FILES) $(UMON_TB)/lint_umon_ctr.sv) > $(TEST_BUILD)/umon_elab/ctr.f
	@set -e; $(foreach build,$(UMON_BUILDS),\
	  echo "elab: sbk_umon_atd NUM_BANKS=$(call umon_banks,$(build)) UMON_SAMPLED_SETS=$(call umon_sampled,$(build))"; \
	  $(call synth_lint,sbk_umon_atd,NUM_BANKS=$(call umon_banks,$(build)) UMON_SAMPLED_SETS=$(call umon_sampled,$(build)),$(TEST_BUILD)/umon_elab/atd.f,$(MACRO_FILES),$(MACRO_NAMES)) \
	    > $(TEST_BUILD)/umon_elab/atd_$(subst :,_,$(build)).log 2>&1 \
	    || { cat $(TEST_BUILD)/umon_elab/atd_$(subst :,_,$(build)).log; exit 1; };) \
	$(foreach banks,1 2 4,\
	  echo "elab: sbk_umon_ctr NUM_BANKS=$(banks)"; \
	  $(call synth_lint,lint_umon_ctr,NUM_BANKS=$(banks),$(TEST_BUILD)/umon_elab/ctr.f,,) \
	    > $(TEST_BUILD)/umon_elab/ctr_$(banks).log 2>&1 \
	    || { cat $(TEST_BUILD)/umon_elab/ctr_$(banks).log; exit 1; };) \
	echo "PASS umon_elab: sbk_umon_atd at 9 builds, sbk_umon_ctr at 3"

# $(call umon_ctr_test,NAME,BENCH_TEST,SEED,BANKS[,OPTIONS])
define umon_ctr_test
TESTS += umon_ctr_$(1)

test-umon_ctr_$(1):
	$$(call sim_test,umon_ctr_$(1),tb_umon_ctr,$$(UMON_SIM_FILES) $$(UMON_TB)/tb_umon_ctr.sv,$(3),\
	  -G NUM_BANKS=$(4) +test=$(2) +seed=$(3) $(5))
endef

$(eval $(call umon_ctr_test,random,random,31,4))
$(eval $(call umon_ctr_test,epoch,epoch,32,4))
$(eval $(call umon_ctr_test,saturation,saturation,33,4))
$(eval $(call umon_ctr_test,reset,reset,34,4,$(call sim_random_start,sbk_umon_ctr,34)))
$(eval $(call umon_ctr_test,random_b2,random,35,2))
$(eval $(call umon_ctr_test,random_b1,random,36,1))
$(eval $(call umon_ctr_test,epoch_b1,epoch,37,1))
$(eval $(call umon_ctr_test,saturation_b2,saturation,38,2))
