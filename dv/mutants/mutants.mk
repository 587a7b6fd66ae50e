# Mutation run, included from the top Makefile

MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900

.PHONY: mutants

# Run every mutant of the table against its test
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
		--build $(BUILD)/mutants $(if $(MUTANTS),--only $(MUTANTS))
