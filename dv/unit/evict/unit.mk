EVICT_TB := dv/unit/evict

# sources the shared file lists do not name yet are added here, and only those
EVICT_RTL := $(RTL)/evict/sbk_wb_if.sv $(RTL)/evict/sbk_evict.sv $(RTL)/evict/sbk_dnm.sv \
  $(RTL)/checkers/sbk_evict_sva.sv $(RTL)/checkers/sbk_dnm_sva.sv $(RTL)/checkers/sbk_evict_bind.sv
EVICT_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
EVICT_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(EVICT_LISTED),$(EVICT_RTL)) $(EVICT_TB)/tb_evict.sv

# registers of both units start from random values
EVICT_RANDOM_START = $(call sim_random_start,sbk_evict,$(1)) --two-state-module sbk_dnm

# $(call evict_test,NAME,BENCH_TEST,SEED,BANKS[,OPTIONS])
define evict_test
TESTS += evict_$(1)

test-evict_$(1):
	$$(call sim_test,evict_$(1),tb_evict,$$(EVICT_SIM_FILES),$(3),-G NUM_BANKS=$(4) +test=$(2) +seed=$(3) $(5))
endef

# four banks
$(eval $(call evict_test,forward,forward,1,4))
$(eval $(call evict_test,partial,partial,1,4))
$(eval $(call evict_test,newest,newest,1,4))
$(eval $(call evict_test,reuse,reuse,1,4))
$(eval $(call evict_test,full,full,1,4))
$(eval $(call evict_test,errors,errors,1,4))
$(eval $(call evict_test,poison,poison,1,4))
$(eval $(call evict_test,bypass_poison,bypass_poison,1,4))
$(eval $(call evict_test,random,random,1,4))
$(eval $(call evict_test,random_poison,random_poison,2,4))
$(eval $(call evict_test,random_errors,random_errors,3,4))
$(eval $(call evict_test,random_stress,random_stress,4,4))
$(eval $(call evict_test,reset,reset,10,4,$(call EVICT_RANDOM_START,10)))
$(eval $(call evict_test,random_start,random,11,4,$(call EVICT_RANDOM_START,11)))

# one and two banks
$(eval $(call evict_test,reuse_one_bank,reuse,5,1))
$(eval $(call evict_test,full_one_bank,full,6,1))
$(eval $(call evict_test,random_stress_one_bank,random_stress,7,1))
$(eval $(call evict_test,full_two_banks,full,8,2))
$(eval $(call evict_test,bypass_poison_one_bank,bypass_poison,13,1))
$(eval $(call evict_test,random_stress_two_banks,random_stress,9,2))
$(eval $(call evict_test,reset_one_bank,reset,12,1,$(call EVICT_RANDOM_START,12)))

# bypass writes with every strobe clear
$(eval $(call evict_test,zero_strobes,zero_strobes,14,4))
$(eval $(call evict_test,zero_strobes_one_bank,zero_strobes,15,1))
