SHELL := /bin/bash
.DEFAULT_GOAL := help

RTL ?= rtl
BUILD ?= build
TEST_BUILD := $(BUILD)/test

DESIGN_F := $(RTL)/sbk_llc.f
MACROS_F := $(RTL)/sbk_macros_sim.f
SVA_F := $(RTL)/sbk_sva.f
TOP := sbk_llc
TOP_FILE := $(RTL)/top/sbk_llc.sv
LINT_WAIVERS := $(RTL)/lint_waivers.vlt

# macro models, read as library files so that no model becomes a top
MACRO_FILES := $(addprefix $(RTL)/,$(shell cat $(MACROS_F) 2>/dev/null))
MACRO_NAMES := $(basename $(notdir $(filter $(RTL)/macros/RM_%,$(MACRO_FILES))))

NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(if $(CI),$(NPROC),2)
# shared test builds compile with two jobs each
PREREQ_JOBS ?= $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 2 : 1 )))

include tools/tools.mk

# every fragment below dv/ appends to TESTS and defines test-NAME, and may append to TEST_PREREQS
# the builds that several of its tests share; a test it also appends to TESTS_LONG runs in
# make test-long instead of make test
TESTS :=
TESTS_LONG :=
TEST_PREREQS :=
FRAGMENTS := $(sort $(shell find dv -name '*.mk' 2>/dev/null))
include $(FRAGMENTS)

.PHONY: help lint test elab synth census mutants clean

help:
	@echo "make lint     Verilator and slang on the design at each build of LINT_BUILDS, and the generated register files"
	@echo "make test     every test in TESTS but those of TESTS_LONG (JOBS=$(JOBS)); make test-NAME runs one"
	@echo "              TEST_COVERED_BUILDS=\"default min\" also leaves out what the coverage run of those builds runs"
	@echo "make test-long  the tests of TESTS_LONG, the long forms left out of CI"
	@echo "make durations  copies the test durations of the last make test to $(TEST_MEASURED)"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net, in the top and in every layout wrapper"
	@echo "make lint-layout  the same synthesis lint on every layout unit's wrapper at its build"
	@echo "make model    protocol models (outside CI)"
	@echo "make synth    synthesis of the default build at the slow corner (outside CI)"
	@echo "make census   register bits and macros by unit and array, from the netlist of make synth"
	@echo "make mutants  planted faults against their tests (UNIT=name for one unit)"
	@echo "make formal   proofs of the invariants at the proof build (make formal-full: longer runs)"
	@echo "make clean    remove build/"

# lint

# Verilator's lint runs its whole optimizer, of which the dataflow passes took a third of the time.
# They only simplify logic, so lint leaves them out (-fno-dfg).
VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats -fno-dfg $(LINT_WAIVERS)
SLANG_LINT := slang --quiet -Werror

# builds of sbk_llc: the default, all minima, all maxima, three mixed ones and the proof build
LINT_BUILDS := default minima maxima one_bank_large four_banks_small two_banks proof
LINT_PARAMS_default :=
LINT_PARAMS_minima := NUM_BANKS=1 NUM_WAYS=8 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 NUM_PARTITIONS=8 \
  PF_STREAMS=4
LINT_PARAMS_maxima := NUM_BANKS=4 NUM_WAYS=16 MSHRS_PER_BANK=16 UMON_SAMPLED_SETS=64 NUM_PARTITIONS=16 \
  PF_STREAMS=8
LINT_PARAMS_one_bank_large := NUM_BANKS=1 NUM_WAYS=16 MSHRS_PER_BANK=16 UMON_SAMPLED_SETS=64 NUM_PARTITIONS=16 \
  PF_STREAMS=8
LINT_PARAMS_four_banks_small := NUM_BANKS=4 NUM_WAYS=8 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 NUM_PARTITIONS=8 \
  PF_STREAMS=4
LINT_PARAMS_two_banks := NUM_BANKS=2 NUM_WAYS=12 MSHRS_PER_BANK=8 UMON_SAMPLED_SETS=32 NUM_PARTITIONS=12 \
  PF_STREAMS=8
