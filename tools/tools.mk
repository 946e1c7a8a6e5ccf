# Tool commands for synthesis, layout, simulation and equivalence
#
# The Makefile names these steps only through the variables and functions below, so a change
# of tool is confined to this folder.

SYNTH_TOOL ?= gatesyn
ROUTER_TOOL ?= laypnr
SIM_TOOL ?= poppy
EQUIV_TOOL ?= eqcheck

# Entries of a file list, with paths made relative to the current folder
# $(call tool_list_files,LIST)
tool_list_files = $(addprefix $(dir $(1)),$(shell grep -v -e '^//' -e '^\s*$$' $(1) 2>/dev/null))

# Elaboration check of synthesis: refuses latches, loops, undriven and multiply driven nets.
# Macro models are read as trusted files, standing for the black boxes of synthesis.
# $(call synth_lint,TOP,BUILD,FILE_LIST,MODEL_LIST)
SYNTH_LINT = $(SYNTH_TOOL) lint --rules chip --no-latches
synth_lint = $(SYNTH_LINT) --top $(1) -G BUILD=$(2) \
  $(addprefix --ours ,$(call tool_list_files,$(4))) -F $(3)

# Event-driven simulator, four-state, registers start unknown
SIM = $(SIM_TOOL) sim --timescale 1ns/1ps --stop-after-errors 20

# Simulator build from Verilator's options and a C++ harness; its build folder holds files of
# its own and stays under build/
SIM_VERILATE = $(SIM_TOOL) verilate

# Compile only, so a broken build is told apart from a failing test
# $(call sim_build,TOP,SOURCES)
sim_build = $(SIM) --lint-only --top $(1) $(2)

# Compile and run; exits non-zero on $$error, $$fatal or a failed assertion
# $(call sim_run,TOP,SOURCES,SEED,PLUSARGS)
sim_run = $(SIM) --top $(1) --seed $(3) $(2) $(4)

# Gate netlist from unknown state: four states, cell delays and timing checks off, and the
# sequential cells of the kit start unknown
# $(call sim_netlist_build,TOP,SOURCES)
sim_netlist_build = $(SIM) -nospecify --lint-only --top $(1) $(2)
# $(call sim_netlist_run,TOP,SOURCES,SEED,PLUSARGS)
sim_netlist_run = $(SIM) -nospecify --top $(1) --seed $(3) $(2) $(4)

# Preprocessor define for a simulator run
# $(call sim_define,NAME)
sim_define = -D$(1)

# Tool versions, for the record of a run
tool_versions = for tool in $(SYNTH_TOOL) $(ROUTER_TOOL) $(SIM_TOOL) $(EQUIV_TOOL); do \
  $$tool --version 2>&1 | head -n 1; done
