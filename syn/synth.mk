# Synthesis and static timing of the large build, or of one unit as its own top

SYN_DIR := $(BUILD_DIR)/syn
SYN_SDC := syn/gfr.sdc
SYN_PORT_TABLE := syn/unit_ports.tcl
PYTHON ?= python3
SYN_BUILD = $(if $(BUILD),$(BUILD),0)
SYN_THREADS ?= 4

# ASAP7 slow corner, RVT standard cells first (they set the units), then the memory macros
SYN_PLATFORM_DIR ?= $(if $(FLOW_HOME),$(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS := $(basename $(notdir $(call tool_list_files,$(MODEL_LIST))))
SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LIBS := $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# Technology LEF first, then the cell and macro views
SYN_LEF_DIR := $(SYN_PLATFORM_DIR)/lef
SYN_LEFS := $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(SYN_LEF_DIR)/,$(addsuffix .lef,$(SYN_MACROS)))

# Cells that the platform keeps out of synthesis
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/synth.mk

.PHONY: synth synth-unit

# Refuse a table of top ports that no longer matches the top
SYN_PORT_CHECK = $(PYTHON) syn/unit_ports.py --check

# Worst slack of the large build under ideal clocks that the known issues list as missed. The
# target is zero. A run below this figure fails, so that a listed miss cannot grow unnoticed.
SYN_IDEAL_LISTED_PS ?= -100.2

# Judge the large build's worst slack under ideal clocks from a run's summary. The small build is
# laid out whole, and its layout judges it.
syn_ideal_check = awk -F': ' -v build=$(SYN_BUILD) -v listed=$(SYN_IDEAL_LISTED_PS) \
  '/^worst setup slack under ideal clocks/ { found = 1; slack = $$2 + 0 } \
  END { \
    if (!found) { print "FAIL synth ideal: no worst slack under ideal clocks in $(1)"; exit 1 } \
    if (build != 0) { printf "synth ideal: worst slack %.1f ps, not judged on the small build\n", slack; exit 0 } \
    if (slack >= 0) { printf "PASS synth ideal: worst slack %.1f ps\n", slack; exit 0 } \
    if (slack < listed) { printf "FAIL synth ideal: worst slack %.1f ps, below the %.1f ps listed as missed\n", slack, listed; exit 1 } \
    printf "MISS synth ideal: worst slack %.1f ps, listed as missed down to %.1f ps\n", slack, listed }' $(1)

# Whole design
synth:
	@$(SYN_PORT_CHECK)
	@$(call synth_run,$(TOP),$(SYN_BUILD),$(SYN_DIR)/$(TOP)_build$(SYN_BUILD),$(SYN_SDC),$(RTL_LIST),$(SYN_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS))
	@$(call syn_ideal_check,$(SYN_DIR)/$(TOP)_build$(SYN_BUILD)/summary.txt)

# One unit, such as make synth-unit UNIT=gfr_cpl_check
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "synth-unit: give UNIT=<module>"; exit 1; fi
	@$(SYN_PORT_CHECK)
	@$(call synth_run,$(UNIT),$(SYN_BUILD),$(SYN_DIR)/$(UNIT)_build$(SYN_BUILD),$(SYN_SDC),$(RTL_LIST),$(SYN_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS))
