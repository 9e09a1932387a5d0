# Murphi models of the bank ordering and replay rules, run outside CI

MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_BUGS := $(sort $(wildcard $(MODEL_DIR)/bugs/*.sed))

.PHONY: model model-bugs model-checker

# The checker comes from the Debian package rumur, installed here when it is missing.
model-checker:
	@command -v rumur > /dev/null 2>&1 || { echo "model: installing the Debian package rumur"; \
	  apt-get install -y rumur > /dev/null 2>&1 || { apt-get update > /dev/null 2>&1 && apt-get install -y rumur > /dev/null 2>&1; }; } || true
	@command -v rumur > /dev/null 2>&1 || { echo "model: FAIL, the model checker rumur is not installed and apt-get could not install it"; exit 1; }

# The wide copies run a second size and drop the scenario covers of the committed one. The message model
# gets a second way. The pipeline gets two ways and three lines, and trades the engine operation, one
# buffer entry and one queue slot for a fourth request.
MODEL_MSG_WIDE := -e 's/^  WAYS: 1;$$/  WAYS: 2;/'
MODEL_PIPE_WIDE := -e 's/^  WAYS: 1;$$/  WAYS: 2;/' -e 's/^  LINES: 2;$$/  LINES: 3;/' \
  -e 's/^  REQUESTS: 3;$$/  REQUESTS: 4;/' -e 's/^  ENGINE_OPS: 1;$$/  ENGINE_OPS: 0;/' \
  -e 's/^  EB_ENTRIES: 2;$$/  EB_ENTRIES: 1;/' -e 's/^  QUEUE_DEPTH: 2;$$/  QUEUE_DEPTH: 1;/'

$(MODEL_BUILD)/%_wide.m: $(MODEL_DIR)/%.m
	mkdir -p $(MODEL_BUILD)
	sed $(if $(findstring pipe,$*),$(MODEL_PIPE_WIDE),$(MODEL_MSG_WIDE)) -e '/^-- scenarios that must be reached/,$$d' $< > $@
	test "$$(diff $< $@ | grep -c '^>')" -eq $(if $(findstring pipe,$*),6,1)

model: model-checker $(MODEL_BUILD)/sbk_msg_wide.m $(MODEL_BUILD)/sbk_pipe_wide.m
	$(MODEL_DIR)/check.sh $(MODEL_DIR)/sbk_msg.m $(MODEL_BUILD)
	$(MODEL_DIR)/check.sh $(MODEL_BUILD)/sbk_msg_wide.m $(MODEL_BUILD)
	$(MODEL_DIR)/check.sh $(MODEL_DIR)/sbk_pipe.m $(MODEL_BUILD)
	$(MODEL_DIR)/check.sh $(MODEL_BUILD)/sbk_pipe_wide.m $(MODEL_BUILD)

# Every deliberate test bug must be caught. Each lives only in a copy under the build folder.
MODEL_BUG_RESULTS := $(patsubst $(MODEL_DIR)/bugs/%.sed,$(MODEL_BUILD)/bugs/%.result,$(MODEL_BUGS))

model-bugs: model-checker $(MODEL_BUG_RESULTS)
	@cat $^

$(MODEL_BUILD)/bugs/%.result: $(MODEL_DIR)/bugs/%.sed $(MODEL_DIR)/plant.sh $(MODEL_DIR)/check.sh \
    $(MODEL_DIR)/sbk_msg.m $(MODEL_DIR)/sbk_pipe.m $(MODEL_BUILD)/sbk_msg_wide.m $(MODEL_BUILD)/sbk_pipe_wide.m
	mkdir -p $(MODEL_BUILD)/bugs
	$(MODEL_DIR)/plant.sh $< $(MODEL_BUILD)/bugs > $@.tmp || { cat $@.tmp; rm -f $@.tmp; exit 1; }
	mv $@.tmp $@

# Each counterexample test once against a copy of the design that carries a fault of its trace's kind
.PHONY: model-cex-faults

model-cex-faults:
	@python3 $(MODEL_DIR)/cex_faults.py --table $(MODEL_DIR)/cex_faults.csv --build $(BUILD)/cex_faults \
	  --jobs $(MUTANT_JOBS) $(if $(IDS),--ids $(IDS))
