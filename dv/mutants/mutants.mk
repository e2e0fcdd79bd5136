# Mutant runs

MUTANT_UNITS ?=
MUTANT_JOBS ?= 1
MUTANT_LINT_JOBS ?= 4

# Units whose rows CI runs, each added once its own tests pass
MUTANT_CI_UNITS := ingress dirarray lookup tracker protocol evict csr
MUTANT_CI_JOBS ?= $(shell nproc)

mutant_units = $(addprefix --unit ,$(MUTANT_UNITS))

# Run every row, or the rows of MUTANT_UNITS, and compare with the table
mutants:
	@dv/mutants/run --jobs $(MUTANT_JOBS) $(mutant_units)

# Run the rows of the CI units after make test, one row per core, judging each test unmutated
# from the results that make test left. Each copy builds on one job, so a build may take longer
# than the time-out of a normal test build; MUTANT_BUILD_TIMEOUT replaces it.
MUTANT_BUILD_TIMEOUT ?= 3600

mutants-ci:
	@MUTANT_MAKE_JOBS=1 BUILD_JOBS=1 TEST_TIMEOUT=$(MUTANT_BUILD_TIMEOUT) \
	  dv/mutants/run --jobs $(MUTANT_CI_JOBS) --test-results $(TEST_DIR) \
	  $(addprefix --unit ,$(MUTANT_CI_UNITS))

# Apply and lint every row without running its test
mutants-check:
	@dv/mutants/run --check --jobs $(MUTANT_LINT_JOBS) $(mutant_units)

.PHONY: mutants mutants-ci mutants-check
