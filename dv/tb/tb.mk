TB_DIR := dv/tb
TB_MODEL_DIR := dv/model
# TB_VERILATE=verilator TB_COVERAGE=1 gives a Verilator build with line and
# branch coverage, and every run then writes coverage-NAME.dat beside it
TB_VERILATE ?= $(SIM_VERILATE)
TB_COVERAGE ?= 0
# the simulator's builds go to build/tb/sim, the others to a folder named after their command
TB_BUILD := $(BUILD)/tb/$(if $(filter $(SIM_VERILATE),$(TB_VERILATE)),sim,$(notdir $(firstword $(TB_VERILATE))))$(if $(filter 1,$(TB_COVERAGE)),-coverage)

TB_SRCS := $(wildcard $(TB_DIR)/*.cpp) $(TB_MODEL_DIR)/sbk_model.cpp
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h $(TB_MODEL_DIR)/*.h) sw/sbk_llc_regs.h \
  $(DESIGN_F) $(MACROS_F) $(SVA_F) $(wildcard $(RTL)/*/*.sv)
TB_CFLAGS := -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath $(TB_MODEL_DIR)) -I$(abspath sw)
# compile jobs of one build
TB_BUILD_JOBS ?= 2
# the model's run-once code stays unoptimized, which keeps a coverage build short
TB_VFLAGS := --cc --exe --build --build-jobs $(TB_BUILD_JOBS) -j 2 --top-module $(TOP) --assert \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
  --x-assign unique --x-initial unique -Wno-fatal +define+SBK_MACRO_DPI \
  -F $(DESIGN_F) -F $(SVA_F) $(addprefix -v ,$(MACRO_FILES))
# Verilator groups its C++ output into a file per compile job, since the compile of one large file
# is otherwise the length of the build
ifeq ($(notdir $(firstword $(TB_VERILATE))),verilator)
TB_VFLAGS += --output-groups $(TB_BUILD_JOBS)
endif
ifeq ($(TB_COVERAGE),1)
TB_VFLAGS += --coverage-line --coverage-user
tb_coverage_arg = +coverage=coverage-$(1).dat
endif

# builds: the default, 4 MSHRs per bank, 8 partitions, every parameter at its minimum, the
# largest sampled-set count, and the proof build of two banks of 4 sets and 4 ways
TB_BUILDS := default m4 p8 min max b2s4
TB_PARAMS_default :=
TB_PARAMS_m4 := MSHRS_PER_BANK=4
TB_PARAMS_p8 := NUM_PARTITIONS=8
TB_PARAMS_min := NUM_BANKS=1 NUM_WAYS=8 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 NUM_PARTITIONS=8 \
  PF_STREAMS=4
TB_PARAMS_max := UMON_SAMPLED_SETS=64
TB_PARAMS_b2s4 := NUM_BANKS=2 NUM_WAYS=4 SETS_PER_BANK=4 MSHRS_PER_BANK=4 UMON_SAMPLED_SETS=16 \
  NUM_PARTITIONS=8 PF_STREAMS=4

# Tests run in parallel and share a build, so the build runs under a lock,
# checks again inside it whether it is still out of date, and replaces the
# binary by a rename that a running test does not notice.
# TB_NO_REBUILD=1 runs the binary that is there and fails when there is none, so that a long run
# of many tests keeps the build it started with.
TB_NO_REBUILD ?= 0
define tb_build
ifeq ($(TB_NO_REBUILD),1)
$(TB_BUILD)/$(1)/sbk_tb:
	@test -x $$@ || { echo "tb: no harness at $$@ and TB_NO_REBUILD is 1"; exit 1; }
else
$(TB_BUILD)/$(1)/sbk_tb: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/$(1)
	@flock $(TB_BUILD)/$(1)/.lock $(MAKE) --no-print-directory tb-build-$(1)
endif

