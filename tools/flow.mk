# Tool rules for lint, elab, simulation, synthesis, layout, netlist checks and coverage

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

MACRO_FILES := $(shell grep -v '^\s*\#' $(MACRO_LIST))
MACRO_NAMES := $(basename $(notdir $(MACRO_FILES)))
MACRO_LIBS := $(foreach macro,$(MACRO_NAMES),$(PLATFORM_LIB_DIR)/$(macro).lib)
ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth

TB_LINT_WAIVERS := dv/lint.vlt
TB_BENCHES := top engine load formal scrub ecc hist limit pair

TB_LINTS := $(foreach bench,$(TB_BENCHES),$(addprefix lint-tb-$(bench)-,$(SHIPPED_LANES)))

.PHONY: $(addprefix lint-,$(SHIPPED_LANES)) $(addprefix elab-,$(SHIPPED_LANES)) \
	$(addprefix lint-tb-,$(TB_BENCHES)) $(TB_LINTS)

# Lint with Verilator and slang, one shipped build at a time, then every testbench
# Each build and each testbench at each lane count is a target of its own, so that make -j
# spreads them over the cores, largest first. Verilator's lint pass takes the design through
# code generation, which at 32 lanes is most of the time of the step.
lint: $(filter %-$(firstword $(SHIPPED_LANES)),$(TB_LINTS)) $(addprefix lint-,$(SHIPPED_LANES)) \
	$(filter-out %-$(firstword $(SHIPPED_LANES)),$(TB_LINTS))

$(addprefix lint-,$(SHIPPED_LANES)): lint-%:
	@echo "lint: Verilator -Wall, NUM_LANES=$*"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) -f $(MACRO_LIST) \
		--top-module $(TOP) -GNUM_LANES=$*
	@echo "lint: slang, NUM_LANES=$*"
	slang -q -Werror -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP) -G NUM_LANES=$*

# Any warning that the testbench waivers do not name fails, at every shipped lane count
$(addprefix lint-tb-,$(TB_BENCHES)): lint-tb-%: $(addprefix lint-tb-%-,$(SHIPPED_LANES))