LINT_PARAMS_proof := NUM_BANKS=2 NUM_WAYS=4 SETS_PER_BANK=4 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 \
  NUM_PARTITIONS=8 PF_STREAMS=4

# shared leaves, each alone at the shapes the units use
LEAF_LINT := \
  sbk_secded64_dec \
  sbk_secded_tag_dec:TAG_ENTRY_W=31 \
  sbk_secded_tag_dec:TAG_ENTRY_W=33 \
  sbk_sram_1p:DEPTH=4096,WIDTH=576 \
  sbk_sram_1p:DEPTH=256,WIDTH=608 \
  sbk_sram_1p:DEPTH=24,WIDTH=512 \
  sbk_sram_1p:DEPTH=64,WIDTH=64 \
  sbk_sram_2p:DEPTH=256,WIDTH=64 \
  sbk_sram_2p:DEPTH=32,WIDTH=336 \
  sbk_sram_2p:DEPTH=512,WIDTH=336 \
  sbk_sram_2p:DEPTH=16,WIDTH=8 \
  sbk_fifo:DEPTH=1 \
  sbk_fifo:DEPTH=5

leaf_top = $(firstword $(subst :, ,$(1)))
leaf_params = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
comma := ,
LEAF_INDEXES := $(shell seq 1 $(words $(LEAF_LINT)))

# The top is linted once its file exists or the file list names it.
TOP_PRESENT := $(wildcard $(TOP_FILE))$(shell grep -sqx 'top/sbk_llc.sv' $(DESIGN_F) && echo listed)

LEAF_LINT_TARGETS := $(addprefix lint-leaf-,$(LEAF_INDEXES))
TOP_LINT_TARGETS := $(addprefix lint-top-,$(LINT_BUILDS))

# Each build is linted by Verilator and by slang in targets of their own, so that make -j runs them
# side by side.
lint: $(if $(TOP_PRESENT),lint-sva $(TOP_LINT_TARGETS),lint-no-top) $(LEAF_LINT_TARGETS) lint-registers
	@echo "lint: done"

# the generated header and register package against a fresh run of their generator on the table
lint-registers:
	@echo "lint: register header and package against sw/registers.csv"
	@python3 sw/gen_regs.py --check

lint-leaves: $(LEAF_LINT_TARGETS)

lint-no-top:
	@echo "lint: NOTE $(TOP_FILE) does not exist yet, so only the shared leaves were linted"

elab-no-top:
	@echo "elab: NOTE $(TOP_FILE) does not exist yet, so only the shared leaves were checked"

lint-leaf-%: lint-verilator-leaf-% lint-slang-leaf-%
	@true

lint-verilator-leaf-%:
	@echo "lint: Verilator $(call leaf_top,$(word $*,$(LEAF_LINT))) $(call leaf_params,$(word $*,$(LEAF_LINT)))"
	@$(VERILATOR_LINT) -F $(DESIGN_F) $(addprefix -v ,$(MACRO_FILES)) \
	  --top-module $(call leaf_top,$(word $*,$(LEAF_LINT))) \
	  $(addprefix -G,$(call leaf_params,$(word $*,$(LEAF_LINT))))

lint-slang-leaf-%:
	@echo "lint: slang $(call leaf_top,$(word $*,$(LEAF_LINT))) $(call leaf_params,$(word $*,$(LEAF_LINT)))"
	@$(SLANG_LINT) -F $(DESIGN_F) $(addprefix -v ,$(MACRO_FILES)) \
	  --top $(call leaf_top,$(word $*,$(LEAF_LINT))) \
	  $(addprefix -G,$(call leaf_params,$(word $*,$(LEAF_LINT))))

lint-top-%: lint-verilator-top-% lint-slang-top-%
	@true

lint-verilator-top-%:
	@echo "lint: Verilator $(TOP) $* build $(LINT_PARAMS_$*)"
	@$(VERILATOR_LINT) -F $(DESIGN_F) $(addprefix -v ,$(MACRO_FILES)) --top-module $(TOP) \
	  $(addprefix -G,$(LINT_PARAMS_$*))

lint-slang-top-%:
	@echo "lint: slang $(TOP) $* build $(LINT_PARAMS_$*)"
	@$(SLANG_LINT) -F $(DESIGN_F) $(addprefix -v ,$(MACRO_FILES)) --top $(TOP) \
	  $(addprefix -G,$(LINT_PARAMS_$*))

