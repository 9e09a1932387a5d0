REGS_TB := dv/unit/regs
REGS_RTL := $(RTL)/common/sbk_regs_pkg.sv $(RTL)/common/sbk_mask_if.sv $(RTL)/regs/sbk_perf.sv \
  $(RTL)/checkers/sbk_perf_sva.sv \
  $(RTL)/regs/sbk_mask.sv $(RTL)/regs/sbk_regs.sv $(RTL)/checkers/sbk_regs_sva.sv

# sources the shared file lists do not name yet are added here, and only those
REGS_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
REGS_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(REGS_LISTED),$(REGS_RTL)) $(REGS_TB)/tb_regs.sv

REGS_MINIMA := -GNUM_BANKS=1 -GNUM_WAYS=8 -GSETS_PER_BANK=4 -GMSHRS_PER_BANK=4 -GUMON_SAMPLED_SETS=16 -GNUM_PARTITIONS=8 \
  -GPF_STREAMS=4

TESTS += regs_reset_values regs_random_access regs_commit_race regs_error_log \
  regs_reset_mid_traffic regs_commands regs_status regs_umon_read regs_counters regs_prefetch regs_minima

test-regs_reset_values:
	$(call sim_test,regs_reset_values,tb_regs,$(REGS_SIM_FILES),31,+test=reset_values)

test-regs_random_access:
	$(call sim_test,regs_random_access,tb_regs,$(REGS_SIM_FILES),32,+test=random_access)

test-regs_commit_race:
	$(call sim_test,regs_commit_race,tb_regs,$(REGS_SIM_FILES),33,+test=commit_race)

test-regs_error_log:
	$(call sim_test,regs_error_log,tb_regs,$(REGS_SIM_FILES),34,+test=error_log)

test-regs_reset_mid_traffic:
	$(call sim_test,regs_reset_mid_traffic,tb_regs,$(REGS_SIM_FILES),35,+test=reset_mid_traffic)

test-regs_commands:
	$(call sim_test,regs_commands,tb_regs,$(REGS_SIM_FILES),37,+test=commands)

test-regs_status:
	$(call sim_test,regs_status,tb_regs,$(REGS_SIM_FILES),38,+test=status)

test-regs_umon_read:
	$(call sim_test,regs_umon_read,tb_regs,$(REGS_SIM_FILES),39,+test=umon_read)

test-regs_counters:
	$(call sim_test,regs_counters,tb_regs,$(REGS_SIM_FILES),40,+test=counters)

test-regs_prefetch:
	$(call sim_test,regs_prefetch,tb_regs,$(REGS_SIM_FILES),41,+test=prefetch)

# every test at the smallest build
test-regs_minima:
	$(call sim_test,regs_minima,tb_regs,$(REGS_SIM_FILES),36,$(REGS_MINIMA) +test=all)
