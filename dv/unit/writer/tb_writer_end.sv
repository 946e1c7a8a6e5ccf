// Abort end beside held completion reports

module tb_writer_end;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = DB / LANE_BYTES;
  localparam int unsigned BEATS_PER_BLOCK = CFG.block_bytes / DB;
  localparam int unsigned BANK_ROWS = CFG.buf_bytes / DB / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);

  // One read of four one-beat completions, the first two back to back, a free cycle, then the
  // last two back to back, as the checker sends them around a report gap
  localparam int unsigned COMPLETIONS = 4;
  localparam int CPL_AT[COMPLETIONS] = '{6, 7, 9, 10};
  localparam int unsigned READ_SLOT = 1;
  localparam int unsigned END_SLOT = 2;
  localparam int unsigned FUNC = 0;

  // A bank read on the first completion's bank holds its write, so the first two reports leave
  // late and meet the last two. The read ends before the third write reaches that bank, which is
  // the first bank again on a build with two banks.
  localparam int unsigned HELD_BANK = 0;
  localparam int HOLD_FROM = 6;
  localparam int HOLD_TO = 13;

  // Every end must leave within this many cycles of the last completion report
  localparam int unsigned END_WAIT = 4;
  localparam int unsigned RUN_CYCLES = 48;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           issue_valid;
  gfr_issue_t                                     issue;
  logic                                           cw_valid;
  gfr_cw_t                                        cw;
  logic         [ DATA_BITS-1:0]                  cw_data;
  logic                                           cwe_valid;
  gfr_cw_t                                        cwe;
  logic         [           1:0]                  bwr_valid;
  gfr_bank_wr_t [           1:0]                  bwr;
  logic         [           1:0][  DATA_BITS-1:0] bwr_data;
  logic         [     BANKS-1:0]                  bwr_done;
  logic                                           rpt_valid;
  gfr_sb_rpt_t                                    rpt;
  logic                                           rpte_valid;
  gfr_sb_rpt_t                                    rpte;
  logic        [1:0] rpt_lane_valid;
  gfr_sb_rpt_t [1:0] rpt_lane;

  assign rpt_valid = rpt_lane_valid[0];
  assign rpt = rpt_lane[0];
  assign rpte_valid = rpt_lane_valid[1];
  assign rpte = rpt_lane[1];

  logic                                           fence_done_valid;
  logic         [MAX_FUNC_W-1:0]                  fence_done_func;
  logic                                           rpt_hold;
  logic                                           rpt_low;
  logic         [     BANKS-1:0]                  brd_valid;
  logic         [     BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic         [     BANKS-1:0]                  brd_gnt;
  logic         [     BANKS-1:0]                  brd_rvalid;
  logic         [     BANKS-1:0][  DATA_BITS-1:0] brd_data;
  logic         [     BANKS-1:0][      LANES-1:0] brd_poison;

  int                                             cycle;
  int                                             errors;
  int                                             end_at;
  bit                                             hold_on;
  int                                             report_at        [COMPLETIONS];
  int                                             reports_seen;
  int                                             end_seen;
  int                                             end_report_at;

  gfr_buf_writer #(
      .CFG(CFG)
  ) u_buf_writer (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .cw_valid        (cw_valid),
      .cw              (cw),
      .cw_data         (cw_data),
      .cwe_valid       (cwe_valid),
      .cwe             (cwe),
      .bwr_valid       (bwr_valid),
      .bwr             (bwr),
      .bwr_data        (bwr_data),
      .bwr_done        (bwr_done),
      .rpt_valid       (rpt_lane_valid),
      .rpt             (rpt_lane),
      .fence_done_valid(fence_done_valid),
      .fence_done_func (fence_done_func),
      .rpt_hold        (rpt_hold),
      .rpt_low         (rpt_low)
  );

  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .bwr_valid (bwr_valid),
      .bwr       (bwr),
      .bwr_data  (bwr_data),
      .bwr_done  (bwr_done),
      .brd_valid (brd_valid),
      .brd_addr  (brd_addr),
      .brd_gnt   (brd_gnt),
      .brd_busy  (),
      .brd_rvalid(brd_rvalid),
      .brd_data  (brd_data),
      .brd_poison(brd_poison)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  // Drive the stimulus of one cycle of the case
  function automatic void drive(input int at);
    gfr_issue_t item;
    gfr_cw_t    beat;
    issue_valid <= 1'b0;
    cw_valid    <= 1'b0;
    cwe_valid   <= 1'b0;
    brd_valid   <= '0;

    // Issue the read, its host beats in blocks 0 and up from beat 0
    if (at == 1) begin
      item = '0;
      item.slot = MAX_SLOT_W'(READ_SLOT);
      item.tag = MAX_TAG_IDX_W'(READ_SLOT);
      item.func = MAX_FUNC_W'(FUNC);
      item.length = READ_LEN_W'(COMPLETIONS * DB);
      item.host_beats = HOST_BEATS_W'(COMPLETIONS);
      item.nblocks = READ_BLOCKS_W'((COMPLETIONS + BEATS_PER_BLOCK - 1) / BEATS_PER_BLOCK);
      for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
        item.row[i] = MAX_BLOCK_W'(i);
      end
      issue_valid <= 1'b1;
      issue <= item;
    end

    // Send the completions, one beat each
    for (int k = 0; k < int'(COMPLETIONS); k++) begin
      if (at == CPL_AT[k]) begin
        beat = '0;
        beat.kind = CW_DATA;
        beat.slot = MAX_SLOT_W'(READ_SLOT);
        beat.func = MAX_FUNC_W'(FUNC);
        beat.host_off = READ_LEN_W'(k * DB);
        beat.bytes = READ_LEN_W'(DB);
        beat.first = 1'b1;
        beat.last = 1'b1;
        cw_valid <= 1'b1;
        cw <= beat;
        cw_data <= {(DATA_BITS / 32) {32'(k + 1)}};
      end
    end

    // Offer the abort end of another read on the event port
    if (at == end_at) begin
      beat = '0;
      beat.kind = CW_END;
      beat.slot = MAX_SLOT_W'(END_SLOT);
      beat.func = MAX_FUNC_W'(FUNC);
      beat.first = 1'b1;
      beat.last = 1'b1;
      beat.err = ERR_ABORT;
      cwe_valid <= 1'b1;
      cwe <= beat;
    end

    // Hold the first write with a bank read
    if (hold_on && at >= HOLD_FROM && at <= HOLD_TO) begin
      brd_valid[HELD_BANK] <= 1'b1;
      brd_addr[HELD_BANK]  <= BANK_ADDR_W'(BANK_ROWS - 1);
    end
  endfunction

  // Note the cycle of each report
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (rpte_valid) begin
        fail($sformatf("event lane report of kind %0d", rpte.kind));
      end
      if (rpt_valid && rpt.kind == RPT_BYTES) begin
        if (reports_seen >= int'(COMPLETIONS) || int'(rpt.slot) != READ_SLOT
            || int'(rpt.bytes) != DB) begin
          fail($sformatf("completion report slot %0d of %0d bytes", rpt.slot, rpt.bytes));
        end else begin
          report_at[reports_seen] = cycle;
        end
        reports_seen++;
      end else if (rpt_valid && rpt.kind == RPT_END) begin
        if (int'(rpt.slot) != END_SLOT || rpt.err != ERR_ABORT) begin
          fail($sformatf("end report slot %0d code %0d", rpt.slot, rpt.err));
        end
        end_seen++;
        end_report_at = cycle;
      end else if (rpt_valid) begin
        fail($sformatf("report of kind %0d", rpt.kind));
      end
      drive(cycle);
    end
  end

  // Run the case from reset and return its report cycles
  task automatic run_case(input int end_cycle, input bit hold, output int reports[COMPLETIONS],
                          output int end_cycle_out);
    rst_n = 1'b0;
    issue_valid = 1'b0;
    issue = '0;
    cw_valid = 1'b0;
    cw = '0;
    cw_data = '0;
    cwe_valid = 1'b0;
    cwe = '0;
    brd_valid = '0;
    brd_addr = '0;
    end_at = end_cycle;
    hold_on = hold;
    cycle = 0;
    reports_seen = 0;
    end_seen = 0;
    end_report_at = -1;
    foreach (report_at[k]) report_at[k] = -1;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    #1;
    if (reports_seen != int'(COMPLETIONS)) begin
      fail($sformatf("%0d completion reports, expected %0d", reports_seen, COMPLETIONS));
    end
    if (end_cycle >= 0 && end_seen != 1) begin
      fail($sformatf("end offered at cycle %0d reported %0d times", end_cycle, end_seen));
    end
    reports = report_at;
    end_cycle_out = end_report_at;
  endtask

  initial begin
    int base[COMPLETIONS];
    int with_end[COMPLETIONS];
    int end_report;
    int last_older;
    int cases;
    string test_name;
    test_name = "tb_writer_end";
    void'($value$plusargs("test=%s", test_name));
    errors = 0;
    cases  = 0;
    $display("tb_writer_end: build %0d, %0d-byte bus, %0d banks", BUILD, DB, BANKS);

    // Offer the end in each cycle of the completions and around them, with the first write held
    // by a bank read and with the banks free
    for (int hold = 1; hold >= 0; hold--) begin
      run_case(-1, hold[0], base, end_report);
      $display("bank read %0d: completion reports at %0d %0d %0d %0d", hold, base[0], base[1],
               base[2], base[3]);
      if (hold == 1 && base[1] + 1 < base[2]) begin
        fail("the held write left a free head cycle between the second and third reports");
      end
      for (int at = CPL_AT[0] - 1; at <= CPL_AT[COMPLETIONS-1] + 1; at++) begin
        run_case(at, hold[0], with_end, end_report);
        cases++;
        $display("bank read %0d, end at %0d: completion reports at %0d %0d %0d %0d, end at %0d",
                 hold, at, with_end[0], with_end[1], with_end[2], with_end[3], end_report);

        // No completion report may leave later than it does without the end
        for (int k = 0; k < int'(COMPLETIONS); k++) begin
          if (with_end[k] != base[k]) begin
            fail($sformatf(
                 "bank read %0d, end at %0d: completion %0d reported at %0d, not %0d",
                 hold,
                 at,
                 k,
                 with_end[k],
                 base[k]
                 ));
          end
        end

        // The end follows every completion sent before or beside it, and leaves soon after
        last_older = -1;
        for (int k = 0; k < int'(COMPLETIONS); k++) begin
          if (CPL_AT[k] <= at) begin
            last_older = with_end[k];
          end
        end
        if (end_report >= 0 && end_report <= last_older) begin
          fail($sformatf(
               "end at %0d reported at %0d, before a completion reported at %0d",
               at,
               end_report,
               last_older
               ));
        end
        if (end_report > with_end[COMPLETIONS-1] + int'(END_WAIT)) begin
          fail($sformatf("end at %0d reported only at %0d", at, end_report));
        end
      end
    end

    if (errors == 0 && cases > 0) begin
      $display("%0d cases checked", cases);
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
