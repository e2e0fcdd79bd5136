# Long random regression, outside CI

REGRESS_DIR := $(BUILD)/regress
REGRESS_SEEDS ?= $(shell seq 101 150)
REGRESS_TIMEOUT ?= 3600
REGRESS_TESTS := top_random top_ecc_random top_modes top_reset $(TOP_MODE_SUITES)

# Longer runs than make test, hostile traffic at 1% as in make test: top_random issues 50,000 operations over
# 40 sets, top_ecc_random 20,000 over 48 and each mode suite 8,000 over 16
REGRESS_top_random_ARGS := +operations=50000 +sets=40
REGRESS_top_ecc_random_ARGS := +operations=20000 +sets=48
REGRESS_top_suite_ARGS := +operations=8000 +sets=16

regress_args = $($(1)_ARGS) $(or $(REGRESS_$(1)_ARGS),$(if $(filter top_suite_%,$(1)),$(REGRESS_top_suite_ARGS)))

# Build the top harness under Verilator in its own folder, then run every test on every seed, JOBS at a time.
# Verilator rewrites only the files that change, so a second build recompiles nothing.
REGRESS_OBJ := $(REGRESS_DIR)-obj

regress:
	@mkdir -p $(BUILD)
	@echo "Building the top harness in $(REGRESS_OBJ)"
	@$(VERILATOR) --cc --exe --build $(abspath $(top_random_CPP)) $(VERILATOR_TEST_FLAGS) --top-module $(top_random_TOP) \
	  --Mdir $(REGRESS_OBJ) -o sim $(top_random_FLAGS) $(top_random_SOURCES) > $(REGRESS_DIR)-build.log 2>&1 || \
	  { echo "regress: the harness build failed, see $(REGRESS_DIR)-build.log"; exit 1; }
	@dv/scripts/regress $(REGRESS_DIR) $(JOBS) $(REGRESS_TIMEOUT) "$(REGRESS_SEEDS)" \
	  "$(abspath $(REGRESS_OBJ)/sim) $(VERILATOR_RUN_FLAGS)" \
	  $(foreach test,$(REGRESS_TESTS),"$(test)|$(strip $(call regress_args,$(test)))")

.PHONY: regress
