# Library tests

TESTS += lib_fifo lib_secded lib_ram_sp lib_ram_1r1w lib_arb_rr lib_ram_inject

lib_fifo_TOP := tb_bzd_fifo
lib_fifo_SOURCES := rtl/lib/bzd_fifo.sv rtl/lib/bzd_fifo_chk.sv \
  dv/unit/lib/bzd_fifo_bench.sv dv/unit/lib/tb_bzd_fifo.sv
lib_fifo_SEEDS := 1 2 3

lib_secded_TOP := tb_bzd_secded
lib_secded_SOURCES := rtl/lib/bzd_secded_pkg.sv rtl/lib/bzd_secded_enc.sv \
  rtl/lib/bzd_secded_syn.sv rtl/lib/bzd_secded_fix.sv \
  dv/unit/lib/bzd_secded_bench.sv dv/unit/lib/tb_bzd_secded.sv
lib_secded_SEEDS := 1 2

lib_ram_sp_TOP := tb_bzd_ram_sp
lib_ram_sp_SOURCES := rtl/sim/fakeram7_256x256.sv rtl/lib/bzd_ram_sp.sv \
  dv/unit/lib/bzd_ram_sp_bench.sv dv/unit/lib/tb_bzd_ram_sp.sv
lib_ram_sp_SEEDS := 1 2 3

lib_ram_1r1w_TOP := tb_bzd_ram_1r1w
lib_ram_1r1w_SOURCES := rtl/sim/fakeregfile_128x64.sv rtl/lib/bzd_ram_1r1w.sv \
  dv/unit/lib/bzd_ram_1r1w_bench.sv dv/unit/lib/tb_bzd_ram_1r1w.sv
lib_ram_1r1w_SEEDS := 1 2 3

lib_arb_rr_TOP := tb_bzd_arb_rr
lib_arb_rr_SOURCES := rtl/lib/bzd_arb_rr.sv rtl/lib/bzd_arb_rr_chk.sv \
  dv/unit/lib/bzd_arb_rr_bench.sv dv/unit/lib/tb_bzd_arb_rr.sv
lib_arb_rr_SEEDS := 1 2 3

# Error injection into a macro model from a C++ harness
lib_ram_inject_TOP := bzd_ram_sp
lib_ram_inject_SOURCES := rtl/sim/fakeram7_256x256.sv rtl/lib/bzd_ram_sp.sv
lib_ram_inject_CPP := dv/unit/lib/tb_ram_inject.cpp
lib_ram_inject_FLAGS := -GWORDS=256 -GWIDTH=206
