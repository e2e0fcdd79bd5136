# Mutant runs

MUTANT_UNITS ?=
MUTANT_DIR = $(abspath $(BUILD))/mutants

# Units whose rows CI runs, each added once its own tests pass
MUTANT_CI_UNITS := ingress dirarray lookup tracker protocol evict csr

# A copy builds on one job while other rows run beside it, so its builds get a longer time-out
MUTANT_BUILD_TIMEOUT ?= 3600

mutant_run = MUTANT_DIR=$(MUTANT_DIR) TEST_TIMEOUT=$(MUTANT_BUILD_TIMEOUT) dv/mutants/run
mutant_units = $(addprefix --unit ,$(1))
mutant_results = $(foreach test,$(shell dv/mutants/run --list-tests $(1)),\
  $(TEST_DIR)/$(test)/sim/results $(TEST_DIR)/$(test)/verilator/results)

# Run the rows of MUTANT_UNITS, or every row, after running their tests unmutated
mutants:
	@$(MAKE) --no-print-directory -k $(call mutant_results,$(call mutant_units,$(MUTANT_UNITS))) || true
	@$(mutant_run) --jobs $(JOBS) --test-results $(TEST_DIR) $(call mutant_units,$(MUTANT_UNITS))

# Run the rows of the CI units after make test, which left the unmutated results of their tests
mutants-ci:
	@$(mutant_run) --jobs $(JOBS) --test-results $(TEST_DIR) $(call mutant_units,$(MUTANT_CI_UNITS))

# Apply and lint every row without running its test
mutants-check:
	@$(mutant_run) --check --jobs $(JOBS) $(call mutant_units,$(MUTANT_UNITS))

.PHONY: mutants mutants-ci mutants-check
