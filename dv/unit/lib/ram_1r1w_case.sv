// One-read one-write RAM wrapper test case

module ram_1r1w_case #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned CYCLES = 3000,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  logic                     we;
  logic        [ADDR_W-1:0] waddr;
  logic        [ WIDTH-1:0] wdata;
  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model       [DEPTH];
  bit                       written     [DEPTH];
  int unsigned              pool        [   16];
  logic        [ WIDTH-1:0] expected;
  bit                       expect_read;
  int unsigned              read_checks;
  int unsigned              collisions;

  gfr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(($urandom_range(1) == 1) ? pool[$urandom_range(15)] : $urandom_range(DEPTH - 1));
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t ram_1r1w %0dx%0d: %s", $time, DEPTH, WIDTH, what);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    expect_read = 1'b0;
    read_checks = 0;
    collisions = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end

    // Favour the ends, tile edges and a few random words
    pool[0] = 0;
    pool[1] = DEPTH - 1;
    pool[2] = (DEPTH > 128) ? 127 : DEPTH / 2;
    pool[3] = (DEPTH > 128) ? 128 : DEPTH / 3;
    for (int i = 4; i < 16; i++) begin
      pool[i] = $urandom_range(DEPTH - 1);
    end

    repeat (2) @(negedge clk);
    $display("ram_1r1w %0dx%0d: running %0d cycles", DEPTH, WIDTH, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the read of the last cycle
      if (expect_read) begin
        check(rdata == expected, $sformatf("rdata %h, expected %h", rdata, expected));
        read_checks++;
      end

      // Pick the next write and read, sometimes of one word
      we = ($urandom_range(9) < 6);
      re = ($urandom_range(9) < 6);
      waddr = random_addr();
      raddr = ($urandom_range(3) == 0) ? waddr : random_addr();
      wdata = random_word();

      // The read sees the word before this cycle's write
      expect_read = re && written[raddr];
      expected = model[raddr];
      if (re && we && (raddr == waddr) && written[raddr]) begin
        collisions++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    if (expect_read) begin
      check(rdata == expected, "last read");
    end
    we = 1'b0;
    re = 1'b0;
    check(read_checks > CYCLES / 4, "too few reads of written words");
    check(collisions > 10, "too few reads of the word being written");
    done = 1'b1;
  end

endmodule
