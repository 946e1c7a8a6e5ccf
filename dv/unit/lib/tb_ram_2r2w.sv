// Two-read two-write RAM wrapper unit test

module tb_ram_2r2w;

  localparam int unsigned CASES = 5;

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

  // Depth 8, width 16 (flops)
  ram_2r2w_case #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_case_0 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  // Depth 128, width 14 (flops, the small scoreboard's progress)
  ram_2r2w_case #(
      .WIDTH(14),
      .DEPTH(128)
  ) u_case_1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // Depth 512, width 14 (four copies of 128x64 tiles 4x1, the large scoreboard's progress)
  ram_2r2w_case #(
      .WIDTH(14),
      .DEPTH(512)
  ) u_case_2 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // Depth 300, width 77 (four copies of 128x64 tiles 3x2)
  ram_2r2w_case #(
      .WIDTH(77),
      .DEPTH(300)
  ) u_case_3 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // Depth 31, width 150 (four copies of 32x46 tiles 1x4)
  ram_2r2w_case #(
      .WIDTH(150),
      .DEPTH(31)
  ) u_case_4 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  initial begin
    if (!$value$plusargs("test=%s", name)) begin
      name = "lib_ram_2r2w";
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
    $display("tb_ram_2r2w: %0d cases, %0d checks, %0d errors", CASES, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_ram_2r2w failed");
    end
  end

endmodule
