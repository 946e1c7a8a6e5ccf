// Two-level picker unit test

module tb_pick_tree;

  // Every shape of the design's pick trees on the three builds, then a few more at each member
  // stage
  localparam int unsigned CASES = 13;
  localparam int unsigned SIZES[CASES] = '{2, 8, 16, 64, 128, 512, 16, 8, 128, 512, 8, 16, 64};
  localparam int unsigned GROUP_SIZES[CASES] = '{2, 8, 8, 8, 16, 16, 4, 4, 16, 16, 8, 4, 8};
  localparam bit STAGES[CASES] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1};
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  logic                    clk;
  logic        [CASES-1:0] done;
  int unsigned             errors       [CASES];
  int unsigned             checks       [CASES];
  int unsigned             total_errors;
  int unsigned             total_checks;
  string                   name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    pick_tree_case #(
        .N           (SIZES[c]),
        .GROUP       (GROUP_SIZES[c]),
        .MEMBER_STAGE(STAGES[c])
    ) u_case (
        .clk   (clk),
        .done  (done[c]),
        .errors(errors[c]),
        .checks(checks[c])
    );
  end

  initial begin
    if (!$value$plusargs("test=%s", name)) begin
      name = "lib_pick_tree";
    end

    // Wait for every case, with a watchdog
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any

    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < CASES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    if (!(&done)) begin
      total_errors++;
    end
    $display("tb_pick_tree: %0d cases, %0d checks, %0d errors", CASES, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_pick_tree failed");
    end
  end

endmodule
