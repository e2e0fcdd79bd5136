# Brazos-DIR build, lint and test

SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD := build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 2

# Compiler cache for the C++ that Verilator writes, kept under the build folder. Identical files, such as the
# runtime library of every test and the testbench shared by two tests, then compile once. ccache keys each object
# on the compiler, its options and the contents of the source and of every header it reads, so a changed source
# is always compiled again. Paths under the repository are hashed as relative ones, so that the copies of the
# mutant runs share the cache.
CCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_MAXSIZE ?= 10G
CCACHE_ZERO := $(CCACHE) --zero-stats > /dev/null
CCACHE_STATS := echo "Compiler cache in $(CCACHE_DIR):"; $(CCACHE) --show-stats
else
CCACHE_ZERO := echo "ccache is not installed, so every build compiles all of its C++"
CCACHE_STATS := true
endif

TOP := bzd_top
RTL_LIST := rtl/bzd.f
SIM_LIST := rtl/bzd_sim.f
CHK_LIST := rtl/bzd_chk.f
SDC := syn/bzd.sdc

include rtl/sizes.mk
include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur

list_flags = $(foreach list,$(1),-f $(list))

# Lint commands and their waivers
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt
SLANG_LINT = $(SLANG) -q -Wextra -Werror -f rtl/lint/slang.f

