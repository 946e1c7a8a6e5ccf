// Bank read runs against queued writes

module tb_bank_run;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = DB / LANE_BYTES;
  localparam int unsigned BANK_ROWS = CFG.buf_bytes / DB / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);

  // Bank rule from the buffer description. A read is refused only in a cycle that starts with two
  // queued writes and brings a third, or with a write at its age limit.
  localparam int unsigned MARK = 2;
  localparam int unsigned WAIT_LIMIT = 8;

  // Run shapes
  localparam int unsigned LONGEST_RUN = 7;
  localparam int unsigned MOST_WRITES = 3;
  localparam int unsigned SETTLE_CYCLES = 12;
  localparam int unsigned PLAN_CYCLES = LONGEST_RUN + WAIT_LIMIT + 1;

  logic                                        clk;
  logic                                        rst_n;
  logic         [      1:0]                    bwr_valid;
  gfr_bank_wr_t [      1:0]                    bwr;
  logic         [      1:0][    DATA_BITS-1:0] bwr_data;
  logic         [BANKS-1:0]                    bwr_done;
  logic         [      1:0]                    bwr_next_valid;
  logic         [      1:0][$clog2(BANKS)-1:0] bwr_next_bank;
  logic         [BANKS-1:0]                    brd_valid;
  logic         [BANKS-1:0][  BANK_ADDR_W-1:0] brd_addr;
  logic         [BANKS-1:0]                    brd_gnt;
  logic         [BANKS-1:0]                    brd_busy;
  logic         [BANKS-1:0]                    brd_rvalid;
  logic         [BANKS-1:0][    DATA_BITS-1:0] brd_data;
  logic         [BANKS-1:0][        LANES-1:0] brd_poison;

  string                                       test_name;
  int                                          cycle;
  int                                          errors;
  int                                          runs;
  int                                          reads;
  int                                          refused;

  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .bwr_valid     (bwr_valid),
      .bwr           (bwr),
      .bwr_data      (bwr_data),
      .bwr_done      (bwr_done),
      .bwr_next_valid(bwr_next_valid),
      .bwr_next_bank (bwr_next_bank),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (brd_gnt),
      .brd_busy      (brd_busy),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [DATA_BITS-1:0] pattern(input int bank, input int row);
    return {(DATA_BITS / 32) {32'(bank * 32'h0101_0000 + row * 32'h0000_0301 + 32'h5a00_0000)}};
  endfunction

  // Cycle plan of one run, a read and a write per cycle at most
  bit plan_read [PLAN_CYCLES];
  bit plan_write[PLAN_CYCLES];

  function automatic void clear_plan();
    for (int k = 0; k < int'(PLAN_CYCLES); k++) begin
      plan_read[k]  = 1'b0;
      plan_write[k] = 1'b0;
    end
  endfunction

  // Drive one cycle of the plan after the falling edge and sample the grant before the rising one.
  // The write of the next cycle is shown a cycle ahead, as the writer shows it.
  task automatic drive(input int bank, input int k, input int read_row, input int write_row,
                       output bit granted);
    @(negedge clk);
    brd_valid = '0;
    bwr_valid = '0;
    bwr_next_valid = '0;
    bwr_next_bank = '0;
    if ((k + 1 < int'(PLAN_CYCLES)) && plan_write[k+1]) begin
      bwr_next_valid[0] = 1'b1;
      bwr_next_bank[0]  = bank[$clog2(BANKS)-1:0];
    end
    if (k < 0) begin
      #1;
      granted = 1'b0;
      return;
    end
    if (plan_read[k]) begin
      brd_valid[bank] = 1'b1;
      brd_addr[bank]  = BANK_ADDR_W'(read_row);
    end
    if (plan_write[k]) begin
      bwr_valid[0]  = 1'b1;
      bwr[0]        = '0;
      bwr[0].addr   = MAX_BEAT_ADDR_W'(write_row * BANKS + bank);
      bwr[0].lanes  = MAX_LANES'((1 << LANES) - 1);
      bwr[0].poison = '0;
      bwr_data[0]   = pattern(bank, write_row);
    end
    #1;
    granted = brd_gnt[bank];
  endtask

  task automatic idle(input int bank, input int cycles);
    bit granted;
    clear_plan();
    for (int k = 0; k < cycles; k++) begin
      drive(bank, 0, 0, 0, granted);
    end
  endtask

  // Read a row once the bank is idle and compare it with the pattern written there
  task automatic read_back(input int bank, input int row);
    bit granted;
    clear_plan();
    plan_read[0] = 1'b1;
    drive(bank, 0, row, 0, granted);
    if (!granted) begin
      fail($sformatf("bank %0d refused a read with no traffic", bank));
    end
    drive(bank, 1, 0, 0, granted);
    @(negedge clk);
    #1;
    if (!brd_rvalid[bank]) begin
      fail($sformatf("bank %0d returned no data for row %0d", bank, row));
    end else if (brd_data[bank] !== pattern(bank, row)) begin
      fail($sformatf("bank %0d row %0d holds other data than its queued write", bank, row));
    end
  endtask

  // One run: the egress reads a bank in each of length consecutive cycles, and the writer sends
  // it one write a cycle in the first writes of them, as a stream's back-to-back grants meet the
  // completions of other reads.
  task automatic one_run(input int bank, input int length, input int writes);
    bit granted;
    int queued;
    int base;
    base   = 8 + runs % 4 * 8;
    queued = 0;
    clear_plan();
    for (int k = 0; k < length; k++) begin
      plan_read[k]  = 1'b1;
      plan_write[k] = k < writes;
    end
    drive(bank, -1, 0, 0, granted);
    for (int k = 0; k < length; k++) begin
      bit expect_refused;
      expect_refused = (queued >= int'(MARK)) && plan_write[k];
      drive(bank, k, base + 7, base + k, granted);
      reads++;
      if (!granted) begin
        refused++;
      end
      if (granted == expect_refused) begin
        fail($sformatf(
             "bank %0d, read %0d of a run of %0d with %0d writes: granted %0d with %0d queued",
             bank,
             k,
             length,
             writes,
             granted,
             queued
             ));
      end
      if (!granted) begin
        queued--;
      end
      if (plan_write[k]) begin
        queued++;
      end
    end

    // Let the writes drain within the age limit, then read each one back
    idle(bank, WAIT_LIMIT);
    if (brd_busy[bank]) begin
      fail($sformatf("bank %0d still busy %0d cycles after its run", bank, WAIT_LIMIT));
    end
    for (int k = 0; k < writes; k++) begin
      read_back(bank, base + k);
    end
    idle(bank, SETTLE_CYCLES);
    runs++;
  endtask

  initial begin
    test_name = "tb_bank_run";
    void'($value$plusargs("test=%s", test_name));
    $display("tb_bank_run: build %0d, %0d banks, mark %0d writes", BUILD, BANKS, MARK);
    rst_n = 1'b0;
    bwr_valid = '0;
    bwr = '0;
    bwr_data = '0;
    bwr_next_valid = '0;
    bwr_next_bank = '0;
    brd_valid = '0;
    brd_addr = '0;
    cycle = 0;
    errors = 0;
    runs = 0;
    reads = 0;
    refused = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Walk every bank through runs of three reads and more, with up to three writes behind them
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      for (int length = 3; length <= int'(LONGEST_RUN); length++) begin
        for (int writes = 0; writes <= int'(MOST_WRITES); writes++) begin
          one_run(bank, length, writes);
        end
      end
      $display("cycle %0d: bank %0d done, %0d runs so far", cycle, bank, runs);
    end

    $display("runs %0d, reads %0d, refused %0d", runs, reads, refused);
    if (refused == 0) begin
      fail("no run reached the mark");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
