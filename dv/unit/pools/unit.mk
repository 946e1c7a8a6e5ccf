# Tag manager, block allocator and timer wheel unit tests, on every build in Verilator and on the
# large and small builds in the simulator

POOLS_TB_DIR := dv/unit/pools
POOLS_TEST_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_free_pool.sv \
  $(RTL_DIR)/gfr_tag_mgr.sv $(RTL_DIR)/gfr_buf_alloc.sv $(RTL_DIR)/gfr_timeout.sv \
  $(POOLS_TB_DIR)/tb_pools.sv

TESTS += unit_pools unit_pools_small unit_pools_formal
TESTS += unit_pools_sim unit_pools_small_sim

unit_pools:
	@$(call vlt_test,$@,tb_pools,$(POOLS_TEST_SOURCES),,-GBUILD=0)

unit_pools_small:
	@$(call vlt_test,$@,tb_pools,$(POOLS_TEST_SOURCES),,-GBUILD=1)

unit_pools_formal:
	@$(call vlt_test,$@,tb_pools,$(POOLS_TEST_SOURCES),,-GBUILD=2)

unit_pools_sim:
	@$(call sim_test,$@,tb_pools,-GBUILD=0 $(POOLS_TEST_SOURCES))

unit_pools_small_sim:
	@$(call sim_test,$@,tb_pools,-GBUILD=1 $(POOLS_TEST_SOURCES))
