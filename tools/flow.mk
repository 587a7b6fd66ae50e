# Tool rules for lint, elab, simulation and synthesis

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

MACRO_FILES := $(shell grep -v '^\s*\#' $(MACRO_LIST))
MACRO_NAMES := $(basename $(notdir $(MACRO_FILES)))
MACRO_LIBS := $(foreach macro,$(MACRO_NAMES),$(PLATFORM_LIB_DIR)/$(macro).lib)
ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth

.PHONY: $(addprefix lint-,$(SHIPPED_LANES)) $(addprefix elab-,$(SHIPPED_LANES))

# Lint with Verilator and slang, one shipped build at a time
lint: $(addprefix lint-,$(SHIPPED_LANES))

$(addprefix lint-,$(SHIPPED_LANES)): lint-%:
	@echo "lint: Verilator -Wall, NUM_LANES=$*"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) -f $(MACRO_LIST) \
		--top-module $(TOP) -GNUM_LANES=$*
	@echo "lint: slang, NUM_LANES=$*"
	slang -q -Werror -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP) -G NUM_LANES=$*

# Check drivers, loops and latches with gatesyn, macros as black boxes
elab: $(addprefix elab-,$(SHIPPED_LANES))

$(addprefix elab-,$(SHIPPED_LANES)): elab-%:
	@echo "elab: gatesyn lint --rules chip, NUM_LANES=$*"
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/lanes_$*.json
	gatesyn --run-record $(ELAB_DIR)/lanes_$*.json lint --top $(TOP) -G NUM_LANES=$* \
		--rules chip --no-latches \
		$(foreach file,$(MACRO_FILES),--ours $(file)) \
		$(foreach macro,$(MACRO_NAMES),--blackbox $(macro)) \
		-f $(RTL_LIST) 2>&1 | tee $(ELAB_DIR)/lanes_$*.log; \
	status=$${PIPESTATUS[0]}; \
	python3 tools/run_record.py $(ELAB_DIR)/lanes_$*.json $$status "elab NUM_LANES=$*"

# Run the registered tests in Poppy
simulation:
	python3 tools/run_tests.py --list $(TEST_LIST) --seed $(SEED) --build $(BUILD)/test \
		$(if $(TEST),--test $(TEST))

# Synthesize the full-size design at the slow corner
synth:
	@echo "synth: gatesyn, NUM_LANES=$(SYNTH_LANES), reports in $(SYNTH_DIR)"
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/run.json
	SYNTH_TOP=$(TOP) SYNTH_LANES=$(SYNTH_LANES) SYNTH_RTL_LIST=$(RTL_LIST) SYNTH_SDC=$(SDC) \
	SYNTH_LIBS="$(STD_CELL_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_OUT=$(SYNTH_DIR) SYNTH_THREADS=$(or $(SYNTH_THREADS),4) \
	gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl 2>&1 | tee $(SYNTH_DIR)/synth.log; \
	status=$${PIPESTATUS[0]}; \
	python3 tools/run_record.py $(SYNTH_DIR)/run.json $$status "synth NUM_LANES=$(SYNTH_LANES)"
	@grep -E "^(cells|registers|area|worst slack|total negative slack)" $(SYNTH_DIR)/summary.rpt
	@grep -h "FLOW-040" $(SYNTH_DIR)/synth.log
	@grep -E "fake(ram|regfile)" $(SYNTH_DIR)/cells.rpt
