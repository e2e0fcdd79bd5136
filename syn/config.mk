# Brazos-DIR layout configuration

BZD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = bzd_top
export DESIGN_NICKNAME = bzd
export PLATFORM = asap7

# Netlist and constraints from make synth
export SYNTH_NETLIST_FILES = $(BZD_ROOT)/build/synth/bzd_top.v
export SDC_FILE = $(BZD_ROOT)/syn/bzd.sdc

# Way arrays and pseudo-LRU macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Allow empty macro cells in the GDS, since the macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# Time setup at the slow corner and hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan, where the macros take two thirds of the area
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