# the bound checkers with the design at its default build
lint-sva: lint-verilator-sva lint-slang-sva
	@true

lint-verilator-sva:
	@echo "lint: Verilator $(TOP) default build with the bound checkers"
	@$(VERILATOR_LINT) -F $(DESIGN_F) -F $(SVA_F) $(addprefix -v ,$(MACRO_FILES)) --top-module $(TOP)

lint-slang-sva:
	@echo "lint: slang $(TOP) default build with the bound checkers"
	@$(SLANG_LINT) -F $(DESIGN_F) -F $(SVA_F) $(addprefix -v ,$(MACRO_FILES)) --top $(TOP)

# test

# Shared builds of TEST_PREREQS are made first. The runner then makes each file that a test needs
# (a harness build) as a job of its own ahead of the tests behind it.
# Tests start longest first, by the durations of the last run in this build folder, else by those of
# TEST_MEASURED.
TEST_MEASURED := dv/test_durations.txt

test:
	@mkdir -p $(TEST_BUILD)/logs
	@if [ -n "$(strip $(TEST_PREREQS))" ]; then \
	  started=$$(date +%s); \
	  echo "test: shared builds $(strip $(TEST_PREREQS))"; \
	  $(MAKE) --no-print-directory -k -j$(PREREQ_JOBS) $(TEST_PREREQS) > $(TEST_BUILD)/logs/prereqs.log 2>&1 \
	    || echo "test: a shared build failed, see $(TEST_BUILD)/logs/prereqs.log"; \
	  echo "test: shared builds took $$(( $$(date +%s) - started )) s"; \
	fi
	@python3 dv/run_tests.py --jobs $(JOBS) --logs $(TEST_BUILD)/logs \
	  --durations $(TEST_BUILD)/durations.txt $(if $(wildcard $(TEST_MEASURED)),--measured $(TEST_MEASURED)) \
	  $(filter-out $(TESTS_LONG) $(TESTS_COVERED),$(TESTS))

# the long forms, with logs of their own
.PHONY: test-long
test-long:
	@test -z "$(filter-out $(TESTS),$(TESTS_LONG))" || { echo "test-long: not tests: $(filter-out $(TESTS),$(TESTS_LONG))"; exit 1; }
	@mkdir -p $(TEST_BUILD)/long-logs
	@python3 dv/run_tests.py --jobs $(JOBS) --logs $(TEST_BUILD)/long-logs \
	  --durations $(TEST_BUILD)/durations.txt $(if $(wildcard $(TEST_MEASURED)),--measured $(TEST_MEASURED)) \
	  $(TESTS_LONG)

# copies the durations of the last complete make test into TEST_MEASURED
.PHONY: durations
durations:
	@test -f $(TEST_BUILD)/durations.txt || { echo "durations: no durations, run make test first"; exit 1; }
	@{ echo "# seconds of wall clock and of CPU of each test and build, written by dv/run_tests.py in make test"; \
	  echo "# and copied here by make durations at sources $$(git describe --always --dirty)"; \
	  cat $(TEST_BUILD)/durations.txt; } > $(TEST_MEASURED)
	@echo "durations: $$(grep -vc '^#' $(TEST_MEASURED)) entries written to $(TEST_MEASURED)"

# synthesis lint and synthesis

ELAB_LEAF_TARGETS := $(addprefix elab-leaf-,$(LEAF_INDEXES))

# the default build and the proof build
ELAB_BUILDS := default proof

elab: $(if $(TOP_PRESENT),$(addprefix elab-top-,$(ELAB_BUILDS)) lint-layout,$(ELAB_LEAF_TARGETS) elab-no-top)
	@echo "elab: done"

elab-top-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) $* build $(LINT_PARAMS_$*)"
	@$(call synth_lint,$(TOP),$(LINT_PARAMS_$*),$(DESIGN_F),$(MACRO_FILES),$(MACRO_NAMES)) \
	  > $(BUILD)/elab/$(TOP)_$*.log 2>&1; status=$$?; cat $(BUILD)/elab/$(TOP)_$*.log; exit $$status

