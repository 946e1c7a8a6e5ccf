# Layout of the small build whole and of the large build unit by unit

PNR_DIR := $(BUILD_DIR)/pnr
EQUIV_DIR := $(BUILD_DIR)/equiv

# Top of one run: gfr_top at BUILD=1 unless a unit of the large build is named
LAYOUT_TOP = $(if $(UNIT),$(UNIT),$(TOP))
LAYOUT_BUILD = $(if $(BUILD),$(BUILD),$(if $(UNIT),0,1))
LAYOUT_NAME = $(LAYOUT_TOP)_build$(LAYOUT_BUILD)
LAYOUT_NETLIST = $(SYN_DIR)/$(LAYOUT_NAME)/$(LAYOUT_TOP).v
LAYOUT_FINAL = $(PNR_DIR)/$(LAYOUT_NAME)/results/asap7/$(LAYOUT_NAME)/base/6_final.v
LAYOUT_CORES ?= 3
EQUIV_BUDGET ?= 3600

# Units of gfr_top, smallest first
LAYOUT_UNITS := gfr_irq gfr_scoreboard gfr_timeout gfr_desc_intake gfr_reconfig gfr_regs \
  gfr_buf_writer gfr_tag_mgr gfr_stats gfr_buf_alloc gfr_egress gfr_buffer gfr_release_seq \
  gfr_cpl_check gfr_req_splitter
LAYOUT_RUNS ?= $(TOP)_build1 $(addsuffix _build0,$(LAYOUT_UNITS))

include tools/pnr.mk

.PHONY: pnr pnr-check pnr-layout pnr-units pnr-summary pnr-route-timing equiv

# Layout, equivalence and the verdict of one run
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	$(PYTHON) pnr/summary.py --pnr-dir $(PNR_DIR) --equiv-dir $(EQUIV_DIR) --need-equiv \
	  $(LAYOUT_NAME) || status=1; \
	exit $$status

pnr-layout: pnr-check $(LAYOUT_NETLIST) pnr-fresh
	@$(call layout_run,$(PNR_DIR)/$(LAYOUT_NAME),$(LAYOUT_TOP),$(LAYOUT_BUILD),$(LAYOUT_NETLIST),$(LAYOUT_CORES))

# Refuse the large top before its synthesis starts
pnr-check:
	@if [ "$(LAYOUT_TOP)" = "$(TOP)" ] && [ "$(LAYOUT_BUILD)" = 0 ]; then \
	  echo "FAIL pnr: the large build is laid out unit by unit, give UNIT=<module>"; exit 1; fi

# Synthesize when the netlist is missing or older than the RTL or constraints. A missed
# estimate still leaves a netlist, and the layout then judges the clock. A stale table of top
# ports stops the run before an older netlist could be laid out.
$(SYN_DIR)/%.v: $(call tool_list_files,$(RTL_LIST)) $(SYN_SDC) $(SYN_PORT_TABLE)
	@$(SYN_PORT_CHECK)
	-@$(MAKE) --no-print-directory $(if $(UNIT),synth-unit UNIT=$(UNIT),synth) \
	  BUILD=$(LAYOUT_BUILD) SYN_THREADS=$(LAYOUT_CORES)
	@test -s $@ || { echo "FAIL pnr: synthesis wrote no netlist $@"; exit 1; }

# Synthesize again when the netlist is older than the RTL or the constraints. The netlist target of
# the netlist simulation takes an existing netlist as it is, and it shadows the pattern rule above
# for the small build, so the layout checks the age itself.
LAYOUT_INPUTS = $(call tool_list_files,$(RTL_LIST)) $(SYN_SDC) $(SYN_PORT_TABLE)

.PHONY: pnr-fresh
pnr-fresh: pnr-check
	@if [ -n "$$(find $(LAYOUT_INPUTS) -newer $(LAYOUT_NETLIST) -print -quit)" ]; then \
	  echo "pnr: $(LAYOUT_NETLIST) is older than the RTL or constraints, synthesizing again"; \
	  $(SYN_PORT_CHECK) || exit 1; \
	  $(MAKE) --no-print-directory $(if $(UNIT),synth-unit UNIT=$(UNIT),synth) \
	    BUILD=$(LAYOUT_BUILD) SYN_THREADS=$(LAYOUT_CORES); \
	fi; \
	if [ -n "$$(find $(LAYOUT_INPUTS) -newer $(LAYOUT_NETLIST) -print -quit)" ]; then \
	  echo "FAIL pnr: $(LAYOUT_NETLIST) is still older than the RTL or constraints"; exit 1; fi

# Equivalence of the routed netlist with the RTL
equiv:
	@$(call equiv_run,$(EQUIV_DIR)/$(LAYOUT_NAME),$(LAYOUT_TOP),$(LAYOUT_BUILD),$(LAYOUT_FINAL),$(SYN_DIR)/$(LAYOUT_NAME)/stages,$(RTL_LIST),$(EQUIV_BUDGET),$(SYN_LIBS))

# Every unit of the large build in turn
pnr-units:
	@status=0; \
	for unit in $(LAYOUT_UNITS); do \
	  echo "==== make pnr UNIT=$$unit BUILD=0"; \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit BUILD=0 || status=1; \
	done; \
	exit $$status

# Table of every run, failing on a missing or unreadable report
pnr-summary:
	@$(PYTHON) pnr/summary.py --pnr-dir $(PNR_DIR) --equiv-dir $(EQUIV_DIR) --need-equiv $(LAYOUT_RUNS)

# Timing by wire estimates of a layout that the final extraction refused
LAYOUT_RESULTS = $(PNR_DIR)/$(LAYOUT_NAME)/results/asap7/$(LAYOUT_NAME)/base

pnr-route-timing:
	@db=""; for stage in 5_route 5_2_route 5_1_grt; do \
	  if [ -f $(LAYOUT_RESULTS)/$$stage.odb ]; then db=$(LAYOUT_RESULTS)/$$stage.odb; break; fi; done; \
	if [ -z "$$db" ]; then echo "FAIL pnr-route-timing: no routed database in $(LAYOUT_RESULTS)"; exit 1; fi; \
	sdc=$(LAYOUT_RESULTS)/5_1_grt.sdc; \
	echo "route timing: $$db"; \
	WC_LIB_FILES="$(SYN_LIBS)" BC_LIB_FILES="$(subst _SS_,_FF_,$(SYN_LIBS))" \
	  PLATFORM_DIR=$(SYN_PLATFORM_DIR) LAYOUT_DB=$$db LAYOUT_SDC=$$sdc \
	  LAYOUT_REPORT=$(PNR_DIR)/$(LAYOUT_NAME)/route_timing.rpt $(call route_timing_run,pnr/route_timing.tcl) > $(PNR_DIR)/$(LAYOUT_NAME)/route_timing.log 2>&1 && \
	head -n 2 $(PNR_DIR)/$(LAYOUT_NAME)/route_timing.rpt
