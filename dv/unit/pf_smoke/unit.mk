PF_SMOKE := dv/unit/pf_smoke
PF_SMOKE_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) $(PF_SMOKE)/tb_pf_smoke.sv

TESTS += pf_smoke pf_smoke_small pf_smoke_clear_timing pf_smoke_range_timing

test-pf_smoke:
	$(call sim_test,pf_smoke,tb_pf_smoke,$(PF_SMOKE_FILES),51,$(call sim_random_start,sbk_pf,51))

test-pf_smoke_small:
	$(call sim_test,pf_smoke_small,tb_pf_smoke,$(PF_SMOKE_FILES),52,\
	  -G NUM_BANKS=1 -G NUM_PARTITIONS=8 -G PF_STREAMS=4 $(call sim_random_start,sbk_pf,52))

# register timing of CNT_CLEAR and of a PF_CFG write against PF_ISSUED and the level register
test-pf_smoke_clear_timing:
	$(call sim_test,pf_smoke_clear_timing,tb_pf_smoke,$(PF_SMOKE_FILES),53,+clear_timing)

test-pf_smoke_range_timing:
	$(call sim_test,pf_smoke_range_timing,tb_pf_smoke,$(PF_SMOKE_FILES),54,+range_timing)
