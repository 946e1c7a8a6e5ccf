# Layout and equivalence commands, included by pnr/pnr.mk

# The router stands in for openroad under OpenROAD-flow-scripts
LAYOUT_RUN := pnr/layout.sh
ROUTER_EXE = $(shell command -v $(ROUTER_TOOL))

# Lay out one synthesized top in a folder of its own
# $(call layout_run,WORK_DIR,TOP,BUILD,NETLIST,CORES)
layout_run = OPENROAD_EXE=$(ROUTER_EXE) $(LAYOUT_RUN) $(1) $(2) $(3) $(4) $(5)

# Prove a netlist equal to the RTL, guided by the stages folder of its synthesis
# $(call equiv_run,OUT_DIR,TOP,BUILD,NETLIST,STAGES_DIR,FILE_LIST,BUDGET_S,LIBERTY_FILES)
EQUIV_RUN := tools/equiv.sh
equiv_run = SYNTH_TOOL=$(SYNTH_TOOL) EQUIV_TOOL=$(EQUIV_TOOL) $(EQUIV_RUN) $(1) $(2) $(3) $(4) \
  $(5) $(6) $(7) $(8)

# Run a timing script of the layout in the router on one thread
# $(call route_timing_run,SCRIPT)
route_timing_run = $(ROUTER_EXE) -threads 1 -no_splash -exit $(1)