# Library sources in compile order
LIB_PACKAGES := rtl/lib/bzd_secded_pkg.sv
LIB_CHECKERS := $(sort $(wildcard rtl/lib/*_chk.sv))
LIB_MODULES := $(filter-out $(LIB_PACKAGES) $(LIB_CHECKERS),$(sort $(wildcard rtl/lib/*.sv)))
LIB_MODELS := $(sort $(wildcard rtl/sim/*.sv))
LIB_SOURCES := $(LIB_PACKAGES) $(LIB_MODULES)

# Library builds checked on their own: the module, then its parameters, split by slashes
LIB_BUILDS := \
  bzd_fifo/WIDTH=8/DEPTH=4 \
  bzd_fifo/WIDTH=33/DEPTH=5 \
  bzd_fifo/WIDTH=1/DEPTH=1 \
  bzd_arb_rr/N=4 \
  bzd_arb_rr/N=64 \
  bzd_secded_enc/DATA_W=27 \
  bzd_secded_enc/DATA_W=129 \
  bzd_secded_syn/DATA_W=27 \
  bzd_secded_syn/DATA_W=129 \
  bzd_secded_fix/DATA_W=27 \
  bzd_secded_fix/DATA_W=129 \
  bzd_ram_sp/WORDS=64/WIDTH=32 \
  bzd_ram_sp/WORDS=256/WIDTH=206 \
  bzd_ram_sp/WORDS=32/WIDTH=256 \
  bzd_ram_sp/WORDS=16/WIDTH=256 \
  bzd_ram_sp/WORDS=1024/WIDTH=300 \
  bzd_ram_1r1w/WORDS=64/WIDTH=32 \
  bzd_ram_1r1w/WORDS=1024/WIDTH=15 \
  bzd_ram_1r1w/WORDS=256/WIDTH=100 \
  bzd_ram_1r1w/WORDS=16/WIDTH=64

# Expand one library build into its top and parameter words for the shell loops below
split_build = top=$${build%%/*}; params=$${build\#*/}; params=$${params//\// }

help:
	@echo "Targets:"
	@echo "  ci           lint, elab, test, coverage, formal-ci and mutants-ci side by side, with their times"
	@echo "  lint         Verilator -Wall and slang on the design, its checkers and the library"
	@echo "  elab         synthesis lint of the design and the library"
	@echo "  test         every unit and top-level test under the simulator and Verilator"
	@echo "  test-NAME    one test under both"
	@echo "  list-tests   the names of all tests"
	@echo "  model        Murphi protocol models (outside CI)"
	@echo "  formal       SymbiYosys proofs of the tracker unit and their planted faults"
	@echo "  coverage     line and branch coverage of the design over a fixed list of runs"
	@echo "  regress      long random runs of the top-level tests on many seeds (outside CI)"
	@echo "  mutants      planted one-line faults against their tests (doc/mutants.rst)"
	@echo "  mutants-check  every mutant applies to a copy and builds"
	@echo "  mutants-ci   every row of the mutant table against the results of make test"
	@echo "  synth        synthesis of $(TOP) at the slow corner, at the size SIZE gives"
	@echo "  pnr          synthesis and layout at the layout size, equivalence of the routed netlist"
	@echo "  gls          gate-level tests of the synthesized netlist (outside CI)"
	@echo "  clean        remove $(BUILD)/"
	@echo "Variables: JOBS=$(JOBS) BUILD_JOBS=$(BUILD_JOBS) SEEDS (overrides every test's seeds)"
	@echo "  SIZE=$(SIZE) (one of $(SIZES)) selects the build size of synthesis and the proofs,"
	@echo "  and limits lint and elab to that size when given"

# Run every CI stage, side by side where they do not depend on each other. Each stage keeps its own log and
# result under $(CI_DIR), and the summary prints the time of each. The mutants judge each test from the results
# that make test left, so they start once test ends.
CI_DIR := $(BUILD)/ci
CI_STAGES := lint elab test coverage formal-ci mutants-ci
CI_FORMAL_JOBS ?= 3

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@date +%s > $(CI_DIR)/start
	@$(CCACHE_ZERO)
	@$(MAKE) --no-print-directory $(addprefix ci-stage-,$(CI_STAGES))
	@$(CCACHE_STATS)
	@dv/scripts/ci_summary $(CI_DIR) $(CI_STAGES)

ci-stage-%: FORCE
	@dv/scripts/ci_stage $* $(CI_DIR) $(MAKE) --no-print-directory $* $(ci_stage_$*_VARS)

ci-stage-mutants-ci: ci-stage-test

ci_stage_formal-ci_VARS = FORMAL_JOBS=$(CI_FORMAL_JOBS)

# Lint

lint: lint-lib lint-design

lint-lib:
	@set -e; for build in $(LIB_BUILDS); do \
	  $(split_build); \
	  echo "LINT $$build"; \
	  $(VERILATOR_LINT) --quiet --top-module $$top $$(printf -- '-G%s ' $$params) \
	    $(LIB_SOURCES) $(LIB_MODELS) $(LIB_CHECKERS); \
	  $(SLANG_LINT) --top $$top $$(printf -- '-G %s ' $$params) \
	    $(LIB_SOURCES) $(LIB_MODELS) $(LIB_CHECKERS); \
	done

lint-design: $(CHECK_SIZES:%=lint-design-%)

$(SIZES:%=lint-design-%): lint-design-%: require-rtl-list
	@echo "LINT $(TOP) design, $* size"
	@$(VERILATOR_LINT) --quiet --top-module $(TOP) $(call size_defines,$*) \
	  $(call list_flags,$(wildcard $(SIM_LIST)) $(RTL_LIST))
	@$(SLANG_LINT) --top $(TOP) $(call size_defines,$*) $(call list_flags,$(wildcard $(SIM_LIST)) $(RTL_LIST))
	@echo "LINT $(TOP) design with checkers, $* size"
	@$(VERILATOR_LINT) --quiet --top-module $(TOP) $(call size_defines,$*) \
	  $(call list_flags,$(wildcard $(SIM_LIST)) $(RTL_LIST) $(wildcard $(CHK_LIST)))
	@$(SLANG_LINT) --top $(TOP) $(call size_defines,$*) \
	  $(call list_flags,$(wildcard $(SIM_LIST)) $(RTL_LIST) $(wildcard $(CHK_LIST)))

require-rtl-list:
	@test -f $(RTL_LIST) || { echo "$(RTL_LIST) is missing, so the design cannot be checked"; exit 1; }

# Synthesis lint

elab: elab-lib elab-design

elab-lib:
	@set -e; for build in $(LIB_BUILDS); do \
	  $(split_build); \
	  echo "ELAB $$build"; \
	  $(call synth_lint,$$top,$$(printf -- '-G %s ' $$params) $(LIB_SOURCES)); \
	done

elab-design: $(CHECK_SIZES:%=elab-design-%)

$(SIZES:%=elab-design-%): elab-design-%: require-rtl-list
	@echo "ELAB $(TOP), $* size"
	@$(call synth_lint,$(TOP),$(call size_defines,$*) -f $(RTL_LIST))

# Tests. Each dv/*/tests.mk and dv/unit/*/tests.mk adds its tests to TESTS.

TESTS :=
include $(sort $(wildcard dv/*/tests.mk dv/unit/*/tests.mk))
include dv/mutants/mutants.mk

# Line and branch coverage, which needs the test list above
include dv/coverage/coverage.mk

TEST_DIR := $(BUILD)/test
TEST_RESULTS := $(foreach test,$(TESTS),$(TEST_DIR)/$(test)/sim/results $(TEST_DIR)/$(test)/verilator/results)
test_seeds = $(or $(SEEDS),$($(1)_SEEDS),1)

VERILATOR_TEST_FLAGS := --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -j $(BUILD_JOBS)
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2

test:
	@rm -f $(TEST_RESULTS)
	@echo "Running $(words $(TESTS)) tests under $(SIM_NAME) and Verilator"
	@$(MAKE) --no-print-directory -k $(TEST_RESULTS) || true
	@dv/scripts/test_summary $(TEST_RESULTS)

test-%: FORCE
	@$(MAKE) --no-print-directory $(TEST_DIR)/$*/sim/results $(TEST_DIR)/$*/verilator/results
	@dv/scripts/test_summary $(TEST_DIR)/$*/sim/results $(TEST_DIR)/$*/verilator/results

list-tests:
	@printf '%s\n' $(TESTS)

# A test with C++ files is a harness around a Verilated top, else an SV testbench
$(TEST_DIR)/%/sim/results: FORCE
	@dv/scripts/run_test $* $(SIM_NAME) $(@D) "$(call test_seeds,$*)" \
	  "$(if $($*_CPP),$(call sim_cpp_build,$($*_TOP),$($*_FLAGS) $($*_SOURCES) $(abspath $($*_CPP)),$(@D)/obj))" \
	  "$(if $($*_CPP),$(@D)/obj/sim $(VERILATOR_RUN_FLAGS) +verilator+seed+{seed} $($*_ARGS),$(call sim_sv_run,$($*_TOP),$($*_FLAGS) $($*_SOURCES) $($*_ARGS),{seed}))"

$(TEST_DIR)/%/verilator/results: FORCE
	@dv/scripts/run_test $* verilator $(@D) "$(call test_seeds,$*)" \
	  "$(VERILATOR) $(if $($*_CPP),--cc --exe --build $(abspath $($*_CPP)),--binary --timing) $(VERILATOR_TEST_FLAGS) --top-module $($*_TOP) --Mdir $(@D)/obj -o sim $($*_FLAGS) $($*_VERILATOR_FLAGS) $($*_SOURCES)" \
	  "$(@D)/obj/sim $(VERILATOR_RUN_FLAGS) +verilator+seed+{seed} $($*_ARGS)"

# Protocol models, outside CI
include dv/formal/murphi/model.mk

# Formal proofs, outside the per-landing CI
include dv/formal/sby/formal.mk

# Long random regression, outside CI
include dv/regress/regress.mk

# Synthesis of the full design

SYNTH_DIR := $(BUILD)/synth$(if $(filter-out full,$(SIZE)),-$(SIZE))

synth:
	@missing=""; for input in $(RTL_LIST) $(SDC) $(SYNTH_INPUTS); do \
	  test -f $$input || missing="$$missing $$input"; \
	done; \
	if [[ -n $$missing ]]; then echo "synth: missing inputs:$$missing"; exit 1; fi
	@mkdir -p $(SYNTH_DIR)
	@set -o pipefail; $(call synth_run,$(TOP),$(SDC),$(SYNTH_DIR)/$(TOP).v,$(SIZE_DEFINES) -f $(RTL_LIST)) 2>&1 | \
	  tee $(SYNTH_DIR)/synth.log

# Layout at the reduced size, then equivalence of the routed netlist and its RTL. A new
# netlist or layout drops the results that depend on the old one.

PNR_SIZE := layout
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_SYNTH_DIR := $(PNR_DIR)/synth
PNR_NETLIST := $(PNR_SYNTH_DIR)/$(TOP).v
PNR_REFERENCE := $(PNR_SYNTH_DIR)/$(TOP)_reference.v
PNR_STAGES := $(PNR_SYNTH_DIR)/stages
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/bzd/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/bzd/base
PNR_RUNTIME := $(PNR_DIR)/runtime.txt
PNR_EQUIV := $(PNR_DIR)/equivalence.txt

# $(call pnr_time,STEP,COMMANDS) runs the commands and records their seconds in the runtime file
pnr_time = start=$$SECONDS; $(2); status=$$?; \
  { grep -v '^$(1) ' $(PNR_RUNTIME) 2>/dev/null || true; echo "$(1) $$((SECONDS - start))"; } > $(PNR_RUNTIME).new; \
  mv $(PNR_RUNTIME).new $(PNR_RUNTIME); exit $$status

pnr:
	@$(MAKE) --no-print-directory pnr-synth && $(MAKE) --no-print-directory pnr-layout && \
	  $(MAKE) --no-print-directory pnr-equiv; status=$$?; \
	  $(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-synth:
	@missing=""; for input in $(RTL_LIST) $(SDC) $(SYNTH_INPUTS); do \
	  test -f $$input || missing="$$missing $$input"; \
	done; \
	if [[ -n $$missing ]]; then echo "pnr-synth: missing inputs:$$missing"; exit 1; fi
	@rm -rf $(PNR_FLOW_DIR) $(PNR_EQUIV) $(PNR_RUNTIME)
	@mkdir -p $(PNR_SYNTH_DIR)
	@echo "PNR synthesis at the $(PNR_SIZE) size: $(SIZE_$(PNR_SIZE))"
	@set -o pipefail; $(call pnr_time,synthesis,$(call pnr_synth_run,$(TOP),$(SDC),$(PNR_NETLIST),$(PNR_STAGES),$(PNR_REFERENCE),$(call size_defines,$(PNR_SIZE)) -f $(RTL_LIST)) 2>&1 | tee $(PNR_SYNTH_DIR)/synth.log)

pnr-layout:
	@test -s $(PNR_NETLIST) || { echo "pnr-layout: $(PNR_NETLIST) is missing, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR) $(PNR_EQUIV)
	@if [[ -f $(PNR_RUNTIME) ]]; then sed -i '/^equivalence /d' $(PNR_RUNTIME); fi
	@mkdir -p $(PNR_FLOW_DIR)
	@echo "PNR layout in $(PNR_FLOW_DIR)"
	@$(call pnr_time,layout,$(call pnr_flow_run,$(PNR_FLOW_DIR),$(PNR_CONFIG),$(PNR_NETLIST),finish,$(PNR_DIR)/layout.log))

pnr-equiv:
	@$(call pnr_time,equivalence,$(call equiv_run,$(PNR_DIR)/equiv,$(TOP),$(PNR_REFERENCE),$(PNR_RESULTS)/6_final.v,$(PNR_STAGES),$(PNR_EQUIV)))

pnr-report:
	@python3 syn/pnr/report.py --reports $(PNR_REPORTS) --runtime $(PNR_RUNTIME) --equivalence $(PNR_EQUIV) \
	  --summary $(PNR_DIR)/summary.txt
# Gate-level tests of the netlist, outside CI
include dv/gls/gls.mk

clean:
	rm -rf $(BUILD)

FORCE:

.PHONY: help ci lint lint-lib lint-design require-rtl-list elab elab-lib elab-design test list-tests \
  $(SIZES:%=lint-design-%) $(SIZES:%=elab-design-%) \
  model synth pnr pnr-synth pnr-layout pnr-equiv pnr-report clean FORCE
