# Buffer writer and banked buffer unit tests, in Verilator and in the simulator

WRITER_TB_DIR := dv/unit/writer
BUFFER_TEST_SOURCES := $(LIB_SOURCES) -F $(MODEL_LIST) $(RTL_DIR)/gfr_bank.sv \
  $(RTL_DIR)/gfr_buffer.sv
WRITER_TEST_SOURCES := $(BUFFER_TEST_SOURCES) $(RTL_DIR)/gfr_buf_writer.sv
WRITER_TB := $(WRITER_TB_DIR)/tb_writer_pkg.sv $(WRITER_TB_DIR)/tb_writer.sv
BUFFER_TB := $(WRITER_TB_DIR)/tb_buffer.sv

# Verilator runs, which also give line and branch coverage. The writer's builds take the cover
# points, so the report-queue hold is counted where it is reached.
TESTS += unit_writer unit_writer_small unit_buffer

unit_writer:
	@$(call vlt_test,$@,tb_writer,$(WRITER_TEST_SOURCES) $(COVERAGE_SOURCES) $(WRITER_TB),,-GBUILD=0)

unit_writer_small:
	@$(call vlt_test,$@,tb_writer,$(WRITER_TEST_SOURCES) $(COVERAGE_SOURCES) $(WRITER_TB),,-GBUILD=1)

unit_buffer:
	@$(call vlt_test,$@,tb_buffer,$(BUFFER_TEST_SOURCES) $(BUFFER_TB),,-GBUILD=0)

# Four-state runs with registers starting unknown, on every build
TESTS += unit_writer_sim unit_writer_small_sim unit_writer_formal_sim
TESTS += unit_buffer_small_sim unit_buffer_formal_sim

unit_writer_sim:
	@$(call sim_test,$@,tb_writer,-GBUILD=0 $(WRITER_TEST_SOURCES) $(WRITER_TB))

unit_writer_small_sim:
	@$(call sim_test,$@,tb_writer,-GBUILD=1 $(WRITER_TEST_SOURCES) $(WRITER_TB))

unit_writer_formal_sim:
	@$(call sim_test,$@,tb_writer,-GBUILD=2 $(WRITER_TEST_SOURCES) $(WRITER_TB))

unit_buffer_small_sim:
	@$(call sim_test,$@,tb_buffer,-GBUILD=1 $(BUFFER_TEST_SOURCES) $(BUFFER_TB))

unit_buffer_formal_sim:
	@$(call sim_test,$@,tb_buffer,-GBUILD=2 $(BUFFER_TEST_SOURCES) $(BUFFER_TB))

# Whole 4 KiB completions back to back, half of them with pauses, with an event offered in every
# cycle, which fills the report queue to its hold level
TESTS += unit_writer_hold unit_writer_hold_small

unit_writer_hold:
	@$(call vlt_test,$@,tb_writer,$(WRITER_TEST_SOURCES) $(COVERAGE_SOURCES) $(WRITER_TB),+hold,-GBUILD=0,unit_writer)

unit_writer_hold_small:
	@$(call vlt_test,$@,tb_writer,$(WRITER_TEST_SOURCES) $(COVERAGE_SOURCES) $(WRITER_TB),+hold,-GBUILD=1,unit_writer_small)

# An abort end offered in each cycle around back-to-back completions whose first write a bank read
# holds, checked against the same completions without the end
WRITER_END_TB := $(WRITER_TB_DIR)/tb_writer_pkg.sv $(WRITER_TB_DIR)/tb_writer_end.sv
TESTS += unit_writer_end unit_writer_end_small
TESTS += unit_writer_end_sim unit_writer_end_small_sim unit_writer_end_formal_sim

unit_writer_end:
	@$(call vlt_test,$@,tb_writer_end,$(WRITER_TEST_SOURCES) $(WRITER_END_TB),,-GBUILD=0)

unit_writer_end_small:
	@$(call vlt_test,$@,tb_writer_end,$(WRITER_TEST_SOURCES) $(WRITER_END_TB),,-GBUILD=1)

unit_writer_end_sim:
	@$(call sim_test,$@,tb_writer_end,-GBUILD=0 $(WRITER_TEST_SOURCES) $(WRITER_END_TB))

unit_writer_end_small_sim:
	@$(call sim_test,$@,tb_writer_end,-GBUILD=1 $(WRITER_TEST_SOURCES) $(WRITER_END_TB))

unit_writer_end_formal_sim:
	@$(call sim_test,$@,tb_writer_end,-GBUILD=2 $(WRITER_TEST_SOURCES) $(WRITER_END_TB))

# Runs of bank reads in consecutive cycles with one write a cycle queued behind them, as a stream's
# back-to-back grants meet other reads' completions
TESTS += unit_bank_run unit_bank_run_small

unit_bank_run:
	@$(call vlt_test,$@,tb_bank_run,$(BUFFER_TEST_SOURCES) $(WRITER_TB_DIR)/tb_bank_run.sv,,-GBUILD=0)

unit_bank_run_small:
	@$(call vlt_test,$@,tb_bank_run,$(BUFFER_TEST_SOURCES) $(WRITER_TB_DIR)/tb_bank_run.sv,,-GBUILD=1)
