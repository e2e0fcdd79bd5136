# Lookup pipeline and directory array tests

LOOKUP_TB_UNITS := rtl/dirarray rtl/lookup rtl/evict
LOOKUP_TB_RTL := rtl/lib/bzd_secded_pkg.sv rtl/pkg/bzd_pkg.sv \
  $(sort $(foreach unit,$(LOOKUP_TB_UNITS),$(wildcard $(unit)/*_pkg.sv))) \
  $(sort $(wildcard rtl/sim/*.sv)) \
  $(filter-out $(wildcard rtl/lib/*_chk.sv) rtl/lib/bzd_secded_pkg.sv,$(sort $(wildcard rtl/lib/*.sv))) \
  $(sort $(wildcard rtl/if/*.sv)) \
  $(filter-out %_chk.sv %_pkg.sv,$(sort $(foreach unit,$(LOOKUP_TB_UNITS),$(wildcard $(unit)/*.sv)))) \
  rtl/protocol/bzd_proto_decide.sv \
  $(sort $(wildcard rtl/lib/*_chk.sv) $(foreach unit,$(LOOKUP_TB_UNITS),$(wildcard $(unit)/*_chk.sv)))

# Verilator build only. The initial block that runs the cases becomes one coroutine, and Verilator copies every task
# and function it calls into it unless the task is marked no_inline_task. The small helpers are so marked, and IMPURE
# is waived for them, because they reach into the testbench. That is safe here, because what they write (the request
# queue and the request count) is read only by the testbench processes and never by logic that Verilator orders.
# Loops of more than 8 passes stay rolled, and smaller files and functions let the rest build on every job.
LOOKUP_TB_VERILATOR_FLAGS := --unroll-count 8 --output-split 5000 --output-split-cfuncs 5000 -Wno-IMPURE

# Hazard cases, random traffic, then a reset in mid-traffic into plain sparse mode with hashing
TESTS += lookup_unit

lookup_unit_TOP := tb_bzd_lookup
lookup_unit_SOURCES := $(LOOKUP_TB_RTL) dv/unit/lookup/bzd_lookup_ref.sv dv/unit/lookup/bzd_lookup_board.sv \
  dv/unit/lookup/tb_bzd_lookup.sv
lookup_unit_FLAGS := +incdir+dv/unit/lookup
lookup_unit_VERILATOR_FLAGS := $(LOOKUP_TB_VERILATOR_FLAGS)
lookup_unit_ARGS := +test=all +requests=6000
lookup_unit_SEEDS := 1 2 3

# Lost bodies and keys with requests, Puts and a flush walk
TESTS += lookup_recover

lookup_recover_TOP := tb_bzd_lookup
lookup_recover_SOURCES := $(lookup_unit_SOURCES)
lookup_recover_FLAGS := $(lookup_unit_FLAGS)
lookup_recover_VERILATOR_FLAGS := $(LOOKUP_TB_VERILATOR_FLAGS)
lookup_recover_ARGS := +test=recover
lookup_recover_SEEDS := 1 2
