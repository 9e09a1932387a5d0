# simulator, its Verilator-compatible build, synthesis, synthesis lint, equivalence, router
SIM := poppy
SIM_VERILATE := poppy verilate
SYNTH := gatesyn
SYNTH_LINT := gatesyn lint
EQCHECK := eqcheck
PNR := laypnr

SYNTH_THREADS ?= 2

# Layout estimate of synthesis, by the die it builds for: a unit laid out alone, or the whole block.
# The timing report of synthesis loads every net with a wire by its fan-out across the whole
# netlist's area, about 5.1 fF for each reader at the block's 71 mm2, where the estimate of a
# unit's small die counts 2 fF, and it times no buffer that the estimate leaves to layout. For the
# block, synthesis counts 6 fF for each reader, sizes every buffer tree for the netlist instead
# of leaving the trees with time to spare to placement (hand_over 0), and aims at 0.8 of the
# period, so that the netlist it writes meets its own report.
SYNTH_FIGURES_unit := pin_trees 16
SYNTH_FIGURES_block := pin_trees 16 wire_per_sink 6 hand_over 0 aim 0.8
SYNTH_SCOPE ?= unit

# a run ends at this many errors ($error or a failed assertion), so a failing run cannot fill the disk
SIM_ERROR_LIMIT ?= 10
# set to 1 to compile each testbench without running it (the build check of the mutant runner)
SIM_BUILD_ONLY ?=

# $(call sim_test,NAME,TOP,SOURCES[,SEED[,OPTIONS]])
# Compiles and runs a testbench. The test passes when the simulator exits 0 and the testbench
# printed a line that starts with PASS. With SIM_BUILD_ONLY it passes when the testbench compiles.
define sim_test
	@mkdir -p $(TEST_BUILD)/$(1)
	@$(SIM) sim $(3) --top $(2) --seed $(or $(4),1) $(5) \
	  $(if $(SIM_BUILD_ONLY),--lint-only,--stop-after-errors $(SIM_ERROR_LIMIT)) \
	  > $(TEST_BUILD)/$(1)/sim.log 2>&1; \
	  status=$$?; cat $(TEST_BUILD)/$(1)/sim.log; \
	  if [ $$status -ne 0 ]; then echo "$(1): simulator exit $$status"; exit 1; fi; \
	  $(if $(SIM_BUILD_ONLY),echo "$(1): built"; exit 0;) \
	  grep -q '^PASS' $(TEST_BUILD)/$(1)/sim.log || { echo "$(1): no PASS line"; exit 1; }
endef

# options for a netlist with the kit's cell models: functions only, without timing
SIM_GATE_OPTIONS = -nospecify

# $(call sim_random_start,MODULE,SEED): options for a start from random register contents
sim_random_start = --two-state=random:$(2) --two-state-module $(1)

# $(call synth_lint,TOP,PARAMETERS,FILE_LIST,MACRO_MODEL_FILES,MACRO_NAMES)
# Refuses latches, combinational loops and undriven or multiply driven nets.
synth_lint = $(SYNTH_LINT) --top $(1) --rules chip --no-latches $(addprefix -G ,$(2)) \
  $(addprefix --ours ,$(4)) $(addprefix --blackbox ,$(5)) -F $(3)

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR,STAGES,LIBERTY_FILES,LEF_FILES,DONT_USE,MACRO_NAMES[,PARAMETERS])
# A constraint that cannot be applied is only a warning of the tool (SDC-002), so it fails here.
# The run fails as well when timing is not met, after every report is written.
define synth_run
	@rm -rf $(4) && mkdir -p $(4)
	@started=$$(date +%s); \
	  sources="$(or $(SYNTH_SOURCES_ID),$$(git describe --always --dirty 2>/dev/null || echo unknown)), digest $$(cd $(dir $(2)) \
	    && grep -v -e '^\s*$$' -e '^\s*//' -e '^\s*#' $(notdir $(2)) | xargs cat | sha256sum | cut -c1-12)"; \
	  $(SYNTH) tools/synth.tcl top=$(1) file_list=$(2) sdc=$(3) out_dir=$(4) stages=$(5) \
	  threads=$(SYNTH_THREADS) libs="$(6)" lefs="$(7)" dont_use="$(8)" macros="$(9)" parameters="$(10)" \
	  figures="$(SYNTH_FIGURES_$(SYNTH_SCOPE))" \
	  2>&1 | tee $(4)/synth.log; \
	  status=$${PIPESTATUS[0]}; \
	  echo "run time $$(( $$(date +%s) - started )) s, $(SYNTH_THREADS) threads" >> $(4)/summary.txt; \
	  echo "sources $$sources" >> $(4)/summary.txt; \
	  cat $(4)/summary.txt; \
	  if grep -q 'SDC-002' $(4)/synth.log; then echo "synthesis: a constraint was not applied"; exit 1; fi; \
	  exit $$status
