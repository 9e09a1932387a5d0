BANK_SMOKE := dv/unit/bank_smoke

# the bank checkers, until the checker list names them
BANK_SMOKE_SVA := $(if $(shell grep -sqx 'checkers/sbk_bank_bind.sv' $(SVA_F) && echo listed),, \
  $(RTL)/checkers/sbk_bank_sva.sv $(RTL)/checkers/sbk_mshr_sva.sv $(RTL)/checkers/sbk_bank_bind.sv)

BANK_SMOKE_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) $(BANK_SMOKE_SVA) $(BANK_SMOKE)/tb_bank_smoke.sv

TESTS += bank_smoke bank_smoke_small

test-bank_smoke:
	$(call sim_test,bank_smoke,tb_bank_smoke,$(BANK_SMOKE_FILES),1,$(call sim_random_start,sbk_bank,21))

test-bank_smoke_small:
	$(call sim_test,bank_smoke_small,tb_bank_smoke,$(BANK_SMOKE_FILES),1,\
	  -G NUM_BANKS=1 -G NUM_WAYS=8 -G MSHRS_PER_BANK=4 $(call sim_random_start,sbk_bank,22))
