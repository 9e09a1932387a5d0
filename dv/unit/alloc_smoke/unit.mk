ALLOC_SMOKE := dv/unit/alloc_smoke
ALLOC_SMOKE_RTL := $(RTL)/alloc/sbk_alloc_pkg.sv $(RTL)/alloc/sbk_alloc_search.sv \
  $(RTL)/alloc/sbk_alloc_rank_node.sv $(RTL)/alloc/sbk_alloc_rank.sv $(RTL)/alloc/sbk_alloc.sv \
  $(RTL)/checkers/sbk_alloc_sva.sv $(RTL)/checkers/sbk_alloc_bind.sv

# sources the shared file lists do not name yet are added here, and only those
ALLOC_SMOKE_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
ALLOC_SMOKE_FILES := -F $(DESIGN_F) -F $(MACROS_F) -F $(SVA_F) \
  $(filter-out $(ALLOC_SMOKE_LISTED),$(ALLOC_SMOKE_RTL)) $(ALLOC_SMOKE)/tb_alloc_smoke.sv

TESTS += alloc_smoke alloc_smoke_small alloc_smoke_random alloc_smoke_random_small

test-alloc_smoke:
	$(call sim_test,alloc_smoke,tb_alloc_smoke,$(ALLOC_SMOKE_FILES),41,+test=all)

# eight ways and eight partitions
test-alloc_smoke_small:
	$(call sim_test,alloc_smoke_small,tb_alloc_smoke,$(ALLOC_SMOKE_FILES),42,\
	  -G NUM_WAYS=8 -G NUM_PARTITIONS=8 +test=small)

# random cases against the behavioural model in the testbench
test-alloc_smoke_random:
	$(call sim_test,alloc_smoke_random,tb_alloc_smoke,$(ALLOC_SMOKE_FILES),43,+test=random +epochs=300)

test-alloc_smoke_random_small:
	$(call sim_test,alloc_smoke_random_small,tb_alloc_smoke,$(ALLOC_SMOKE_FILES),44,\
	  -G NUM_WAYS=8 -G NUM_PARTITIONS=8 +test=random +epochs=300)
