PF_TB := dv/unit/pf

# sources the shared file lists do not name yet are added here, and only those
PF_RTL_ALL := $(sort $(wildcard $(RTL)/pf/*.sv))
PF_RTL := $(filter %_pkg.sv,$(PF_RTL_ALL)) $(filter-out %_pkg.sv,$(PF_RTL_ALL))
PF_SVA_ALL := $(sort $(wildcard $(RTL)/checkers/sbk_pf*.sv))
PF_SVA := $(filter-out %_bind.sv,$(PF_SVA_ALL)) $(filter %_bind.sv,$(PF_SVA_ALL))
PF_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
PF_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(PF_LISTED),$(PF_RTL) $(PF_SVA)) \
  +incdir+$(PF_TB) $(PF_TB)/tb_pf_model_pkg.sv $(PF_TB)/tb_pf.sv

# builds: banks, partitions and stream entries
PF_B4_P16_S8 := -G NUM_BANKS=4 -G NUM_PARTITIONS=16 -G PF_STREAMS=8
PF_B4_P8_S4 := -G NUM_BANKS=4 -G NUM_PARTITIONS=8 -G PF_STREAMS=4
PF_B1_P16_S4 := -G NUM_BANKS=1 -G NUM_PARTITIONS=16 -G PF_STREAMS=4
PF_B1_P8_S8 := -G NUM_BANKS=1 -G NUM_PARTITIONS=8 -G PF_STREAMS=8
PF_B2_P12_S6 := -G NUM_BANKS=2 -G NUM_PARTITIONS=12 -G PF_STREAMS=6
PF_B1_P8_S4 := -G NUM_BANKS=1 -G NUM_PARTITIONS=8 -G PF_STREAMS=4

# $(call pf_test,NAME,BENCH_TEST,SEED,BUILD[,OPTIONS])
define pf_test
TESTS += pf_$(1)

test-pf_$(1):
	$$(call sim_test,pf_$(1),tb_pf,$$(PF_SIM_FILES),$(3),$(4) +test=$(2) +seed=$(3) $(5))
endef

$(eval $(call pf_test,stride,stride,1,$(PF_B4_P16_S8)))
$(eval $(call pf_test,stride_b1_p8_s4,stride,2,$(PF_B1_P8_S4)))
$(eval $(call pf_test,repeat,repeat,3,$(PF_B4_P16_S8)))
$(eval $(call pf_test,repeat_b1_s4,repeat,4,$(PF_B1_P16_S4)))
$(eval $(call pf_test,streams,streams,5,$(PF_B4_P16_S8)))
$(eval $(call pf_test,streams_p8_s4,streams,6,$(PF_B4_P8_S4)))
$(eval $(call pf_test,streams_b1_p8,streams,7,$(PF_B1_P8_S8)))
$(eval $(call pf_test,ports,ports,8,$(PF_B4_P16_S8)))
$(eval $(call pf_test,ports_p8_s4,ports,9,$(PF_B4_P8_S4)))
$(eval $(call pf_test,ports_b1_s4,ports,10,$(PF_B1_P16_S4)))
$(eval $(call pf_test,ports_b2,ports,11,$(PF_B2_P12_S6)))
$(eval $(call pf_test,thresholds,thresholds,12,$(PF_B4_P16_S8)))
$(eval $(call pf_test,thresholds_b1_p8_s4,thresholds,13,$(PF_B1_P8_S4)))
$(eval $(call pf_test,rise_fall,rise_fall,14,$(PF_B4_P16_S8)))
$(eval $(call pf_test,rise_fall_b1_p8,rise_fall,15,$(PF_B1_P8_S8)))
$(eval $(call pf_test,clamp,clamp,16,$(PF_B4_P16_S8)))
$(eval $(call pf_test,clamp_p8_s4,clamp,17,$(PF_B4_P8_S4)))
$(eval $(call pf_test,saturation,saturation,18,$(PF_B4_P16_S8)))
$(eval $(call pf_test,saturation_p8_s4,saturation,19,$(PF_B4_P8_S4)))
$(eval $(call pf_test,counters,counters,20,$(PF_B4_P16_S8)))
$(eval $(call pf_test,counters_b1_p8,counters,21,$(PF_B1_P8_S8)))
$(eval $(call pf_test,counters_b2,counters,22,$(PF_B2_P12_S6)))
$(eval $(call pf_test,enable,enable,23,$(PF_B4_P16_S8)))
$(eval $(call pf_test,enable_b1_s4,enable,24,$(PF_B1_P16_S4)))
$(eval $(call pf_test,random,random,25,$(PF_B4_P16_S8)))
$(eval $(call pf_test,random_p8_s4,random,26,$(PF_B4_P8_S4)))
$(eval $(call pf_test,random_b1_s4,random,27,$(PF_B1_P16_S4)))
$(eval $(call pf_test,random_b1_p8,random,28,$(PF_B1_P8_S8)))
$(eval $(call pf_test,random_b2,random,29,$(PF_B2_P12_S6)))
$(eval $(call pf_test,random_start,random,30,$(PF_B4_P16_S8),$(call sim_random_start,sbk_pf,30)))
$(eval $(call pf_test,limit,limit,31,$(PF_B4_P16_S8)))
