FRONTEND_TB := dv/unit/frontend

# checkers the shared list does not name yet are added here, and only those
FRONTEND_RTL := $(RTL)/checkers/sbk_handshake_sva.sv $(RTL)/checkers/sbk_port_sva.sv \
  $(RTL)/checkers/sbk_port_queue_sva.sv $(RTL)/checkers/sbk_port_rrb_sva.sv \
  $(RTL)/checkers/sbk_port_b_sva.sv $(RTL)/checkers/sbk_bank_arb_sva.sv \
  $(RTL)/checkers/sbk_rsp_router_sva.sv $(RTL)/checkers/sbk_xmon_sva.sv \
  $(RTL)/checkers/sbk_frontend_bind.sv
FRONTEND_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
FRONTEND_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(FRONTEND_LISTED),$(FRONTEND_RTL)) \
  dv/unit/common/tb_random_pkg.sv $(FRONTEND_TB)/tb_frontend_pkg.sv $(FRONTEND_TB)/tb_bank_model.sv \
  $(FRONTEND_TB)/tb_axi_master.sv $(FRONTEND_TB)/tb_frontend.sv

# registers of the front end start from random values
FRONTEND_RANDOM_START = $(call sim_random_start,sbk_frontend,$(1))

# $(call frontend_test,NAME,BENCH_TEST,SEED,BANKS,PARTITIONS[,OPTIONS])
define frontend_test
TESTS += frontend_$(1)

test-frontend_$(1):
	$$(call sim_test,frontend_$(1),tb_frontend,$$(FRONTEND_SIM_FILES),$(3),-G NUM_BANKS=$(4) -G NUM_PARTITIONS=$(5) +test=$(2) +seed=$(3) $(6))
endef

# default build, with partition IDs 12 to 15 out of range
$(eval $(call frontend_test,latency,latency,1,4,12))
$(eval $(call frontend_test,reads,reads,1,4,12))
$(eval $(call frontend_test,writes,writes,2,4,12))
$(eval $(call frontend_test,mixed,mixed,3,4,12))
$(eval $(call frontend_test,rejects,rejects,4,4,12))
$(eval $(call frontend_test,rrb_full,rrb_full,5,4,12))
$(eval $(call frontend_test,rrb_short,rrb_short,19,4,12))
$(eval $(call frontend_test,rrb_wrap,rrb_wrap,20,4,12))
$(eval $(call frontend_test,exclusive,exclusive,6,4,12))
$(eval $(call frontend_test,wrr,wrr,7,4,12))
$(eval $(call frontend_test,priority,priority,8,4,12))
$(eval $(call frontend_test,bandwidth,bandwidth,9,4,12))
$(eval $(call frontend_test,reset,reset,10,4,12,$(call FRONTEND_RANDOM_START,10)))
$(eval $(call frontend_test,random_start,mixed,11,4,12,$(call FRONTEND_RANDOM_START,11)))

# one and two banks, all sixteen and eight partitions
$(eval $(call frontend_test,mixed_one_bank,mixed,12,1,16))
$(eval $(call frontend_test,rejects_one_bank,rejects,13,1,16))
$(eval $(call frontend_test,exclusive_one_bank,exclusive,14,1,16))
$(eval $(call frontend_test,mixed_two_banks,mixed,15,2,8))
$(eval $(call frontend_test,reset_two_banks,reset,16,2,8,$(call FRONTEND_RANDOM_START,16)))
$(eval $(call frontend_test,part_errors_one_bank,part_errors,18,1,8))
$(eval $(call frontend_test,part_errors,part_errors,21,4,12))
$(eval $(call frontend_test,unblock,unblock,22,4,12))
$(eval $(call frontend_test,unblock_one_bank,unblock,23,1,16))
$(eval $(call frontend_test,rrb_successor,rrb_successor,24,4,12))
$(eval $(call frontend_test,all_seed_17,all,17,4,12))

# exclusive monitor alone, with checks and updates of every bank in one cycle
TESTS += frontend_xmon frontend_xmon_two_banks

test-frontend_xmon:
	$(call sim_test,frontend_xmon,tb_xmon,$(FRONTEND_SIM_FILES) $(FRONTEND_TB)/tb_xmon.sv,1,-G NUM_BANKS=4 +seed=1)

test-frontend_xmon_two_banks:
	$(call sim_test,frontend_xmon_two_banks,tb_xmon,$(FRONTEND_SIM_FILES) $(FRONTEND_TB)/tb_xmon.sv,2,-G NUM_BANKS=2 +seed=2)

# writes with every strobe clear
$(eval $(call frontend_test,zero_strobes,zero_strobes,25,4,12))
$(eval $(call frontend_test,zero_strobes_one_bank,zero_strobes,26,1,16))