elab-leaf-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(call leaf_top,$(word $*,$(LEAF_LINT))) $(call leaf_params,$(word $*,$(LEAF_LINT)))"
	@$(call synth_lint,$(call leaf_top,$(word $*,$(LEAF_LINT))),$(call leaf_params,$(word $*,$(LEAF_LINT))),$(DESIGN_F),$(MACRO_FILES),$(MACRO_NAMES)) \
	  > $(BUILD)/elab/leaf-$*.log 2>&1; status=$$?; cat $(BUILD)/elab/leaf-$*.log; exit $$status

PDK_ROOT ?= /opt/pdk
STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SYNTH_TOP ?= $(TOP)
SYNTH_SDC ?= syn/sbk_llc.sdc
SYNTH_STAGES ?= syn/stages.txt
SYNTH_LIBS := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach m,$(MACRO_NAMES),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
# cells that the layout platform bars
SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SYNTH_LEFS := $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef \
  $(foreach m,$(MACRO_NAMES),$(SRAM_DIR)/lef/$(m).lef)

# the whole block's netlist, with the layout estimate of its own die
synth pnr-top-synth-run: SYNTH_SCOPE = block

synth:
	$(call synth_run,$(SYNTH_TOP),$(DESIGN_F),$(SYNTH_SDC),$(BUILD)/synth,$(SYNTH_STAGES),$(SYNTH_LIBS),$(SYNTH_LEFS),$(SYNTH_DONT_USE),$(MACRO_NAMES))

# register bits and macros by unit and array, from the netlist of the last make synth
census:
	@test -f $(BUILD)/synth/$(SYNTH_TOP).v || { echo "census: no netlist, run make synth first"; exit 1; }
	@python3 syn/register_census.py $(BUILD)/synth/$(SYNTH_TOP).v > $(BUILD)/synth/census.txt
	@cat $(BUILD)/synth/census.txt

# mutants

UNIT ?=
MUTANT_TIMEOUT ?= 900
MUTANT_JOBS ?= 2

mutants:
	@python3 dv/mutants/run.py --table dv/mutants/mutants.csv --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) $(if $(UNIT),--unit $(UNIT))

clean:
	rm -rf $(BUILD)

# layout, unit by unit (outside CI)

include syn/layout/units.mk

PNR_UNITS := $(or $(UNIT),$(LAYOUT_UNITS))
PNR_CORES ?= 3
LAYOUT_BUILD := $(BUILD)/layout
LAYOUT_CONFIG := syn/layout/config.mk
LAYOUT_STAGES := syn/layout/stages.txt
list_entries = $(shell sed -e 's/[[:space:]]*$$//' -e '/^$$/d' -e '/^\/\//d' -e '/^\#/d' $(1))
LAYOUT_SOURCES := $(addprefix $(RTL)/,$(filter-out top/sbk_llc.sv,$(call list_entries,$(DESIGN_F)))) \
  $(addprefix syn/layout/,$(call list_entries,syn/layout/layout.f))
# the flow's results and reports of one unit
layout_results = $(LAYOUT_BUILD)/$(1)/flow/results/ihp-sg13g2/$(1)/base
layout_netlist = $(LAYOUT_BUILD)/$(1)/synth/$(LAYOUT_TOP_$(1)).v

.PHONY: pnr pnr-top-synth pnr-top-sim

# Every unit is run even when one fails, PNR_JOBS units at a time. The summary fails on any
# missing figure.
PNR_JOBS ?= 1

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) --output-sync=target \
	  $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	if [ -z "$(UNIT)" ]; then \
	  $(MAKE) --no-print-directory pnr-top-synth || { echo "pnr: top-level synthesis missed timing or failed"; status=1; }; \
	  $(MAKE) --no-print-directory pnr-top-sim || status=1; \
	fi; \
	python3 syn/layout/summary.py --build $(LAYOUT_BUILD) $(PNR_UNITS) || status=1; \
	exit $$status

