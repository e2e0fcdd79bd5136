# Top-level tests against the reference model

TOP_HARNESS_CPP := dv/model/bzd_ref_model.cpp dv/harness/bzd_env.cpp dv/harness/bzd_cache.cpp \
  dv/harness/bzd_tests.cpp dv/harness/bzd_races.cpp dv/harness/bzd_ackdelay.cpp dv/harness/bzd_cover.cpp \
  dv/harness/bzd_murphi.cpp dv/harness/bzd_modes.cpp dv/harness/bzd_reset_tests.cpp dv/harness/bzd_compress.cpp \
  dv/harness/bzd_reg_cases.cpp dv/harness/bzd_ecc.cpp dv/harness/bzd_answers.cpp dv/harness/bzd_apb.cpp \
  dv/harness/bzd_bank_hold.cpp
TOP_HARNESS_SOURCES := -f rtl/bzd_sim.f -f rtl/bzd.f -f rtl/bzd_chk.f dv/harness/bzd_trace_mon.sv \
  dv/harness/bzd_slice_mon.sv

# Compile the generated design at -O1 (the -CFLAGS value wins over OPT_FAST and OPT_SLOW). It builds in about
# three minutes on two jobs, and the runs are short enough that the lighter optimization does not matter.
TOP_HARNESS_FLAGS := $(addprefix -CFLAGS ,-std=c++17 -O1 -I$(abspath dv/model) -I$(abspath dv/harness) \
  -I$(abspath sw/include)) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Random loads and stores with hostile messages and backpressure, which also builds the harness
TESTS += top_random

top_random_TOP := bzd_top
top_random_SOURCES := $(TOP_HARNESS_SOURCES)
top_random_CPP := $(TOP_HARNESS_CPP)
top_random_FLAGS := $(TOP_HARNESS_FLAGS)
top_random_ARGS := +test=random
top_random_SEEDS := 1 2 3 4

# The random and directed suite in other modes, each set through the mode sequence after reset
TOP_MODE_SUITES := top_suite_r1 top_suite_r2 top_suite_r4 top_suite_r16 top_suite_hash top_suite_nolazy
top_suite_r1_ARGS := +test=suite +mode=0x20
top_suite_r2_ARGS := +test=suite +mode=0x21
top_suite_r4_ARGS := +test=suite +mode=0x22
top_suite_r16_ARGS := +test=suite +mode=0x24
top_suite_hash_ARGS := +test=suite +mode=0x33
top_suite_nolazy_ARGS := +test=suite +mode=0x03
$(foreach test,$(TOP_MODE_SUITES),$(eval $(test)_SEEDS := 1 2))

# Groups that run the harness of top_random, to avoid building the design once per group
TOP_SHARED_TESTS := top_directed top_perf top_throughput top_throughput_bank top_modes top_quiet top_races \
  top_races16 top_storm top_folds top_early_invack top_murphi top_murphi_reset_mode top_reset top_compress \
  top_registers top_apb top_apb_reset
TOP_SHARED_TESTS += top_errors top_ecc top_ecc_recovery top_ecc_random $(TOP_MODE_SUITES)
TOP_SHARED_TESTS += top_throughput_hold
TESTS += $(TOP_SHARED_TESTS)

top_directed_ARGS := +test=directed
top_perf_ARGS := +test=perf
top_throughput_ARGS := +test=throughput
top_throughput_SEEDS := 1 2
top_throughput_bank_ARGS := +test=throughput_bank
top_modes_ARGS := +test=modes
top_modes_SEEDS := 1 2
top_errors_ARGS := +test=errors
top_quiet_ARGS := +test=quiet
top_quiet_SEEDS := 1 2

# Races of the corner cases and the storm bound
top_races_ARGS := +test=races
top_races_SEEDS := 1 2
top_races16_ARGS := +test=races16
top_storm_ARGS := +test=storm

# Folds behind same-set decisions, early owner InvAcks on a region victim
top_folds_ARGS := +test=folds
top_early_invack_ARGS := +test=early_invack

# Cases from the protocol models, at their own region size of 2 blocks and at the reset size of 8
top_murphi_ARGS := +test=murphi
top_murphi_reset_mode_ARGS := +test=murphi_reset_mode

# Resets in mid-traffic and inside messages, the first cycle after reset, and the compression footprint
top_reset_ARGS := +test=reset
top_reset_SEEDS := 1 2 3
top_compress_ARGS := +test=compress

# Rejected responses, the register map and a refused mode write
top_registers_ARGS := +test=registers

# APB sequencing: back-to-back and gapped transfers, abandoned setup phases, side effects beside traffic, unmapped
# writes and transfers from the first cycle after reset, then transfers whose setup phase is before a reset and
# whose access phase is after it
top_apb_ARGS := +test=apb
top_apb_SEEDS := 1 2
top_apb_reset_ARGS := +test=apb_reset
top_apb_reset_SEEDS := 1 2

# Streams that load one array bank more than the others, held cycle by cycle against the write-buffer hold
top_throughput_hold_ARGS := +test=throughput_hold
top_throughput_hold_SEEDS := 1 2

# Error injection into the directory array: corrected errors, lost keys and bodies, and random traffic
top_ecc_ARGS := +test=ecc
top_ecc_recovery_ARGS := +test=ecc_recovery
top_ecc_random_ARGS := +test=ecc_random
top_ecc_random_SEEDS := 1 2

define top_shared_rule
$(BUILD)/test/$(1)/$(2)/results: $(BUILD)/test/top_random/$(2)/results FORCE
	@dv/scripts/run_test $(1) $(3) $$(@D) "$$(call test_seeds,$(1))" "" \
	  "$(BUILD)/test/top_random/$(2)/obj/sim $$(VERILATOR_RUN_FLAGS) +verilator+seed+{seed} $$($(1)_ARGS)"
endef

$(foreach test,$(TOP_SHARED_TESTS),$(eval $(call top_shared_rule,$(test),sim,$(SIM_NAME))))
$(foreach test,$(TOP_SHARED_TESTS),$(eval $(call top_shared_rule,$(test),verilator,verilator)))

# The reference model's own directed cases, plain and with the sanitizers
TESTS += model_ref

MODEL_REF_BUILD = $(CXX) -std=c++17 -Wall -Wextra -Idv/model dv/model/bzd_ref_model.cpp dv/model/test_ref_model.cpp

$(BUILD)/test/model_ref/sim/results: FORCE
	@dv/scripts/run_test model_ref c++ $(@D) 1 "$(MODEL_REF_BUILD) -O1 -o $(@D)/test_ref_model" "$(@D)/test_ref_model"

$(BUILD)/test/model_ref/verilator/results: FORCE
	@dv/scripts/run_test model_ref c++-sanitize $(@D) 1 \
	  "$(MODEL_REF_BUILD) -O1 -g -fsanitize=address,undefined -o $(@D)/test_ref_model" "$(@D)/test_ref_model"