$(TB_LINTS): lint-tb-%:
	@echo "lint: Verilator -Wall, testbench dv/$(firstword $(subst -, ,$*)), NUM_LANES=$(lastword $(subst -, ,$*))"
	verilator --lint-only --quiet-stats -Wall --timing --timescale 1ps/1ps \
		$(LINT_WAIVERS) $(TB_LINT_WAIVERS) \
		-f dv/$(firstword $(subst -, ,$*))/tb.f $(wildcard dv/$(firstword $(subst -, ,$*))/*.c) \
		--top-module oph_tb_$(firstword $(subst -, ,$*)) -GNUM_LANES=$(lastword $(subst -, ,$*))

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

# Run the registered tests in Poppy, TEST_JOBS at a time, each on TEST_THREADS threads
# Compiled designs are kept in TEST_CACHE for the tests that share a bench and lane count; set it
# empty to keep none. The longest tests start first, by the times of the last run in the build
# folder, else by those of tools/test_times.txt. TEST_RESULTS names a file that collects each
# test's result. A test registered with a random start runs the instances of $(TOP) in two
# states from register values drawn from its seed.
TEST_JOBS ?= 4
TEST_THREADS ?= 1
TEST_CACHE ?= $(BUILD)/test/cache
TEST_RESULTS ?=

simulation:
	python3 tools/run_tests.py --list $(TEST_LIST) --seed $(SEED) --build $(BUILD)/test \
		--jobs $(TEST_JOBS) --threads $(TEST_THREADS) $(if $(TEST_CACHE),--cache $(TEST_CACHE)) \
		--times $(BUILD)/test/times.txt --times tools/test_times.txt --design $(TOP) \
		$(if $(TEST_RESULTS),--results $(TEST_RESULTS)) $(addprefix --test ,$(TEST))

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
	@echo "synth: largest driven nets into $(SYNTH_DIR)/fanout.rpt"
	python3 syn/fanout.py $(SYNTH_DIR)/$(TOP).v --top 12 > $(SYNTH_DIR)/fanout.rpt
	@grep -E "^(cells|registers|area|worst slack|total negative slack)" $(SYNTH_DIR)/summary.rpt
	@grep -h "FLOW-040" $(SYNTH_DIR)/synth.log
	@grep -E "fake(ram|regfile)" $(SYNTH_DIR)/cells.rpt

# Netlist checks at the reduced lane count
GATES_LANES ?= 2
GATES_DIR := $(BUILD)/gates
GATES_SYNTH_DIR := $(GATES_DIR)/synth
GATES_NETLIST := $(GATES_SYNTH_DIR)/$(TOP).v
NETLIST ?= $(GATES_NETLIST)
NETLIST_NAME := $(basename $(notdir $(NETLIST)))
EQUIV_DIR := $(GATES_DIR)/equiv/$(NETLIST_NAME)
EQUIV_WALL_S ?= 3000
EQUIV_LIBS := $(STD_CELL_LIBS)
ifeq ($(NETLIST),$(GATES_NETLIST))
EQUIV_HINTS ?= $(GATES_SYNTH_DIR)/stages
endif
RTL_FILES := $(shell grep -v '^\s*\#' $(RTL_LIST))

.PHONY: gates-synth equiv gates

# Synthesize the reduced build and keep the stages for the equivalence checker
gates-synth: $(GATES_NETLIST)

$(GATES_NETLIST): $(RTL_FILES) $(SDC) tools/synth.tcl tools/synth_stages.tcl
	@echo "gates-synth: gatesyn with stages, NUM_LANES=$(GATES_LANES), into $(GATES_SYNTH_DIR)"
	@mkdir -p $(GATES_SYNTH_DIR)
	@rm -rf $(GATES_SYNTH_DIR)/run.json $(GATES_SYNTH_DIR)/stages $@
	SYNTH_TOP=$(TOP) SYNTH_LANES=$(GATES_LANES) SYNTH_RTL_LIST=$(RTL_LIST) SYNTH_SDC=$(SDC) \
	SYNTH_LIBS="$(STD_CELL_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_OUT=$(GATES_SYNTH_DIR) SYNTH_STAGES=$(GATES_SYNTH_DIR)/stages \
	SYNTH_THREADS=$(or $(SYNTH_THREADS),4) \
	gatesyn --run-record $(GATES_SYNTH_DIR)/run.json tools/synth_stages.tcl 2>&1 \
		| tee $(GATES_SYNTH_DIR)/synth.log; \
	status=$${PIPESTATUS[0]}; \
	python3 tools/run_record.py $(GATES_SYNTH_DIR)/run.json $$status \
		"gates-synth NUM_LANES=$(GATES_LANES)" || { rm -f $@; exit 1; }
	@grep -E "^(cells|registers|area)" $(GATES_SYNTH_DIR)/summary.rpt

# Prove a netlist equal to the RTL, macros compared at their pins
# The equivalence checker refuses inputs in its working folder and paths through symbolic
# links, so the inputs are copied one folder below the job and it runs in the real folder.
# The stages of synthesis name the macros as library cells, which the boxes file shadows, so
# each stage gets the boxes appended. Without them the checker leaves the stages out. Large
# stages come packed with gzip, and the checker reads one gzip member and nothing behind it,
# so equiv_stages.py packs such a stage again with the boxes inside.
equiv: $(if $(filter $(GATES_NETLIST),$(NETLIST)),$(GATES_NETLIST))
	@echo "equiv: eqcheck, $(NETLIST) against the RTL at NUM_LANES=$(GATES_LANES)"
	@test -f $(NETLIST) || { echo "FAIL  equiv: no netlist $(NETLIST)"; exit 1; }
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in/lib

	@echo "equiv: writing the reference"
	gatesyn --run-record $(EQUIV_DIR)/ref.json ref --top $(TOP) -G NUM_LANES=$(GATES_LANES) \
		$(foreach macro,$(MACRO_NAMES),--blackbox $(macro)) \
		--findings $(EQUIV_DIR)/in/ref.findings -o $(EQUIV_DIR)/in/ref.v \
		$(RTL_FILES) $(MACRO_FILES) 2>&1 | tee $(EQUIV_DIR)/ref.log; \
	status=$${PIPESTATUS[0]}; \
	python3 tools/run_record.py $(EQUIV_DIR)/ref.json $$status "equiv reference NUM_LANES=$(GATES_LANES)"
	@grep -E "^(x|z|undriven|full_case|parallel_case|latch|async|init) " $(EQUIV_DIR)/in/ref.findings || true

	@echo "equiv: copying the netlist, hints and libraries"
	cp $(NETLIST) $(EQUIV_DIR)/in/net.v
	$(if $(EQUIV_HINTS),cp -r $(EQUIV_HINTS) $(EQUIV_DIR)/in/hints)
	$(if $(EQUIV_HINTS),python3 tools/equiv_stages.py $(EQUIV_DIR)/in/hints $(EQUIV_DIR)/in/ref.v.boxes)
	@for lib in $(EQUIV_LIBS); do \
		name=$$(basename $$lib .gz); \
		case $$lib in *.gz) gunzip -c $$lib > $(EQUIV_DIR)/in/lib/$$name ;; *) cp $$lib $(EQUIV_DIR)/in/lib/$$name ;; esac; \
	done
	sed -e "s|@TOP@|$(TOP)|" -e "s|@WALL@|$(EQUIV_WALL_S)|" \
		-e "s|@HINTS@|[$(if $(EQUIV_HINTS),'in/hints')]|" \
		-e "s|@LIBS@|[$$(cd $(EQUIV_DIR) && ls in/lib/*.lib | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g')]|" \
		tools/equiv_job.yaml > $(EQUIV_DIR)/job.yaml

	@echo "equiv: proving, at most $(EQUIV_WALL_S) s"
	cd $$(realpath $(EQUIV_DIR)) && { time eqcheck --config job.yaml; } 2>&1 | tee equiv.log; \
	status=$${PIPESTATUS[0]}; \
	case $$status in \
		0) echo "PASS  equiv: $(NETLIST) equals the RTL at NUM_LANES=$(GATES_LANES)" ;; \
		1) echo "FAIL  equiv: not equivalent, see $(EQUIV_DIR)/report.json" ;; \
		2) echo "FAIL  equiv: no answer within the budget" ;; \
		3) echo "FAIL  equiv: the netlist was refused" ;; \
		4) echo "FAIL  equiv: the job, a library or the reference was refused" ;; \
		*) echo "FAIL  equiv: the checker could not run (exit $$status)" ;; \
	esac; \
	exit $$status

# Run top-level tests on a netlist from X, with the cell models of the platform
# The tests use the register map alone and no RAM backdoor, which a flat netlist cannot serve.
GATES_SIM_DIR := $(GATES_DIR)/sim/$(NETLIST_NAME)
GATES_TESTS ?= smoke swap_direct_load swap_registers swap_races swap_write_hold ecc_walk \
	fence_offsets hist_control limit_writes ch2_edges
GATES_TEST ?=
GATES_RUN_TESTS := $(or $(GATES_TEST),$(GATES_TESTS))
GATES_SEED ?= 1
GATES_TIMEOUT_S ?= 1800
CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_MODEL_DIR)/*RVT*.v)) $(CELL_MODEL_DIR)/empty.v

gates: $(if $(filter $(GATES_NETLIST),$(NETLIST)),$(GATES_NETLIST))
	@echo "gates: Poppy, tests $(GATES_RUN_TESTS) at seed $(GATES_SEED) on $(NETLIST), NUM_LANES=$(GATES_LANES), four states"
	@test -f $(NETLIST) || { echo "FAIL  gates: no netlist $(NETLIST)"; exit 1; }
	@test -f $(CELL_MODEL_DIR)/empty.v || { echo "FAIL  gates: no cell models in $(CELL_MODEL_DIR)"; exit 1; }
	@mkdir -p $(GATES_SIM_DIR)

	@echo "gates: renaming the netlist top to oph_gates_netlist"
	sed -E 's/^module $(TOP)\b/module oph_gates_netlist/' $(NETLIST) > $(GATES_SIM_DIR)/netlist.v
	@test $$(grep -c '^module oph_gates_netlist\b' $(GATES_SIM_DIR)/netlist.v) -eq 1 \
		|| { echo "FAIL  gates: no module $(TOP) in $(NETLIST)"; exit 1; }

	@echo "gates: taking the top bench's file list without the RTL"
	grep -v '^-f $(RTL_LIST)$$' dv/top/tb.f > $(GATES_SIM_DIR)/top.f
	@test $$(grep -c '^-f $(RTL_LIST)$$' dv/top/tb.f) -eq 1 \
		|| { echo "FAIL  gates: dv/top/tb.f does not name $(RTL_LIST) once"; exit 1; }

	@failed=""; \
	for test in $(GATES_RUN_TESTS); do \
		run=$(GATES_SIM_DIR)/$${test}_$(GATES_SEED); \
		rm -rf $$run; \
		mkdir -p $$run; \
		echo "gates: $$test, generating the inputs into $$run"; \
		if ! python3 dv/top/gen.py --test $$test --seed $(GATES_SEED) --lanes $(GATES_LANES) \
			--out $$run > $$run/gen.log 2>&1; then \
			tail -5 $$run/gen.log; \
			echo "FAIL  gates: $$test inputs, see $$run/gen.log"; \
			failed="$$failed $$test"; \
			continue; \
		fi; \
		echo "gates: $$test, simulating for at most $(GATES_TIMEOUT_S) s, log in $$run/sim.log"; \
		{ time timeout $(GATES_TIMEOUT_S) poppy sim -nospecify -f dv/gates/tb.f -f $(GATES_SIM_DIR)/top.f \
			$(CELL_MODELS) $(GATES_SIM_DIR)/netlist.v $(sort $(wildcard dv/top/*.c)) \
			--top oph_tb_top --seed $(GATES_SEED) -G NUM_LANES=$(GATES_LANES) \
			+TEST=$$test +SEED=$(GATES_SEED) +DIR=$$run; } 2>&1 | tee $$run/sim.log; \
		status=$${PIPESTATUS[0]}; \
		if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $$run/sim.log \
			&& ! grep -q "TEST FAILED" $$run/sim.log \
			&& grep -q "^X CHECK PASSED" $$run/sim.log; then \
			echo "PASS  gates: $$test on $(NETLIST), control outputs known after reset"; \
		else \
			grep -E "^(TEST|X CHECK) " $$run/sim.log; \
			if [ $$status -eq 124 ]; then echo "gates: $$test timed out"; fi; \
			echo "FAIL  gates: $$test on $(NETLIST) (exit $$status), see $$run/sim.log"; \
			failed="$$failed $$test"; \
		fi; \
	done; \
	if [ -n "$$failed" ]; then \
		echo "FAIL  gates: failed on $(NETLIST):$$failed"; \
		exit 1; \
	fi; \
	echo "PASS  gates: $(GATES_RUN_TESTS) on $(NETLIST)"

# Lay out the reduced build with laypnr under OpenROAD-flow-scripts
# The flow copies in the gatesyn netlist as its own synthesis result (SYNTH_NETLIST_FILES). The
# later stages then run with that result marked as current (-o), so the flow never redoes it.
PNR_LANES := 2
PNR_CORES ?= 4
PNR_DIR := $(BUILD)/pnr
PNR_WORK := $(abspath $(PNR_DIR))
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(TOP)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(TOP)/base
PNR_LOGS := $(PNR_WORK)/logs/asap7/$(TOP)/base
# The port delays of the constraints count from a virtual clock, which laypnr aligns with the
# built clock tree at every step, so that the logic outside each port is clocked as late as the
# block's registers. The floorplan's hook turns the alignment on (align_clocks.tcl), and the
# later steps take it over with the database.
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
	SYNTH_NETLIST_FILES=$(PNR_WORK)/synth/$(TOP).v \
	PRE_FLOORPLAN_TCL=$(abspath tools/align_clocks.tcl)

.PHONY: pnr

pnr:
	@command -v laypnr > /dev/null || { echo "FAIL  pnr: laypnr is not on PATH"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL  pnr: no flow in FLOW_HOME"; exit 1; }
	@echo "pnr: gatesyn, NUM_LANES=$(PNR_LANES), into $(PNR_DIR)/synth"
	$(MAKE) --no-print-directory synth SYNTH_LANES=$(PNR_LANES) SYNTH_DIR=$(PNR_DIR)/synth
	@echo "pnr: laypnr under OpenROAD-flow-scripts, NUM_CORES=$(PNR_CORES), into $(PNR_DIR)"
	rm -rf $(addprefix $(PNR_DIR)/,logs objects reports results runtime.txt)
	start=$$(date +%s); \
	$(PNR_FLOW) synth && \
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
		2>&1 | tee $(PNR_DIR)/flow.log; \
	status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/runtime.txt; \
	echo "pnr: the flow took $$(cat $(PNR_DIR)/runtime.txt) s"; \
	exit $$status
	@echo "pnr: checking $(PNR_REPORTS)"
	@status=0; \
	signoff=$(PNR_REPORTS)/signoff.rpt; \
	drc=$(PNR_REPORTS)/5_route_drc.rpt; \
	route=$(PNR_LOGS)/5_2_route.json; \
	for file in $$signoff $$drc $$route; do \
		if [ ! -f $$file ]; then echo "FAIL  pnr: $$file is missing"; status=1; fi; \
	done; \
	number='^-?[0-9]+([.][0-9]+)?$$'; \
	if [ $$status -eq 0 ]; then \
		for corner in WC BC; do \
			for check in setup hold; do \
				slack=$$(awk -v key=$${check}_slack -v corner=$$corner \
					'$$1 == key && $$2 == corner {print $$3}' $$signoff); \
				if [[ ! "$$slack" =~ $$number ]]; then \
					echo "FAIL  pnr: worst $$check slack at $$corner not found"; status=1; \
				elif awk -v slack=$$slack 'BEGIN {exit !(slack < 0)}'; then \
					echo "FAIL  pnr: worst $$check slack at $$corner is $$slack ps"; status=1; \
				else \
					echo "pass  pnr: worst $$check slack at $$corner is $$slack ps"; \
				fi; \
			done; \
		done; \
		nets=$$(awk '$$1 == "signal_nets" {print $$2}' $$signoff); \
		routed=$$(awk '$$1 == "routed_nets" {print $$2}' $$signoff); \
		joined=$$(awk '$$1 == "design_is_routed" {print $$2}' $$signoff); \
		if [[ ! "$$nets" =~ ^[0-9]+$$ || ! "$$routed" =~ ^[0-9]+$$ || "$$nets" -eq 0 ]]; then \
			echo "FAIL  pnr: routed net count not found"; status=1; \
		elif [ "$$routed" -ne "$$nets" ] || [ "$$joined" != 1 ]; then \
			echo "FAIL  pnr: $$routed of $$nets nets routed, design_is_routed $$joined"; status=1; \
		else \
			echo "pass  pnr: $$routed of $$nets nets routed"; \
		fi; \
		listed=$$(grep -c '^ *violation type' $$drc); \
		counted=$$(grep -oE '"detailedroute__route__drc_errors": *[0-9]+' $$route \
			| grep -oE '[0-9]+$$'); \
		if [[ ! "$$counted" =~ ^[0-9]+$$ ]]; then \
			echo "FAIL  pnr: router DRC count not found in $$route"; status=1; \
		elif [ "$$listed" -ne 0 ] || [ "$$counted" -ne 0 ]; then \
			echo "FAIL  pnr: router DRC violations, $$counted counted, $$listed listed"; status=1; \
		else \
			echo "pass  pnr: no router DRC violations"; \
		fi; \
		grep -E '^(cells|macros|cell_area|macro_area|die_um|core_area|utilisation)' $$signoff; \
	fi; \
	exit $$status

# Measure line, branch and cover point coverage of the RTL with the CI tests in Verilator
# COVERAGE_LANES gives the lane counts that a bench's models are built at; its tests of other
# lane counts run on the first. The models left out (top at 1, 5, 17 and 32 lanes, engine at 3,
# 5, 17 and 32, load at 32, scrub at 32) hold no line, branch or cover point that the others
# lack, and their tests reach none there that the others miss: check that again when a generate
# block starts to depend on the lane count. Builds and runs share COVERAGE_JOBS cores, the
# top-level model with COVERAGE_TOP_BUILD_JOBS compilers and each other with
# COVERAGE_BUILD_JOBS. A number in the file COVERAGE_JOBS_FILE replaces the core count while the
# step runs. Models compile without optimization, for a short build, except those of the benches
# in COVERAGE_BENCH_C_FLAGS, whose runs take longer than an optimized build; the counts do not
# depend on it. The builds and runs are ordered by the times of the last run in the build folder,
# else by those of tools/coverage_times.txt.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_WAIVERS := dv/coverage_waivers.txt
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_TOP_BUILD_JOBS ?= $(COVERAGE_JOBS)
COVERAGE_JOBS_FILE ?=
COVERAGE_BENCH_C_FLAGS ?= hist:-O1 formal:-O1 limit:-O1
COVERAGE_LANES ?= top:2 engine:2 load:2,6 scrub:2
COVERAGE_TIMEOUT ?= 3600

.PHONY: coverage

coverage:
	@echo "coverage: Verilator models of the CI tests on $(COVERAGE_JOBS) cores, $(COVERAGE_TOP_BUILD_JOBS) compilers for the top-level model and $(COVERAGE_BUILD_JOBS) for each other, results in $(COVERAGE_DIR)"
	python3 tools/coverage.py --list $(TEST_LIST) --seed $(SEED) --build $(COVERAGE_DIR) \
		--waivers $(COVERAGE_WAIVERS) --jobs $(COVERAGE_JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
		--top-build-jobs $(COVERAGE_TOP_BUILD_JOBS) --timeout $(COVERAGE_TIMEOUT) \
		$(if $(COVERAGE_JOBS_FILE),--jobs-file $(COVERAGE_JOBS_FILE)) \
		$(addprefix --bench-c-flags ,$(COVERAGE_BENCH_C_FLAGS)) \
		$(addprefix --lanes ,$(COVERAGE_LANES)) --times-seed tools/coverage_times.txt
