# Completion checker and scoreboard unit tests, on the large and small builds, in Verilator and
# in the simulator

CHECK_TB_DIR := dv/unit/check
CHECK_TEST_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) \
  $(RTL_DIR)/gfr_pick_tree.sv $(RTL_DIR)/gfr_check_tags.sv $(RTL_DIR)/gfr_check_events.sv \
  $(RTL_DIR)/gfr_check_verdict.sv $(RTL_DIR)/gfr_cpl_check.sv $(RTL_DIR)/lib/gfr_ram_2r2w.sv \
  $(RTL_DIR)/gfr_scoreboard.sv $(CHECK_TB_DIR)/tb_check_pkg.sv $(CHECK_TB_DIR)/tb_check.sv

CHECK_CASES_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) \
  $(RTL_DIR)/gfr_pick_tree.sv $(RTL_DIR)/gfr_check_tags.sv $(RTL_DIR)/gfr_check_events.sv \
  $(RTL_DIR)/gfr_check_verdict.sv $(RTL_DIR)/gfr_cpl_check.sv $(CHECK_TB_DIR)/tb_check_cases.sv

TESTS += unit_check unit_check_small unit_check_sim unit_check_small_sim
TESTS += unit_check_cases unit_check_cases_small

unit_check:
	@$(call vlt_test,$@,tb_check,$(CHECK_TEST_SOURCES),,-GBUILD=0)

unit_check_small:
	@$(call vlt_test,$@,tb_check,$(CHECK_TEST_SOURCES),,-GBUILD=1)

unit_check_sim:
	@$(call sim_test,$@,tb_check,-G BUILD=0 $(CHECK_TEST_SOURCES))

unit_check_small_sim:
	@$(call sim_test,$@,tb_check,-G BUILD=1 $(CHECK_TEST_SOURCES))

unit_check_cases:
	@$(call vlt_test,$@,tb_check_cases,$(CHECK_CASES_SOURCES),,-GBUILD=0)

unit_check_cases_small:
	@$(call vlt_test,$@,tb_check_cases,$(CHECK_CASES_SOURCES),,-GBUILD=1)
