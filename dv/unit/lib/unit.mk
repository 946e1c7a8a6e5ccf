# Library unit tests, in Verilator and in the simulator

LIB_TB_DIR := dv/unit/lib
LIB_TEST_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST)
LIB_2R2W_SOURCES := $(LIB_TEST_SOURCES) $(RTL_DIR)/lib/gfr_ram_2r2w.sv $(LIB_TB_DIR)/ram_2r2w_case.sv \
  $(LIB_TB_DIR)/tb_ram_2r2w.sv
LIB_PICK_TREE_SOURCES := $(LIB_TEST_SOURCES) $(RTL_DIR)/gfr_pick_tree.sv \
  $(LIB_TB_DIR)/pick_tree_case.sv $(LIB_TB_DIR)/tb_pick_tree.sv

# Loops over the picker's requesters stay loops in the Verilator model, which took its build from
# over three minutes to under one
LIB_PICK_TREE_OPTIONS := --unroll-count 4

TESTS += lib_fifo lib_ram_sp lib_ram_1r1w lib_ram_2r2w lib_rr_arb lib_pick_tree
TESTS += lib_fifo_sim lib_ram_sp_sim lib_ram_1r1w_sim lib_ram_2r2w_sim lib_rr_arb_sim lib_pick_tree_sim

lib_fifo:
	@$(call vlt_test,$@,tb_fifo,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/tb_fifo.sv)

lib_ram_sp:
	@$(call vlt_test,$@,tb_ram_sp,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/ram_sp_case.sv $(LIB_TB_DIR)/tb_ram_sp.sv)

lib_ram_1r1w:
	@$(call vlt_test,$@,tb_ram_1r1w,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/ram_1r1w_case.sv $(LIB_TB_DIR)/tb_ram_1r1w.sv)

lib_ram_2r2w:
	@$(call vlt_test,$@,tb_ram_2r2w,$(LIB_2R2W_SOURCES))

lib_fifo_sim:
	@$(call sim_test,$@,tb_fifo,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/tb_fifo.sv)

lib_ram_sp_sim:
	@$(call sim_test,$@,tb_ram_sp,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/ram_sp_case.sv $(LIB_TB_DIR)/tb_ram_sp.sv)

lib_ram_1r1w_sim:
	@$(call sim_test,$@,tb_ram_1r1w,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/ram_1r1w_case.sv $(LIB_TB_DIR)/tb_ram_1r1w.sv)

lib_ram_2r2w_sim:
	@$(call sim_test,$@,tb_ram_2r2w,$(LIB_2R2W_SOURCES))

lib_rr_arb:
	@$(call vlt_test,$@,tb_rr_arb,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/rr_arb_case.sv $(LIB_TB_DIR)/tb_rr_arb.sv)

lib_rr_arb_sim:
	@$(call sim_test,$@,tb_rr_arb,$(LIB_TEST_SOURCES) $(LIB_TB_DIR)/rr_arb_case.sv $(LIB_TB_DIR)/tb_rr_arb.sv)

lib_pick_tree:
	@$(call vlt_test,$@,tb_pick_tree,$(LIB_PICK_TREE_SOURCES),,$(LIB_PICK_TREE_OPTIONS))

lib_pick_tree_sim:
	@$(call sim_test,$@,tb_pick_tree,$(LIB_PICK_TREE_SOURCES))
