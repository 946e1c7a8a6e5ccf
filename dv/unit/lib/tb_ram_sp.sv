// Single-port RAM wrapper unit test

module tb_ram_sp;

  localparam int unsigned CASES = 6;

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

  // Depth 16, width 8 (flops)
  ram_sp_case #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_case_0 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  // Depth 300, width 77 (256x32 tiles 2x3)
  ram_sp_case #(
      .WIDTH(77),
      .DEPTH(300)
  ) u_case_1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // Depth 256, width 1024 (256x256 tiles 1x4)
  ram_sp_case #(
      .WIDTH(1024),
      .DEPTH(256)
  ) u_case_2 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // Depth 64, width 256 (64x256)
  ram_sp_case #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_case_3 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // Depth 1500, width 39 (2048x39)
  ram_sp_case #(
      .WIDTH(39),
      .DEPTH(1500)
  ) u_case_4 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // Depth 128, width 64 (128x64)
  ram_sp_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_case_5 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  initial begin
    if (!$value$plusargs("test=%s", name)) begin
      name = "lib_ram_sp";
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
    $display("tb_ram_sp: %0d cases, %0d checks, %0d errors", CASES, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_ram_sp failed");
    end
  end

endmodule
