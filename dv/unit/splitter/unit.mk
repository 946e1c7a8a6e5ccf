# Intake and splitter unit test, on each build, in Verilator and in the simulator

SPLIT_TB_DIR := dv/unit/splitter
SPLIT_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(addprefix $(RTL_DIR)/, \
  gfr_pick_tree.sv gfr_desc_intake.sv gfr_split_prefetch.sv gfr_split_reissue.sv \
  gfr_split_issue.sv gfr_split_cut.sv gfr_split_room.sv gfr_split_pick.sv gfr_split_count.sv \
  gfr_req_splitter.sv) \
  $(SPLIT_TB_DIR)/tb_splitter.sv

TESTS += unit_splitter unit_splitter_small unit_splitter_formal
TESTS += unit_splitter_sim unit_splitter_small_sim

unit_splitter:
	@$(call vlt_test,$@,tb_splitter,$(SPLIT_SOURCES),,-GBUILD=0)

unit_splitter_small:
	@$(call vlt_test,$@,tb_splitter,$(SPLIT_SOURCES),,-GBUILD=1)

unit_splitter_formal:
	@$(call vlt_test,$@,tb_splitter,$(SPLIT_SOURCES),,-GBUILD=2)

unit_splitter_sim:
	@$(call sim_test,$@,tb_splitter,-G BUILD=0 $(SPLIT_SOURCES))

unit_splitter_small_sim:
	@$(call sim_test,$@,tb_splitter,-G BUILD=1 $(SPLIT_SOURCES))
