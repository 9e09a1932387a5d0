# Seed sweep of the random top-level tests, outside make test. Each run starts the harness with
# +seed and +verilator+seed at one seed of SWEEP_SEEDS, and the log holds one line per run.
# A sweep that is stopped and started again skips the runs that its log already holds.
SWEEP_SEEDS ?= 1001-1020
SWEEP_LOG ?= $(BUILD)/sweep/sweep.log
SWEEP_TIMEOUT ?= 1200
SWEEP_RUNS ?= \
  top_random:default top_random:min top_random:b2s4 \
  top_banks_random:default top_banks_random:b2s4 \
  top_dr11_random_initial_state:default top_dr11_random_initial_state:b2s4 \
  top_dr7_sampling_all_banks:default top_dr7_sampling_all_banks:max \
  top_release_mix:default top_release_mix:b2s4 \
  top_release_mix_kept:default top_release_mix_kept:b2s4 \
  top_engine_random:default top_engine_random:min top_engine_random:b2s4 \
  top_umon_counters:default top_umon_counters:b2s4 \
  top_alloc_commit_fill:min
sweep_builds = $(sort $(foreach r,$(SWEEP_RUNS),$(word 2,$(subst :, ,$(r)))))

.PHONY: seed-sweep
seed-sweep:
	@$(MAKE) --no-print-directory $(foreach b,$(sweep_builds),$(TB_BUILD)/$(b)/sbk_tb)
	@mkdir -p $(dir $(SWEEP_LOG))
	python3 dv/tb/seed_sweep.py --tb-build $(TB_BUILD) --seeds "$(SWEEP_SEEDS)" --jobs $(JOBS) \
	  --timeout $(SWEEP_TIMEOUT) --log $(SWEEP_LOG) $(SWEEP_RUNS)