# synthesis, layout and equivalence of one unit
# A synthesis that misses timing still goes on to layout, which repairs with real wires.
pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-unit-prepare-$*
	@$(MAKE) --no-print-directory pnr-lint-$*
	@$(MAKE) --no-print-directory pnr-synth-$* || echo "layout $*: synthesis missed timing or failed"
	@test -s $(call layout_netlist,$*) || { echo "layout $*: no netlist"; exit 1; }
	@$(MAKE) --no-print-directory pnr-flow-$*
	@$(MAKE) --no-print-directory pnr-equiv-$* || echo "layout $*: equivalence not proved"
	@$(MAKE) --no-print-directory pnr-clean-$*

# Synthesis and the equivalence proof read a copy of the sources taken here, so that a tree
# changed during the run cannot pair the netlist with other sources. sources.txt names the copy.
pnr-unit-prepare-%:
	@rm -rf $(LAYOUT_BUILD)/$* && mkdir -p $(LAYOUT_BUILD)/$*/sources
	@cp --parents $(LAYOUT_SOURCES) $(LAYOUT_BUILD)/$*/sources/
	@printf 'sources/%s\n' $(patsubst /%,%,$(LAYOUT_SOURCES)) > $(LAYOUT_BUILD)/$*/files.f
	@echo "$$(git describe --always --dirty 2>/dev/null || echo unknown), digest $$(cd $(LAYOUT_BUILD)/$* \
	  && xargs cat < files.f | sha256sum | cut -c1-12)" > $(LAYOUT_BUILD)/$*/sources.txt
	@echo "$(or $(LAYOUT_BUILD_NAME_$*),default) $(LAYOUT_PARAMS_$*)" > $(LAYOUT_BUILD)/$*/build.txt

# large intermediate files, once the reports are kept
pnr-clean-%:
	@rm -rf $(LAYOUT_BUILD)/$*/flow/objects $(LAYOUT_BUILD)/$*/equivalence/in $(LAYOUT_BUILD)/$*/synth/stages
	@find $(call layout_results,$*) -type f ! -name 6_final.v ! -name '*.sdc' -delete

# A wrapper input left without a driver reaches synthesis as a constant, which removes the logic
# behind it from the layout and leaves the proof without an answer, so the unit stops here.
# $(call wrapper_lint,UNIT,FILE_LIST,LOG): the synthesis lint of a unit's wrapper at its build,
# which leaves its exit in status and shows the log when it fails
wrapper_lint = $(call synth_lint,$(LAYOUT_TOP_$(1)),$(LAYOUT_PARAMS_$(1)),$(2),$(MACRO_FILES),$(MACRO_NAMES)) \
  > $(3) 2>&1; status=$$?; if [ $$status -ne 0 ]; then cat $(3); fi

pnr-lint-%:
	@test -s $(LAYOUT_BUILD)/$*/sources.txt || { echo "layout $*: no source copy, run make pnr UNIT=$*"; exit 1; }
	@$(call wrapper_lint,$*,$(LAYOUT_BUILD)/$*/files.f,$(LAYOUT_BUILD)/$*/lint.log); \
	  if [ $$status -ne 0 ]; then echo "layout $*: wrapper lint failed"; fi; exit $$status

# every unit's wrapper, on the working tree
lint-layout: $(addprefix lint-layout-,$(LAYOUT_UNITS))
	@echo "lint-layout: done"

lint-layout-%:
	@mkdir -p $(LAYOUT_BUILD)/lint
	@printf '%s\n' $(abspath $(LAYOUT_SOURCES)) > $(LAYOUT_BUILD)/lint/files.f
	@$(call wrapper_lint,$*,$(LAYOUT_BUILD)/lint/files.f,$(LAYOUT_BUILD)/lint/$*.log); \
	  echo "lint-layout $*: exit $$status"; exit $$status

pnr-synth-%: SYNTH_SOURCES_ID = $(shell cut -d, -f1 $(LAYOUT_BUILD)/$*/sources.txt 2>/dev/null)
pnr-synth-%:
	@test -s $(LAYOUT_BUILD)/$*/sources.txt || { echo "layout $*: no source copy, run make pnr UNIT=$*"; exit 1; }
	$(call synth_run,$(LAYOUT_TOP_$*),$(LAYOUT_BUILD)/$*/files.f,$(SYNTH_SDC),$(LAYOUT_BUILD)/$*/synth,$(LAYOUT_STAGES),$(SYNTH_LIBS),$(SYNTH_LEFS),$(SYNTH_DONT_USE),$(MACRO_NAMES),$(LAYOUT_PARAMS_$*))

