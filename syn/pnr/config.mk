# Brazos-DIR layout at a reduced size

BZD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = bzd_top
export DESIGN_NICKNAME = bzd
export PLATFORM = asap7

# Netlist of the layout-size synthesis, which make pnr passes in
export SYNTH_NETLIST_FILES ?= $(BZD_ROOT)/build/pnr/synth/bzd_top.v
export SDC_FILE = $(BZD_ROOT)/syn/pnr/bzd_pnr.sdc

# Port delays and the procedures that time the ports, which the SDC and the hooks share
export BZD_PNR_DIR = $(BZD_ROOT)/syn/pnr

# Way arrays on the platform's SRAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Allow empty macro cells in the GDS, since the macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# Time setup and hold at both the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan, where the 64 way macros take most of the core. The halo keeps
# routing channels between neighbouring macros, which global routing overfilled at 2 um.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 8 8

# Time the reset at clock tree synthesis, and the ports from the ends of the tree
export PRE_CTS_TCL = $(BZD_ROOT)/syn/pnr/clock_tree_timing.tcl
export POST_CTS_TCL = $(BZD_ROOT)/syn/pnr/clock_tree_ports.tcl

# Write the figures that syn/pnr/report.py reads
export POST_FINAL_REPORT_TCL = $(BZD_ROOT)/syn/pnr/layout_report.tcl
