COMMON_TB := dv/unit/common
COMMON_SIM_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F)

TESTS += secded64 secded_tag secded_formal sram_1p sram_2p fifo

test-secded64:
	$(call sim_test,secded64,tb_secded64,$(COMMON_SIM_FILES) $(COMMON_TB)/tb_secded64.sv)

test-secded_tag:
	$(call sim_test,secded_tag,tb_secded_tag,$(COMMON_SIM_FILES) \
	  $(COMMON_TB)/secded_tag_bench.sv $(COMMON_TB)/tb_secded_tag.sv)

# proof over every data value, with the sources taken from $(RTL)
test-secded_formal:
	@mkdir -p $(TEST_BUILD)/secded_formal
	@sed 's|^rtl/|$(RTL)/|' $(COMMON_TB)/formal/secded.sby > $(TEST_BUILD)/secded_formal/secded.sby
	sby -f -d $(TEST_BUILD)/secded_formal/run $(TEST_BUILD)/secded_formal/secded.sby

# registers of the module under test start from random values
test-sram_1p:
	$(call sim_test,sram_1p,tb_sram_1p,$(COMMON_SIM_FILES) \
	  $(COMMON_TB)/sram_1p_bench.sv $(COMMON_TB)/tb_sram_1p.sv,1,$(call sim_random_start,sbk_sram_1p,11))

test-sram_2p:
	$(call sim_test,sram_2p,tb_sram_2p,$(COMMON_SIM_FILES) \
	  $(COMMON_TB)/sram_2p_bench.sv $(COMMON_TB)/tb_sram_2p.sv,1,$(call sim_random_start,sbk_sram_2p,12))

test-fifo:
	$(call sim_test,fifo,tb_fifo,$(COMMON_SIM_FILES) $(COMMON_TB)/fifo_bench.sv $(COMMON_TB)/tb_fifo.sv,1,\
	  $(call sim_random_start,sbk_fifo,13))
