# Register, statistics, interrupt and reconfiguration unit test, on the large and small builds,
# in Verilator and in the simulator

UNIT_REGS_SOURCES := $(RTL_DIR)/gfr_pkg.sv $(RTL_DIR)/gfr_regs_pkg.sv $(RTL_DIR)/gfr_regs_read.sv \
  $(RTL_DIR)/gfr_regs.sv $(RTL_DIR)/gfr_stats.sv $(RTL_DIR)/gfr_irq.sv $(RTL_DIR)/gfr_reconfig.sv \
  dv/unit/regs/tb_regs.sv

# Loops stay loops in the Verilator model, which keeps its build short
UNIT_REGS_OPTIONS := --unroll-count 4

TESTS += unit_regs unit_regs_small unit_regs_sim unit_regs_small_sim

unit_regs:
	@$(call vlt_test,$@,tb_regs,$(UNIT_REGS_SOURCES),,$(UNIT_REGS_OPTIONS) -GBUILD=0)

unit_regs_small:
	@$(call vlt_test,$@,tb_regs,$(UNIT_REGS_SOURCES),,$(UNIT_REGS_OPTIONS) -GBUILD=1)

unit_regs_sim:
	@$(call sim_test,$@,tb_regs,-G BUILD=0 $(UNIT_REGS_SOURCES))

unit_regs_small_sim:
	@$(call sim_test,$@,tb_regs,-G BUILD=1 $(UNIT_REGS_SOURCES))

# Descriptor intake around a function reset, on the large and small builds in Verilator
UNIT_INTAKE_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_pick_tree.sv \
  $(RTL_DIR)/gfr_desc_intake.sv dv/unit/regs/tb_intake.sv

TESTS += unit_intake unit_intake_small

unit_intake:
	@$(call vlt_test,$@,tb_intake,$(UNIT_INTAKE_SOURCES),,-GBUILD=0)

unit_intake_small:
	@$(call vlt_test,$@,tb_intake,$(UNIT_INTAKE_SOURCES),,-GBUILD=1)

# Register file, reconfiguration and intake together, for the order in which the intake sees a
# function reset and the enables it clears
UNIT_RESET_INTAKE_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_regs_pkg.sv \
  $(RTL_DIR)/gfr_regs_read.sv $(RTL_DIR)/gfr_regs.sv $(RTL_DIR)/gfr_reconfig.sv \
  $(RTL_DIR)/gfr_pick_tree.sv $(RTL_DIR)/gfr_desc_intake.sv dv/unit/regs/tb_reset_intake.sv

TESTS += unit_reset_intake unit_reset_intake_small

unit_reset_intake:
	@$(call vlt_test,$@,tb_reset_intake,$(UNIT_RESET_INTAKE_SOURCES),,$(UNIT_REGS_OPTIONS) -GBUILD=0)

unit_reset_intake_small:
	@$(call vlt_test,$@,tb_reset_intake,$(UNIT_RESET_INTAKE_SOURCES),,$(UNIT_REGS_OPTIONS) -GBUILD=1)
