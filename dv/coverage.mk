# line, branch and cover-property coverage of the top-level harness tests in a Verilator build

COV_DIR = $(abspath $(BUILD))/coverage
# the runs read a copy of the sources, so that a commit during the run cannot rebuild the harness
COV_TREE = $(COV_DIR)/tree
# the folder that tb.mk gives a Verilator build with coverage
COV_TB_BUILD = $(abspath $(BUILD))/tb/verilator-coverage
# harness builds whose tests are run, built side by side
COV_BUILDS ?= default m4 p8 min max b2s4 umon_b1 umon_s16
COV_JOBS ?= 3
# compile jobs of each build, which Verilator also takes as the number of files it groups its C++
# output into
COV_BUILD_JOBS ?= 2
COV_TIMEOUT ?= 1200
COV_MINIMUM := 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_DIRS = $(addprefix rtl/,port bank evict regs umon alloc engine pf common top)
# bound checkers and macro models are not design RTL
COV_EXCLUDED = rtl/checkers rtl/macros

cov_field = $(word $(2),$(subst :, ,$(1)))
COV_HARNESS = $(TB_TESTS) $(UMON_TESTS)
COV_RUNS = $(foreach t,$(COV_HARNESS),$(if $(filter $(call cov_field,$(t),2),$(COV_BUILDS)),$(call cov_field,$(t),1):$(call cov_field,$(t),2)))
COV_TESTS = $(foreach r,$(COV_RUNS),$(call cov_field,$(r),1))
COV_UNLISTED = $(filter-out top_model $(foreach t,$(COV_HARNESS),$(call cov_field,$(t),1)),$(filter top_%,$(TESTS)))

# make test TEST_COVERED_BUILDS="default min" leaves the harness tests of those builds to the coverage
# run of the same builds, which gives their result with the same bound checkers, but for the tests of
# TESTS_SIMULATOR, which keep a second run of each build in the other tool.
TEST_COVERED_BUILDS ?=
TESTS_SIMULATOR := \
  top_smoke \
  top_random \
  top_errors \
  top_reset_traffic \
  top_reset_access \
  top_alloc_commit_fill \
  top_smoke_min \
  top_random_min \
  top_alloc_commit_fill_min
TESTS_COVERED = $(filter-out $(TESTS_SIMULATOR),$(foreach t,$(COV_HARNESS),$(if $(filter $(call cov_field,$(t),2),$(TEST_COVERED_BUILDS)),$(call cov_field,$(t),1))))

COV_MAKE = MAKEFLAGS="BUILD=$(abspath $(BUILD)) TB_VERILATE=verilator TB_COVERAGE=1" $(MAKE) --no-print-directory

.PHONY: coverage coverage-build coverage-run
coverage:
	@$(MAKE) --no-print-directory coverage-build && $(MAKE) --no-print-directory coverage-run

# The builds can be made ahead, while other checks run, because they share nothing with them.
coverage-build:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_TREE)/rtl
	@test -z "$(strip $(COV_UNLISTED))" || { echo "coverage: no build known for $(COV_UNLISTED)"; exit 1; }
	@test -n "$(strip $(COV_RUNS))" || { echo "coverage: no tests in the builds $(COV_BUILDS)"; exit 1; }
	@started=$$(date +%s); \
	cp -a Makefile dv doc sw syn tools $(COV_TREE)/ && cp -a $(RTL)/. $(COV_TREE)/rtl/ || exit 1; \
	echo "coverage: $(words $(COV_RUNS)) tests of the builds $(COV_BUILDS), sources $$(git describe --always --dirty)" \
	  | tee $(COV_DIR)/sources.txt; \
	git status --porcelain -- Makefile $(RTL) dv sw tools >> $(COV_DIR)/sources.txt; \
	git diff HEAD -- Makefile $(RTL) dv sw tools > $(COV_DIR)/sources.diff; \
	$(COV_MAKE) -C $(COV_TREE) -j $(words $(COV_BUILDS)) TB_BUILD_JOBS=$(COV_BUILD_JOBS) \
	  $(foreach b,$(COV_BUILDS),$(COV_TB_BUILD)/$(b)/sbk_tb) || exit 1; \
	echo "coverage: built in $$(( $$(date +%s) - started )) s"

# the runs of the tests, on the builds of the source copy that coverage-build made
coverage-run:
	@test -f $(COV_DIR)/sources.txt || { echo "coverage: no source copy, run make coverage-build first"; exit 1; }
	@started=$$(date +%s); status=0; \
	for build in $(COV_BUILDS); do \
	  test -x $(COV_TB_BUILD)/$$build/sbk_tb || { echo "coverage: no $$build build, run make coverage-build"; exit 1; }; \
	  rm -f $(COV_TB_BUILD)/$$build/coverage-*.dat; \
	done; \
	\
	(cd $(COV_TREE) && MAKEFLAGS="BUILD=$(abspath $(BUILD)) TB_VERILATE=verilator TB_COVERAGE=1 TB_NO_REBUILD=1" \
	  python3 dv/run_tests.py --jobs $(COV_JOBS) --timeout $(COV_TIMEOUT) --known dv/known_issues.txt \
	  --logs $(COV_DIR)/logs --durations $(abspath $(BUILD))/coverage-durations.txt \
	  $(if $(wildcard $(TEST_MEASURED)),--measured $(TEST_MEASURED)) $(COV_TESTS)) \
	  > $(COV_DIR)/runs.txt 2>&1 || status=1; \
	grep -v -e '^PASS' -e '^BUILT' $(COV_DIR)/runs.txt; \
	dats=; runs=; \
	for run in $(COV_RUNS); do \
	  dat=$(COV_TB_BUILD)/$${run#*:}/coverage-$${run%%:*}.dat; \
	  if ! grep -q "^PASS   $${run%%:*} " $(COV_DIR)/runs.txt; then echo "coverage: $${run%%:*} failed, not counted"; \
	  elif [ -s $$dat ]; then dats="$$dats $$dat"; runs="$$runs $${run%%:*}=$$dat"; \
	  else echo "coverage: $${run%%:*} wrote no $$dat"; status=1; fi; \
	done; \
	if [ -z "$$dats" ] || ! verilator_coverage --write $(COV_DIR)/merged.dat $$dats > $(COV_DIR)/merge.log 2>&1; then \
	  echo "coverage: no merged data, see $(COV_DIR)/merge.log"; exit 1; fi; \
	\
	cd $(COV_TREE) || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null 2>&1 \
	  || { echo "coverage: annotation failed"; status=1; }; \
	python3 dv/coverage_summary.py $(COV_DIR)/merged.dat --dirs "$(COV_DIRS)" --excluded "$(COV_EXCLUDED)" \
	  --waivers $(COV_WAIVERS) --minimum $(COV_MINIMUM) --plan doc/verification.rst --out $(COV_DIR) \
	  --runs $$runs || status=1; \
	rm -f $$dats; \
	echo "coverage: runs and summary took $$(( $$(date +%s) - started )) s, files in $(COV_DIR)"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; else echo "coverage: line, branch and cover point targets met"; fi; \
	exit $$status
