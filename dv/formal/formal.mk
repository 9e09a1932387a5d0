# proofs of the correctness invariants at the proof build

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 2

# each entry is a proof file and one of its tasks
FORMAL_CI := repl.ways4 repl.ways8 pipe.ci pipe.relocation port.ci
# longer runs outside CI: the pipeline and the port one step deeper
FORMAL_FULL := repl.ways4 repl.ways8 pipe.full pipe.relocation port.full
# the data unit: word 0 to the full depth in CI and the other words shorter, every word full outside
FORMAL_CI += data.word0 data.short1 data.short2 data.short3 data.short4 data.short5 data.short6
FORMAL_CI += data.short7 data.codec
FORMAL_FULL += data.word0 data.word1 data.word2 data.word3 data.word4 data.word5 data.word6
FORMAL_FULL += data.word7 data.codec
# the bank's answers to a port in issue order
FORMAL_CI += order.ci
FORMAL_FULL += order.ci
# one port answered within a bound by a bank model that answers in time
FORMAL_CI += port.progress
FORMAL_FULL += port.progress
# the bank's wait order and its arbiter, with a model of the frees, the arbiter's search order,
# which fair.arb assumes, and the fill source that takes no MSHR, which fair.alloc assumes
FORMAL_CI += fair.alloc fair.eb fair.arb fair.arb_order fair.fill
FORMAL_FULL += fair.alloc fair.eb fair.arb fair.arb_order fair.fill

.PHONY: formal formal-full formal-bugs

formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_CI)) \
	  && echo "formal: every proof passed" \
	  || { echo "formal: FAILED, see $(FORMAL_BUILD)/<proof>/logfile.txt"; exit 1; }

formal-full:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_FULL)) \
	  && echo "formal-full: every proof passed" \
	  || { echo "formal-full: FAILED, see $(FORMAL_BUILD)/<proof>/logfile.txt"; exit 1; }

# The sources are copied from $(RTL), so a proof can run against a copy of the design. Each task
# has its own copy of the proof file, because two tasks of one file may start together. Any status
# other than PASS (a counterexample, an undecided proof, a time-out or a solver error) fails, and
# so does a pass of a model that holds no assertion.
formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	  sed 's|^rtl rtl$$|rtl $(RTL)|' $(FORMAL_DIR)/$$proof.sby > $(FORMAL_BUILD)/$*.sby; \
	  started=$$(date +%s); \
	  sby -f -d $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.sby $$task > $(FORMAL_BUILD)/$*.log 2>&1; \
	  code=$$?; seconds=$$(( $$(date +%s) - started )); \
	  status=$$(cat $(FORMAL_BUILD)/$*/status 2>/dev/null || echo "no status"); \
	  asserts=$$(grep -cE 'cell .(assert|check) ' $(FORMAL_BUILD)/$*/model/design_prep.il 2>/dev/null); \
	  if [ $$code -eq 0 ] && [ "$${status%% *}" = PASS ] && [ "$${asserts:-0}" -gt 0 ]; then \
	    echo "formal: $* PASS in $$seconds s, $$asserts assertions"; \
	  else \
	    echo "formal: $* FAILED ($$status, exit code $$code, $${asserts:-0} assertions) after $$seconds s"; \
	    grep -E 'Assert failed|BMC failed|counterexample|trace|ERROR|TIMEOUT' $(FORMAL_BUILD)/$*.log | head -5; \
	    exit 1; \
	  fi

# Each deliberate test bug of the table must make its proof fail.
formal-bugs:
	@python3 $(FORMAL_DIR)/plant.py --table $(FORMAL_DIR)/bugs.tsv --rtl $(RTL) --build $(FORMAL_BUILD)/bugs
