# Team tool commands

# Simulator
SIM_NAME := poppy

# $(call sim_sv_run,TOP,SOURCES AND FLAGS,SEED)
sim_sv_run = poppy sim --top $(1) --seed $(3) $(2)

# $(call sim_cpp_build,TOP,SOURCES AND FLAGS,OBJECT DIR)
sim_cpp_build = poppy verilate --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
  -j $(BUILD_JOBS) --top-module $(1) --Mdir $(3) -o sim $(2)

# Synthesis lint for latches, loops and undriven or multiply driven nets.
# Macro models are read as trusted files and kept as black boxes.
SYNTH_LINT_MACROS := \
  --ours rtl/sim/fakeram7_256x256.sv --blackbox fakeram7_256x256 \
  --ours rtl/sim/fakeregfile_128x64.sv --blackbox fakeregfile_128x64

# $(call synth_lint,TOP,SOURCES AND FLAGS) drops the banner and notes and keeps warnings
synth_lint = set -o pipefail; gatesyn lint --top $(1) --rules chip --no-latches $(SYNTH_LINT_MACROS) $(2) 2>&1 | \
  { grep -vE '^(generated-by|Note: )' || true; }

# Synthesis at the ASAP7 slow corner. The cell libraries come first because the first file
# sets the time unit (ps), and the macro libraries (ns) follow.
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call synth_run,TOP,SDC,NETLIST,SOURCES AND FLAGS)
synth_run = gatesyn --top $(1) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --sdc $(2) --threads $(JOBS) \
  --same-polarity -o $(3) $(4)

SYNTH_INPUTS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Tools that the flow needs on PATH
TEAM_TOOLS := gatesyn laypnr poppy eqcheck

tool-versions:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	  printf '%-8s %s\n' $$tool "$$($$tool --version 2>&1 | head -n 1)"; \
	done

.PHONY: tool-versions
