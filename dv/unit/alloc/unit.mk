ALLOC_TB := dv/unit/alloc
ALLOC_BUILD := $(BUILD)/unit/alloc

# the engine's sources that the design file list does not name yet, packages first
ALLOC_LISTED := $(addprefix $(RTL)/,$(shell cat $(DESIGN_F) $(SVA_F) 2>/dev/null))
ALLOC_RTL := $(wildcard $(RTL)/alloc/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard $(RTL)/alloc/*.sv))
ALLOC_SV := $(filter-out $(ALLOC_LISTED),$(ALLOC_RTL)) $(ALLOC_TB)/tb_alloc.sv
ALLOC_CPP := $(ALLOC_TB)/tb_alloc.cpp dv/model/sbk_model.cpp
ALLOC_DEPS := $(ALLOC_SV) $(ALLOC_CPP) $(wildcard dv/model/*.h) $(DESIGN_F) $(SVA_F) $(wildcard $(RTL)/*/*.sv)
ALLOC_VFLAGS := --cc --exe --build --build-jobs 2 -j 2 --top-module tb_alloc --assert \
  --x-assign unique --x-initial unique -Wno-fatal \
  -F $(DESIGN_F) -F $(SVA_F) $(addprefix -v ,$(MACRO_FILES))

# $(call alloc_build,NAME,NUM_WAYS,NUM_PARTITIONS)
define alloc_build
$(ALLOC_BUILD)/$(1)/tb_alloc: $(ALLOC_DEPS)
	@mkdir -p $(ALLOC_BUILD)/$(1)
	@echo "alloc: building $(1)"
	@$(SIM_VERILATE) $(ALLOC_VFLAGS) -GNUM_WAYS=$(2) -GNUM_PARTITIONS=$(3) -Mdir $(ALLOC_BUILD)/$(1)/obj \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model) -DALLOC_NUM_WAYS=$(2) -DALLOC_NUM_PARTITIONS=$(3)" \
	  $(ALLOC_SV) $(abspath $(ALLOC_CPP)) -o tb_alloc > $(ALLOC_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(ALLOC_BUILD)/$(1)/build.log; exit 1; }
	@cp $(ALLOC_BUILD)/$(1)/obj/tb_alloc $$@
endef

# $(call alloc_test,NAME,BUILD,SEED)
# With SIM_BUILD_ONLY the test passes once its bench is built, as the simulator's tests do.
define alloc_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(ALLOC_BUILD)/$(2)/tb_alloc
	$$(if $$(SIM_BUILD_ONLY),@echo "$(1): built",$(ALLOC_BUILD)/$(2)/tb_alloc +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3))
endef

$(eval $(call alloc_build,w16_p16,16,16))
$(eval $(call alloc_build,w8_p16,8,16))
$(eval $(call alloc_build,w16_p8,16,8))
$(eval $(call alloc_build,w8_p8,8,8))
$(eval $(call alloc_build,w4_p8,4,8))
$(eval $(call alloc_test,alloc_engine,w16_p16,1))
$(eval $(call alloc_test,alloc_engine_w8,w8_p16,2))
$(eval $(call alloc_test,alloc_engine_p8,w16_p8,3))
$(eval $(call alloc_test,alloc_engine_w8_p8,w8_p8,4))
$(eval $(call alloc_test,alloc_engine_w4,w4_p8,5))
