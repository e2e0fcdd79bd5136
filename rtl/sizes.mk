# Named build sizes

# A size is a list of the package's size macros. The full size defines none, so the
# package keeps the sizes of the specification.
SIZES := full proof layout

SIZE_full :=
SIZE_proof := BZD_NUM_CORES=8 BZD_NUM_TRACKERS=8 BZD_NUM_SETS=64 BZD_RETRY_DEPTH=4
SIZE_layout := BZD_NUM_CORES=16 BZD_NUM_TRACKERS=8 BZD_NUM_SETS=128 BZD_RETRY_DEPTH=8

# Macros that each size maps to. A way bank is one 256x256 RAM macro while its rows
# hold more than 4,096 bits (ROWS_PER_BANK of 32 or more, so NUM_SETS of 128 or more),
# and the pseudo-LRU array takes two 128x64 register files at 1,024 sets only.
# Smaller arrays are flip-flops.
SIZE_MACROS_full := fakeram7_256x256=64 fakeregfile_128x64=2
SIZE_MACROS_proof := fakeram7_256x256=0 fakeregfile_128x64=0
SIZE_MACROS_layout := fakeram7_256x256=64 fakeregfile_128x64=0

SIZE ?= full
ifeq ($(filter $(SIZE),$(SIZES)),)
  $(error SIZE=$(SIZE) is not one of: $(SIZES))
endif

# $(call size_defines,SIZE) gives the macros of one size as +define+ words
size_defines = $(foreach define,$(SIZE_$(1)),+define+$(define))

SIZE_DEFINES := $(call size_defines,$(SIZE))
SIZE_MACROS := $(SIZE_MACROS_$(SIZE))

# Lint and elab check every named size, or only the one given on the command line
CHECK_SIZES := $(if $(filter command line environment,$(origin SIZE)),$(SIZE),$(SIZES))
