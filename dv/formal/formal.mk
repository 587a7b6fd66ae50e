# Formal proofs and their assertion runs in simulation

FORMAL_SRC := dv/formal
FORMAL_DIR := $(BUILD)/formal
FORMAL_UNITS := fifo merge ingest decide rec csr load inflight banks
FORMAL_UNITS += scrub writeback hist
FORMAL_UNITS += limit
FORMAL_UNITS += pair
FORMAL_TESTS := $(addprefix formal_,$(FORMAL_UNITS))

.PHONY: formal formal-proofs formal-simulation $(addprefix formal-,$(FORMAL_UNITS))

formal: formal-proofs formal-simulation

formal-proofs: $(addprefix formal-,$(FORMAL_UNITS))

# Run every task of a unit's proof; sby exits nonzero on a failed, unknown or timed-out task
$(addprefix formal-,$(FORMAL_UNITS)): formal-%:
	@echo "formal: sby, oph_formal_$*"
	@mkdir -p $(FORMAL_DIR)
	cd $(FORMAL_SRC) && sby --sequential -f oph_formal_$*.sby --prefix $(CURDIR)/$(FORMAL_DIR)/$*

# Run the same properties as concurrent assertions in the simulator, TEST_JOBS at a time
formal-simulation:
	@echo "formal: simulation tests $(FORMAL_TESTS)"
	$(MAKE) --no-print-directory simulation TEST="$(FORMAL_TESTS)" SEED=$(SEED)
