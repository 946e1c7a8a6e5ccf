# Egress and scoreboard unit tests, in Verilator and in the simulator

EGRESS_TB_DIR := dv/unit/egress
EGRESS_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_eg_guard.sv \
  $(RTL_DIR)/gfr_egress_pack.sv $(RTL_DIR)/gfr_egress_intake.sv $(RTL_DIR)/gfr_egress.sv \
  $(EGRESS_TB_DIR)/tb_egress.sv
SCOREBOARD_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_pick_tree.sv \
  $(RTL_DIR)/lib/gfr_ram_2r2w.sv $(RTL_DIR)/gfr_scoreboard.sv $(EGRESS_TB_DIR)/tb_scoreboard.sv

# The testbenches wait on clock edges inside their tasks
EGRESS_VLT_OPTIONS := --timing -O2 $(EGRESS_TB_DIR)/tb_egress.vlt

TESTS += unit_egress unit_egress_small unit_egress_formal
TESTS += unit_scoreboard unit_scoreboard_small unit_scoreboard_formal
TESTS += unit_egress_small_sim unit_scoreboard_small_sim

unit_egress:
	@$(call vlt_test,$@,tb_egress,$(EGRESS_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=0)

unit_egress_small:
	@$(call vlt_test,$@,tb_egress,$(EGRESS_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=1)

unit_egress_formal:
	@$(call vlt_test,$@,tb_egress,$(EGRESS_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=2)

unit_scoreboard:
	@$(call vlt_test,$@,tb_scoreboard,$(SCOREBOARD_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=0)

unit_scoreboard_small:
	@$(call vlt_test,$@,tb_scoreboard,$(SCOREBOARD_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=1)

unit_scoreboard_formal:
	@$(call vlt_test,$@,tb_scoreboard,$(SCOREBOARD_SOURCES),,$(EGRESS_VLT_OPTIONS) -GBUILD=2)

unit_egress_small_sim:
	@$(call sim_test,$@,tb_egress,-G BUILD=1 $(EGRESS_SOURCES))

unit_scoreboard_small_sim:
	@$(call sim_test,$@,tb_scoreboard,-G BUILD=1 $(SCOREBOARD_SOURCES))
