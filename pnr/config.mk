# Guardafui-ROB layout settings for ASAP7

# DESIGN_NAME, BUILD and SYNTH_NETLIST_FILES come from the command line.
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)_build$(BUILD)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_DIR)/syn/gfr.sdc

# Memory macros, the same list that the simulation models follow
MACRO_NAMES := $(basename $(notdir $(shell grep -v -e '^//' -e '^\s*$$' $(PROJECT_DIR)/rtl/sim_models.f)))
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(MACRO_NAMES)))
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,$(addsuffix .lib,$(MACRO_NAMES)))

# The fake macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the flow's own steps, both corners for repair and sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO = 2 2

# The buffer's 16 macros are placed by hand
ifeq ($(DESIGN_NAME),gfr_buffer)
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/buffer_macros.tcl
endif

# Put the macro pins on the routing grid and keep M5 off their column (0.2 um outside the
# macro edge). Without the M5 blockage the router drops its vias inside the pins and leaves
# hundreds of spacing faults against the macro's own power straps.
export POST_MACRO_PLACE_TCL = $(PROJECT_DIR)/pnr/macro_grid.tcl
export MACRO_PIN_KEEPOUT ?= 0.2

# Pins on every track of two layers each way, because some units carry more port bits than a
# die of their area has room for at the usual spacing
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair every failing end, and pad hold a little past zero
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# Repair the splitter's setup to 20 ps past zero. Its paths from func_cfg into the P1 registers
# end within a few picoseconds of zero after global routing and lose some more to the detailed
# route's wires.
ifeq ($(DESIGN_NAME),gfr_req_splitter)
export SETUP_SLACK_MARGIN = 20
endif

# Time the reset tree once placement has buffered it
export PRE_CTS_TCL = $(PROJECT_DIR)/pnr/reset_timing.tcl

# Write the sign-off figures at both corners
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/signoff.tcl
