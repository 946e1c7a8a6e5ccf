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

# Whole design
synth:
	@$(SYN_PORT_CHECK)
	@$(call synth_run,$(TOP),$(SYN_BUILD),$(SYN_DIR)/$(TOP)_build$(SYN_BUILD),$(SYN_SDC),$(RTL_LIST),$(SYN_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS))

# One unit, such as make synth-unit UNIT=gfr_cpl_check
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "synth-unit: give UNIT=<module>"; exit 1; fi
	@$(SYN_PORT_CHECK)
	@$(call synth_run,$(UNIT),$(SYN_BUILD),$(SYN_DIR)/$(UNIT)_build$(SYN_BUILD),$(SYN_SDC),$(RTL_LIST),$(SYN_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS))
