# Mutant runs

MUTANT_UNITS ?=
MUTANT_JOBS ?= 1
MUTANT_LINT_JOBS ?= 4

mutant_units = $(addprefix --unit ,$(MUTANT_UNITS))

# Run every row, or the rows of MUTANT_UNITS, and compare with the table
mutants:
	@dv/mutants/run --jobs $(MUTANT_JOBS) $(mutant_units)

# Apply and lint every row without running its test
mutants-check:
	@dv/mutants/run --check --jobs $(MUTANT_LINT_JOBS) $(mutant_units)

.PHONY: mutants mutants-check