pnr-flow-%:
	$(call pnr_run,$(LAYOUT_CONFIG),$(LAYOUT_BUILD)/$*/flow,$(call layout_netlist,$*),$(LAYOUT_TOP_$*),$*,$(shell grep -ho 'RM_IHPSG13_[A-Za-z0-9_]*' $(call layout_netlist,$*) 2>/dev/null | sort -u),$(PNR_CORES))

pnr-equiv-%:
	$(call equiv_run,$(LAYOUT_TOP_$*),$(LAYOUT_BUILD)/$*/files.f,$(call layout_results,$*)/6_final.v,$(LAYOUT_BUILD)/$*/synth/stages,$(SYNTH_LIBS),$(MACRO_NAMES),$(LAYOUT_BUILD)/$*/equivalence,$(LAYOUT_PARAMS_$*))

# the same proof on the synthesized netlist, minutes ahead of the layout
pnr-equiv-synth-%:
	@test -s $(call layout_netlist,$*) || { echo "layout $*: no netlist, run make pnr-synth-$*"; exit 1; }
	$(call equiv_run,$(LAYOUT_TOP_$*),$(LAYOUT_BUILD)/$*/files.f,$(call layout_netlist,$*),$(LAYOUT_BUILD)/$*/synth/stages,$(SYNTH_LIBS),$(MACRO_NAMES),$(LAYOUT_BUILD)/$*/equivalence-synth,$(LAYOUT_PARAMS_$*))

# the top level at its smallest build, synthesized and simulated from unknown values with the
# kit's cell models
GLS_PARAMS := NUM_BANKS=1 NUM_WAYS=4 SETS_PER_BANK=4 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 NUM_PARTITIONS=8 \
  PF_STREAMS=4
GLS_BUILD := $(LAYOUT_BUILD)/top

GLS_COPY := $(GLS_BUILD)/sources
GLS_TB := dv/gls/sbk_llc_gls_tb.sv

# As for the units, synthesis and the netlist test read a copy of the sources taken here.
pnr-top-synth:
	@rm -rf $(GLS_BUILD) && mkdir -p $(GLS_COPY)
	@cp --parents $(addprefix $(RTL)/,$(call list_entries,$(DESIGN_F))) $(GLS_TB) $(GLS_COPY)/
	@printf 'sources/%s\n' $(addprefix $(RTL)/,$(call list_entries,$(DESIGN_F))) > $(GLS_BUILD)/files.f
	@echo "$$(git describe --always --dirty 2>/dev/null || echo unknown), digest $$(cd $(GLS_BUILD) \
	  && xargs cat < files.f | sha256sum | cut -c1-12)" > $(GLS_BUILD)/sources.txt
	$(MAKE) --no-print-directory pnr-top-synth-run SYNTH_SOURCES_ID="$$(cut -d, -f1 $(GLS_BUILD)/sources.txt)"

pnr-top-synth-run:
	$(call synth_run,$(TOP),$(GLS_BUILD)/files.f,$(SYNTH_SDC),$(GLS_BUILD)/synth,$(LAYOUT_STAGES),$(SYNTH_LIBS),$(SYNTH_LEFS),$(SYNTH_DONT_USE),$(MACRO_NAMES),$(GLS_PARAMS))

GLS_SOURCES := $(GLS_COPY)/$(RTL)/common/sbk_pkg.sv $(GLS_COPY)/$(RTL)/common/sbk_regs_pkg.sv \
  $(GLS_BUILD)/synth/$(TOP).v \
  $(addprefix -v ,$(MACRO_FILES) $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v) \
  $(GLS_COPY)/$(GLS_TB)

pnr-top-sim:
	@test -s $(GLS_BUILD)/synth/$(TOP).v || { echo "pnr-top-sim: no netlist, run make pnr-top-synth"; exit 1; }
	$(call sim_test,gls_top,sbk_llc_gls_tb,$(GLS_SOURCES),1,$(SIM_GATE_OPTIONS))
