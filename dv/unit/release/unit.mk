# Release sequencer and egress unit tests, on every build, in Verilator and in the simulator

RELEASE_TB_DIR := dv/unit/release
RELEASE_SEQ_SOURCES := $(addprefix $(RTL_DIR)/,gfr_release_list.sv gfr_release_credits.sv \
  gfr_release_pick.sv gfr_release_seq.sv)
RELEASE_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RELEASE_SEQ_SOURCES) \
  $(RTL_DIR)/gfr_eg_guard.sv $(RTL_DIR)/gfr_egress_pack.sv $(RTL_DIR)/gfr_egress_intake.sv \
  $(RTL_DIR)/gfr_egress.sv $(RELEASE_TB_DIR)/tb_release.sv

# The testbench waits on clock edges inside its tasks
RELEASE_VLT_OPTIONS := --timing -O2

TESTS += unit_release unit_release_small unit_release_formal
TESTS += unit_release_close unit_release_close_small
TESTS += unit_release_sim unit_release_small_sim unit_release_formal_sim

unit_release:
	@$(call vlt_test,$@,tb_release,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=0)

unit_release_small:
	@$(call vlt_test,$@,tb_release,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=1)

unit_release_formal:
	@$(call vlt_test,$@,tb_release,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=2)

# Null beats through the egress, with the open streams taken from it
unit_release_close:
	@$(call vlt_test,$@,tb_release,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=0 -GCLOSE_TO_EGRESS=1)

unit_release_close_small:
	@$(call vlt_test,$@,tb_release,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=1 -GCLOSE_TO_EGRESS=1)

unit_release_sim:
	@$(call sim_test,$@,tb_release,-G BUILD=0 $(RELEASE_SOURCES))

unit_release_small_sim:
	@$(call sim_test,$@,tb_release,-G BUILD=1 $(RELEASE_SOURCES))

unit_release_formal_sim:
	@$(call sim_test,$@,tb_release,-G BUILD=2 $(RELEASE_SOURCES))

# Grant rate of the sequencer alone with two streams ready, every turn a single grant
RELEASE_RATE_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RELEASE_SEQ_SOURCES) \
  $(RELEASE_TB_DIR)/tb_release_rate.sv

TESTS += unit_release_rate unit_release_rate_small unit_release_rate_formal unit_release_rate_small_sim

unit_release_rate:
	@$(call vlt_test,$@,tb_release_rate,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_RATE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=0)

unit_release_rate_small:
	@$(call vlt_test,$@,tb_release_rate,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_RATE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=1)

unit_release_rate_formal:
	@$(call vlt_test,$@,tb_release_rate,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_RATE_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=2)

unit_release_rate_small_sim:
	@$(call sim_test,$@,tb_release_rate,-G BUILD=1 $(RELEASE_RATE_SOURCES))

# Both done lanes into the sequencer alone: directed races and random traffic, with the release
# properties bound
RELEASE_LANES_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RELEASE_SEQ_SOURCES) \
  dv/formal/gfr_release_props.sv $(RELEASE_TB_DIR)/tb_release_lanes.sv

TESTS += unit_release_lanes unit_release_lanes_small unit_release_lanes_formal
TESTS += unit_release_lanes_small_sim

unit_release_lanes:
	@$(call vlt_test,$@,tb_release_lanes,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_LANES_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=0)

unit_release_lanes_small:
	@$(call vlt_test,$@,tb_release_lanes,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_LANES_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=1)

unit_release_lanes_formal:
	@$(call vlt_test,$@,tb_release_lanes,$(RELEASE_TB_DIR)/tb_release.vlt $(RELEASE_LANES_SOURCES),,$(RELEASE_VLT_OPTIONS) -GBUILD=2)

unit_release_lanes_small_sim:
	@$(call sim_test,$@,tb_release_lanes,-G BUILD=1 $(RELEASE_LANES_SOURCES))
