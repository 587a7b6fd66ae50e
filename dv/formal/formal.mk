# Formal proofs and their assertion runs in simulation

FORMAL_SRC := dv/formal
FORMAL_DIR := $(BUILD)/formal
FORMAL_UNITS := fifo merge ingest decide rec csr load inflight banks
FORMAL_UNITS += scrub writeback hist
FORMAL_UNITS += limit
FORMAL_UNITS += pair
FORMAL_TESTS := $(addprefix formal_,$(FORMAL_UNITS))

# The units with the longest tasks, which make -j starts first
FORMAL_FIRST := merge load csr writeback pair limit inflight banks

# Every task of every unit is a target of its own, formal-UNIT-TASK, so that make -j spreads the
# tasks over the cores; a unit whose .sby file lists no tasks is one target, formal-UNIT
formal_tasks = $(shell awk '/^\[/ {in_tasks = ($$0 == "[tasks]"); next} in_tasks && NF {print $$1}' \
	$(FORMAL_SRC)/oph_formal_$(1).sby)
FORMAL_ORDER := $(filter $(FORMAL_UNITS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_UNITS))
FORMAL_TARGETS := $(foreach unit,$(FORMAL_ORDER),\
	$(or $(addprefix formal-$(unit)-,$(call formal_tasks,$(unit))),formal-$(unit)))
FORMAL_TASK_TARGETS := $(filter-out $(addprefix formal-,$(FORMAL_UNITS)),$(FORMAL_TARGETS))

.PHONY: formal formal-proofs formal-simulation $(addprefix formal-,$(FORMAL_UNITS)) \
	$(FORMAL_TASK_TARGETS)

formal: formal-proofs formal-simulation

formal-proofs: $(FORMAL_TARGETS)

# Run every task of a unit's proof; sby exits nonzero on a failed, unknown or timed-out task
$(addprefix formal-,$(FORMAL_UNITS)): formal-%:
	@echo "formal: sby, oph_formal_$*"
	@mkdir -p $(FORMAL_DIR)
	cd $(FORMAL_SRC) && sby --sequential -f oph_formal_$*.sby --prefix $(CURDIR)/$(FORMAL_DIR)/$*

# Run one task of a unit's proof, into the same folder as the run of the whole unit
# Each task gets its folder by -d, which also holds its own status database. With --prefix the
# tasks of one unit would share one database, and tasks running side by side then fail on it.
$(FORMAL_TASK_TARGETS):
	@echo "formal: sby, oph_formal_$(word 2,$(subst -, ,$@)) task $(word 3,$(subst -, ,$@))"
	@mkdir -p $(FORMAL_DIR)
	cd $(FORMAL_SRC) && sby -f \
		-d $(CURDIR)/$(FORMAL_DIR)/$(word 2,$(subst -, ,$@))_$(word 3,$(subst -, ,$@)) \
		oph_formal_$(word 2,$(subst -, ,$@)).sby $(word 3,$(subst -, ,$@))

# Run the same properties as concurrent assertions in the simulator, TEST_JOBS at a time
formal-simulation:
	@echo "formal: simulation tests $(FORMAL_TESTS)"
	$(MAKE) --no-print-directory simulation TEST="$(FORMAL_TESTS)" SEED=$(SEED)
