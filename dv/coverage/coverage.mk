# Line and branch coverage of the shipped design

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_HARNESS_DIR := $(COVERAGE_DIR)/harness
COVERAGE_HARNESS := $(COVERAGE_HARNESS_DIR)/obj/sim
COVERAGE_FLAGS := --coverage-line

# Unit testbenches build without optimization, since the coverage points make the optimizer slow
COVERAGE_UNIT_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Build the harness like the tests do, but compile the cold code at -O0 through OPT_SLOW alone. The coverage
# set-up is one function with a call for every point, and at -O1 it alone took over ten minutes to compile.
COVERAGE_HARNESS_FLAGS = $(subst OPT_FAST=-O0,OPT_FAST=-O1,$(subst -CFLAGS -O1 ,,$(TOP_HARNESS_FLAGS)))

VERILATOR_COVERAGE ?= verilator_coverage

# Runs that count, as test:seed. Top-level tests share one harness built with coverage, and a unit testbench
# is built with coverage on its own. The tracker testbench reaches follow-up backpressure and recovery
# acknowledgements that the top level does not. top_compress, top_murphi and the mode suites added no line or
# branch to this list when measured, so they are left out to save about eight minutes of CPU time.
COVERAGE_RUNS ?= \
  top_random:1 top_random:2 top_quiet:1 top_directed:1 top_errors:1 top_registers:1 top_modes:1 \
  top_reset:1 top_races:1 top_races16:1 top_storm:1 top_folds:1 top_early_invack:1 \
  top_ecc:1 top_ecc_recovery:1 top_ecc_random:1 tracker_unit:1

# The harness build is the critical path of the target, so it takes every job, and the test flags lose their own
# -j so that this one counts. Under a parallel make, Verilator builds through the caller's job slots instead.
COVERAGE_BUILD_JOBS ?= $(JOBS)
coverage_harness_test_flags = $(filter-out -j $(BUILD_JOBS),$(VERILATOR_TEST_FLAGS)) -j $(COVERAGE_BUILD_JOBS)

# Required line and branch coverage in percent
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

coverage_names := $(sort $(foreach run,$(COVERAGE_RUNS),$(firstword $(subst :, ,$(run)))))
coverage_seeds = $(patsubst $(1):%,%,$(filter $(1):%,$(COVERAGE_RUNS)))
coverage_top_tests := top_random $(TOP_SHARED_TESTS)
COVERAGE_RESULTS := $(foreach name,$(coverage_names),$(COVERAGE_DIR)/runs/$(name)/results)

coverage:
	@rm -f $(COVERAGE_RESULTS)
	@echo "Coverage: $(words $(COVERAGE_RUNS)) runs of $(words $(coverage_names)) tests"
	@$(MAKE) --no-print-directory -k $(COVERAGE_RESULTS) || true
	@python3 dv/coverage/report --dir $(COVERAGE_DIR) --runs '$(COVERAGE_RUNS)' \
	  --rtl $(RTL_LIST) --exclusions dv/coverage/exclusions.tsv \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
	  --merge-tool $(VERILATOR_COVERAGE)

# Build the top-level harness once more, with coverage and the writer that saves each environment's counts
$(COVERAGE_HARNESS): FORCE
	@echo "BUILD coverage harness"
	@rm -rf $(COVERAGE_HARNESS_DIR)
	@mkdir -p $(COVERAGE_HARNESS_DIR)
	@start=$$SECONDS; \
	if $(VERILATOR) --cc --exe --build $(abspath $(TOP_HARNESS_CPP) dv/coverage/bzd_cov_writer.cpp) \
	    $(coverage_harness_test_flags) $(COVERAGE_FLAGS) --top-module bzd_top --Mdir $(COVERAGE_HARNESS_DIR)/obj -o sim \
	    $(COVERAGE_HARNESS_FLAGS) $(TOP_HARNESS_SOURCES) dv/coverage/bzd_cov_writer.sv \
	    > $(COVERAGE_HARNESS_DIR)/build.log 2>&1; then \
	  echo "BUILT coverage harness in $$((SECONDS - start))s"; \
	else \
	  echo "FAIL coverage harness build, see $(COVERAGE_HARNESS_DIR)/build.log"; exit 1; \
	fi

# Run one test with coverage, each seed leaving its counts in a folder of its own
define coverage_top_rule
$(COVERAGE_DIR)/runs/$(1)/results: $(COVERAGE_HARNESS) FORCE
	@dv/scripts/run_test $(1) coverage $$(@D) "$(call coverage_seeds,$(1))" "" \
	  "mkdir -p $$(abspath $$(@D))/data{seed} && BZD_COVERAGE_DIR=$$(abspath $$(@D))/data{seed} \
	  $(COVERAGE_HARNESS) $$(VERILATOR_RUN_FLAGS) +verilator+seed+{seed} $$($(1)_ARGS)"
endef

define coverage_unit_rule
$(COVERAGE_DIR)/runs/$(1)/results: FORCE
	@dv/scripts/run_test $(1) coverage $$(@D) "$(call coverage_seeds,$(1))" \
	  "$$(VERILATOR) --binary --timing $$(VERILATOR_TEST_FLAGS) $$(COVERAGE_FLAGS) $$(COVERAGE_UNIT_FLAGS) --top-module $$($(1)_TOP) \
	  --Mdir $$(@D)/obj -o sim $$($(1)_FLAGS) $$($(1)_SOURCES)" \
	  "mkdir -p $$(@D)/data{seed} && $$(@D)/obj/sim $$(VERILATOR_RUN_FLAGS) +verilator+seed+{seed} \
	  +verilator+coverage+file+$$(@D)/data{seed}/coverage.dat $$($(1)_ARGS)"
endef

# Refuse a name that is no test, or a C++ harness other than the top level, which has no coverage writer
define coverage_refused_rule
$(COVERAGE_DIR)/runs/$(1)/results: FORCE
	@echo "FAIL $(1): $(2)"
	@mkdir -p $$(@D)
	@echo "FAIL $(1) coverage 0" > $$@
endef

$(foreach name,$(coverage_names),$(eval $(if $(filter $(name),$(coverage_top_tests)), \
  $(call coverage_top_rule,$(name)), \
  $(if $(filter $(name),$(TESTS)), \
    $(if $($(name)_CPP), \
      $(call coverage_refused_rule,$(name),a C++ harness without a coverage writer), \
      $(call coverage_unit_rule,$(name))), \
    $(call coverage_refused_rule,$(name),not a test)))))

.PHONY: coverage
