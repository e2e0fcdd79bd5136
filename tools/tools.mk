# Team tool commands

# Simulator
SIM_NAME := poppy

# $(call sim_sv_run,TOP,SOURCES AND FLAGS,SEED) runs a testbench twice, first in four states from X and then in two
# states from a random start drawn from the seed. The second run must print its own pass line.
sim_sv_run = set -o pipefail; poppy sim --top $(1) --seed $(3) $(2) && echo 'Run from a random start state' && \
  poppy sim --top $(1) --seed $(3) --two-state=random:$(3) --two-state-module $(1) $(2) 2>&1 | \
  awk '{ print } /^TEST PASSED/ { passed = 1 } END { exit !passed }'

# $(call sim_cpp_build,TOP,SOURCES AND FLAGS,OBJECT DIR)
sim_cpp_build = poppy verilate --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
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
asap7_cell_libs = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz
SYNTH_CELL_LIBS := $(call asap7_cell_libs,SS)
SYNTH_HOLD_CELL_LIBS := $(call asap7_cell_libs,FF)
SYNTH_MACRO_LIBS := \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Build goal: balanced for the netlist that goes to layout, speed to rank paths by their real margin
SYNTH_GOAL ?= balanced

# Units kept as modules of their own, as instance=module
SYNTH_UNITS := u_ingress=bzd_ingress u_dirarray=bzd_dirarray u_lookup=bzd_lookup \
  u_tracker=bzd_tracker u_protocol=bzd_protocol u_evict=bzd_evict u_csr=bzd_csr

# Macros that the netlist of the selected build size must hold
SYNTH_MACROS := $(SIZE_MACROS)

SYNTH_SCRIPTS := tools/synth.sh tools/synth.tcl tools/hold.tcl tools/synth_check.py

# $(call synth_run,TOP,SDC,NETLIST,SOURCES AND FLAGS) synthesizes with gatesyn, times hold with
# laypnr at the fast corner and checks the reports beside the netlist
synth_run = tools/synth.sh --top $(1) --sdc $(2) --netlist $(3) --goal $(SYNTH_GOAL) --threads $(JOBS) \
  --units '$(SYNTH_UNITS)' --libs '$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
  --hold-libs '$(SYNTH_HOLD_CELL_LIBS) $(SYNTH_MACRO_LIBS)' --dont-use '$(SYNTH_DONT_USE)' \
  --macros '$(SYNTH_MACROS)' -- $(4)

SYNTH_INPUTS := $(SYNTH_CELL_LIBS) $(SYNTH_HOLD_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_SCRIPTS)

# Check the reports of the last synthesis run again, without running it
synth-check:
	@python3 tools/synth_check.py --dir $(SYNTH_DIR) --units '$(SYNTH_UNITS)' --macros '$(SYNTH_MACROS)'

# Tools that the flow needs on PATH
TEAM_TOOLS := gatesyn laypnr poppy eqcheck

tool-versions:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	  printf '%-8s %s\n' $$tool "$$($$tool --version 2>&1 | head -n 1)"; \
	done

.PHONY: tool-versions synth-check