endef

# layout under OpenROAD-flow-scripts, with the router in place of openroad
FLOW_HOME ?= /opt/orfs/flow
PNR_EXE = $(shell command -v $(PNR))

# $(call pnr_run,CONFIG,WORK_DIR,NETLIST,TOP,NICKNAME,MACRO_NAMES,CORES)
# Runs the flow to the finished layout. The outer make's command-line variables are kept from it.
define pnr_run
	@test -n "$(PNR_EXE)" || { echo "layout: $(PNR) not found"; exit 1; }
	@mkdir -p $(2)
	MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
	  OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(3)) \
	  DESIGN_NAME=$(4) DESIGN_NICKNAME=$(5) MACROS="$(6)" NUM_CORES=$(7) finish \
	  > $(2)/flow.log 2>&1; status=$$?; tail -20 $(2)/flow.log; \
	  if [ $$status -ne 0 ]; then echo "layout $(5): flow exit $$status, see $(2)/flow.log"; exit 1; fi
endef

# $(call equiv_run,TOP,FILE_LIST,NETLIST,STAGES_DIR,LIBERTY_FILES,MACRO_NAMES,WORK_DIR[,PARAMETERS])
# Proves NETLIST equal to the RTL of TOP, with the macros compared at their pins. The tops of
# EQUIV_STRICT_TOPS run in mode strict, where registers pair one to one from the first frame. The
# others run in mode replace, where every power-up of the netlist must act as one of the RTL,
# because synthesis removes registers of theirs that it finds constant or equal to another, and
# those have no partner. The checker refuses inputs in its working folder and paths through links,
# so they are copied one folder below WORK_DIR. Only its exit 0 passes.
EQUIV_WALL_S ?= 3600
EQUIV_STRICT_TOPS ?= sbk_regs_layout sbk_umon_atd sbk_umon_ctr_layout sbk_wbuf_layout sbk_evict_layout sbk_pf_layout
equiv_mode = $(if $(filter $(1),$(EQUIV_STRICT_TOPS)),strict,replace)
define equiv_run
	@rm -rf $(7) && mkdir -p $(7)/in
	@cp $(3) $(7)/in/net.v
	@cp -r $(4) $(7)/in/stages
	@$(SYNTH) ref --top $(1) $(addprefix --lib ,$(5)) $(addprefix --blackbox ,$(6)) \
	  $(addprefix -G ,$(8)) --findings $(7)/in/findings.txt -o $(7)/in/ref.v \
	  $$(sed -e 's/[[:space:]]*$$//' -e '/^$$/d' -e '/^\/\//d' -e '/^#/d' -e 's#^\([^/]\)#$(dir $(2))\1#' $(2)) \
	  > $(7)/ref.log 2>&1 || { cat $(7)/ref.log; echo "equivalence $(1): no reference"; exit 1; }
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(5) | sed 's/, $$//')]"; \
	  echo "mode: $(call equiv_mode,$(1))"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'equivalence.log'"; } > $(7)/job.yaml
	@cd $(7) && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; tail -5 run.log; \
	  echo "equivalence $(1): exit $$status" | tee result.txt; exit $$status
endef