.PHONY: tb-build-$(1)
tb-build-$(1):
	@test -n "$(TB_VERILATE)" || { echo "tb: no simulator set (SIM_VERILATE)"; exit 1; }
	@if [ -x $(TB_BUILD)/$(1)/sbk_tb ] && [ -z "$$$$(find $(TB_DEPS) -newer $(TB_BUILD)/$(1)/sbk_tb)" ]; then \
	  exit 0; fi; \
	mkdir -p $(TB_BUILD)/$(1); echo "tb: building $(1) $(TB_PARAMS_$(1))"; \
	$(TB_VERILATE) $(TB_VFLAGS) $(addprefix -G,$(TB_PARAMS_$(1))) -Mdir $(TB_BUILD)/$(1)/obj \
	  -CFLAGS "$(TB_CFLAGS) $(addprefix -DSBK_,$(TB_PARAMS_$(1)))" $(abspath $(TB_SRCS)) \
	  -o sbk_tb > $(TB_BUILD)/$(1)/build.log 2>&1 || { tail -40 $(TB_BUILD)/$(1)/build.log; exit 1; }; \
	cp $(TB_BUILD)/$(1)/obj/sbk_tb $(TB_BUILD)/$(1)/sbk_tb.new && mv -f $(TB_BUILD)/$(1)/sbk_tb.new $(TB_BUILD)/$(1)/sbk_tb
endef
$(foreach b,$(TB_BUILDS),$(eval $(call tb_build,$(b))))

# the reference model against cases worked by hand from the specification
$(TB_BUILD)/model_test: $(TB_MODEL_DIR)/model_test.cpp $(TB_MODEL_DIR)/sbk_model.cpp $(wildcard $(TB_MODEL_DIR)/*.h)
	@mkdir -p $(TB_BUILD)
	$(CXX) -O1 -std=c++17 -Wall -Wextra -o $@ $(TB_MODEL_DIR)/model_test.cpp $(TB_MODEL_DIR)/sbk_model.cpp

TESTS += top_model
.PHONY: test-top_model
test-top_model: $(TB_BUILD)/model_test
	$(TB_BUILD)/model_test

# name, build, seed and, where it differs from the name, the test it runs; every run starts
# from a random initial state. TB_SEED=N runs a test on seed N in place of its own.
TB_SEED ?=
define tb_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(TB_BUILD)/$(2)/sbk_tb
	cd $(TB_BUILD)/$(2) && ./sbk_tb +test=$(or $(4),$(1)) +seed=$(or $(TB_SEED),$(3)) +verilator+rand+reset+2 \
	  +verilator+seed+$(or $(TB_SEED),$(3)) \
	  $(call tb_coverage_arg,$(1))
endef

# fragments of this folder that sort before this one add their tests to TB_TESTS
TB_TESTS += \
  top_smoke:default:1 \
  top_directed:default:2 \
  top_bursts:default:3 \
  top_exclusive:default:4 \
  top_regs:default:5 \
  top_errors:default:6 \
  top_random:default:7 \
  top_mask_commit:default:8 \
  top_isolation:default:9 \
  top_dr1_two_reads_same_line:default:10 \
  top_dr2_read_behind_eviction:default:11 \
  top_dr3_store_then_fill_one_way:default:12 \
  top_dr4_target_overflow:default:13 \
  top_dr10_all_banks_evict:default:14 \
  top_dr11_random_initial_state:default:15 \
  top_dr12_bypass_write_after_victim:default:16 \
  top_reset_traffic:default:17 \
  top_reset_access:default:18 \
  top_perf_hit_latency:default:19 \
  top_perf_hit_bw:default:20 \
  top_dr9_miss_bandwidth:default:21 \
  top_dr5_quota_one_random:m4:22 \
  top_dr9_miss_bandwidth_m4:m4:23 \
  top_part_range:p8:24 \
  top_regs_p8:p8:25 \
  top_smoke_min:min:26:top_smoke \
  top_directed_min:min:27:top_directed \
  top_random_min:min:28:top_random \
  top_smoke_max:max:29:top_smoke \
  top_smoke_b2s4:b2s4:30:top_smoke \
  top_random_b2s4:b2s4:31:top_random \
  top_dr11_random_initial_state_b2s4:b2s4:32:top_dr11_random_initial_state \
  top_engine_random_b2s4:b2s4:33:top_engine_random \
  top_umon_counters_b2s4:b2s4:34:top_umon_counters \
  top_regs_min:min:324:top_regs \
  top_regs_b2s4:b2s4:325:top_regs
tb_field = $(word $(2),$(subst :, ,$(1)))
tb_define = $(foreach t,$(1),$(eval $(call tb_test,$(call tb_field,$(t),1),$(call tb_field,$(t),2),$(call tb_field,$(t),3),$(call tb_field,$(t),4))))
$(call tb_define,$(TB_TESTS))

# a fragment that sorts after this one adds its tests with $(call tb_register,NAME:BUILD:SEED[:TEST] ...),
# which appends them to TB_TESTS and defines their targets
tb_register = $(eval TB_TESTS += $(1))$(call tb_define,$(1))
