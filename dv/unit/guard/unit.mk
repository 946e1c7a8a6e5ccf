# Guard check unit tests, against a bytewise CRC in the testbench

GUARD_TB_DIR := dv/unit/guard
GUARD_SOURCES := $(RTL_DIR)/gfr_pkg.sv $(RTL_DIR)/gfr_eg_guard.sv $(GUARD_TB_DIR)/tb_guard.sv
GUARD_VLT_OPTIONS := --timing -O2

TESTS += unit_guard unit_guard_small unit_guard_small_sim

unit_guard:
	@$(call vlt_test,$@,tb_guard,$(GUARD_SOURCES),,$(GUARD_VLT_OPTIONS) -GBUILD=0 -GDESCRIPTORS=200)

unit_guard_small:
	@$(call vlt_test,$@,tb_guard,$(GUARD_SOURCES),,$(GUARD_VLT_OPTIONS) -GBUILD=1 -GDESCRIPTORS=200)

unit_guard_small_sim:
	@$(call sim_test,$@,tb_guard,-G BUILD=1 -G DESCRIPTORS=100 $(GUARD_SOURCES))
