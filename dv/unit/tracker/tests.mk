# Tracker unit tests

TRACKER_TB_RTL := rtl/lib/bzd_secded_pkg.sv rtl/pkg/bzd_pkg.sv $(sort $(wildcard rtl/tracker/*_pkg.sv)) \
  $(filter-out $(wildcard rtl/lib/*_chk.sv) rtl/lib/bzd_secded_pkg.sv,$(sort $(wildcard rtl/lib/*.sv))) \
  $(sort $(wildcard rtl/if/*.sv)) \
  $(filter-out $(wildcard rtl/tracker/*_chk.sv rtl/tracker/*_pkg.sv),$(sort $(wildcard rtl/tracker/*.sv))) \
  rtl/evict/bzd_evict_pacer.sv \
  $(sort $(wildcard rtl/lib/*_chk.sv rtl/tracker/*_chk.sv))

# Directed cases, a reset, then constrained-random traffic with a reset in mid-traffic
TESTS += tracker_unit

tracker_unit_TOP := tb_bzd_tracker
tracker_unit_SOURCES := $(TRACKER_TB_RTL) dv/unit/tracker/bzd_tracker_ref.sv dv/unit/tracker/tb_bzd_tracker.sv
tracker_unit_FLAGS := +incdir+dv/unit/tracker
tracker_unit_ARGS := +test=all +cycles=40000
tracker_unit_SEEDS := 1 2 3

# Acknowledgements whose unused fields are not zero
TESTS += tracker_fields

tracker_fields_TOP := tb_bzd_tracker
tracker_fields_SOURCES := $(tracker_unit_SOURCES)
tracker_fields_FLAGS := $(tracker_unit_FLAGS)
tracker_fields_ARGS := +test=fields
tracker_fields_SEEDS := 1
