# Ophiuroid-BDT

TOP := oph_top
RTL_LIST := rtl/oph.f
MACRO_LIST := rtl/macros.f
LINT_WAIVERS := rtl/lint.vlt
TEST_LIST := dv/tests.list
SDC := syn/oph_top.sdc
BUILD := build

# Shipped builds: NUM_LANES_FULL and NUM_LANES_REDUCED of oph_pkg
SHIPPED_LANES := 32 2
SYNTH_LANES := 32

# One test by name, or every test marked for CI
TEST ?=
SEED ?= 1

# ASAP7 slow corner for synthesis
PLATFORM_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STD_CELL_LIBS := \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: all lint elab test simulation model-test synth pnr coverage formal mutants clean

all: lint test elab

ifeq ($(TEST),)
test: simulation model-test
else
test: simulation
endif

model-test:
	@echo "model: pytest model/tests"
	python3 -m pytest -q model/tests

clean:
	rm -rf $(BUILD)

include tools/flow.mk

# Mutation runs and formal proofs
include dv/mutants/mutants.mk
include dv/formal/formal.mk
