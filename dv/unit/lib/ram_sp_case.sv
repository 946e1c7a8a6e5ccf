// Single-port RAM wrapper test case

module ram_sp_case #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned CYCLES = 3000,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  logic                     ce;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model       [DEPTH];
  bit                       written     [DEPTH];
  int unsigned              pool        [   16];
  logic        [ WIDTH-1:0] held;
  bit                       held_valid;
  int unsigned              held_checks;

  gfr_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t ram_sp %0dx%0d: %s", $time, DEPTH, WIDTH, what);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    held_valid = 1'b0;
    held_checks = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end

    // Favour the ends, tile edges and a few random words
    pool[0] = 0;
    pool[1] = DEPTH - 1;
    pool[2] = (DEPTH > 256) ? 255 : DEPTH / 2;
    pool[3] = (DEPTH > 256) ? 256 : DEPTH / 3;
    for (int i = 4; i < 16; i++) begin
      pool[i] = $urandom_range(DEPTH - 1);
    end

    repeat (2) @(negedge clk);
    $display("ram_sp %0dx%0d: running %0d cycles", DEPTH, WIDTH, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data holds the last read until the next one
      if (held_valid) begin
        check(rdata == held, $sformatf("rdata %h, expected %h", rdata, held));
        held_checks++;
      end

      // Pick the next access
      ce = ($urandom_range(9) < 8);
      we = ($urandom_range(1) == 1);
      addr =
          ADDR_W'(($urandom_range(1) == 1) ? pool[$urandom_range(15)] : $urandom_range(DEPTH - 1));
      wdata = random_word();
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (ce) begin
        held_valid = written[addr];
        held = model[addr];
      end
    end

    @(negedge clk);
    ce = 1'b0;
    check(held_checks > CYCLES / 4, "too few reads of written words");
    done = 1'b1;
  end

endmodule
