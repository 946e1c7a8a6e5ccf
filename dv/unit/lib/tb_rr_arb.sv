// Round-robin arbiter unit test

module tb_rr_arb;

  // Widths of the design's pick trees on every build, then two that are not powers of two
  localparam int unsigned CASES = 9;
  localparam int unsigned WIDTHS[CASES] = '{1, 2, 4, 8, 16, 32, 64, 3, 5};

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
    rr_arb_case #(
        .N(WIDTHS[c])
    ) u_case (
        .clk   (clk),
        .done  (done[c]),
        .errors(errors[c]),
        .checks(checks[c])
    );
  end

  initial begin
    if (!$value$plusargs("test=%s", name)) begin
      name = "lib_rr_arb";
    end

    // Wait for every case, with a watchdog
    fork
      wait (&done);
      begin
        repeat (100_000) @(posedge clk);
        $display("ERROR: watchdog expired");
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
    $display("tb_rr_arb: %0d cases, %0d checks, %0d errors", CASES, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_rr_arb failed");
    end
  end

endmodule
