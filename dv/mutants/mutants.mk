# Mutation run, included from the top Makefile

MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900
# Results file of a test run of the same tree, whose results of the named tests stand for their
# baseline runs; the tests it lacks get baseline runs of their own
MUTANT_BASELINE ?=

.PHONY: mutants

# Run every mutant of the table against its test, those of the longest tests first
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
		--build $(BUILD)/mutants $(if $(MUTANTS),--only $(MUTANTS)) \
		$(if $(MUTANT_BASELINE),--baseline-results $(MUTANT_BASELINE)) \
		--times $(BUILD)/test/times.txt --times tools/test_times.txt
