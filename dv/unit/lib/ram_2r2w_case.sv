// Two-read two-write RAM wrapper test case

module ram_2r2w_case #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned CYCLES = 3000,
    localparam int unsigned PORTS  = 2,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  logic        [PORTS-1:0]             we;
  logic        [PORTS-1:0][ADDR_W-1:0] waddr;
  logic        [PORTS-1:0][ WIDTH-1:0] wdata;
  logic        [PORTS-1:0]             re;
  logic        [PORTS-1:0][ADDR_W-1:0] raddr;
  logic        [PORTS-1:0][ WIDTH-1:0] rdata;

  logic        [WIDTH-1:0]             model       [DEPTH];
  bit                                  written     [DEPTH];
  int unsigned                         pool        [    8];
  logic        [WIDTH-1:0]             expected    [PORTS];
  bit                                  expect_read [PORTS];
  int unsigned                         read_checks;
  int unsigned                         collisions;
  int unsigned                         port_swaps;
  int                                  last_port   [DEPTH];

  gfr_ram_2r2w #(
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

  // Draw addresses from a small pool most of the time, so that ports meet on one word
  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(($urandom_range(3) != 0) ? pool[$urandom_range(7)] : $urandom_range(DEPTH - 1));
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t ram_2r2w %0dx%0d: %s", $time, DEPTH, WIDTH, what);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    read_checks = 0;
    collisions = 0;
    port_swaps = 0;
    we = '0;
    re = '0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int p = 0; p < PORTS; p++) begin
      expect_read[p] = 1'b0;
    end
    for (int i = 0; i < DEPTH; i++) begin
      written[i]   = 1'b0;
      last_port[i] = -1;
    end

    // Favour the ends, tile edges and a few random words
    pool[0] = 0;
    pool[1] = DEPTH - 1;
    pool[2] = (DEPTH > 128) ? 127 : DEPTH / 2;
    pool[3] = (DEPTH > 128) ? 128 : DEPTH / 3;
    for (int i = 4; i < 8; i++) begin
      pool[i] = $urandom_range(DEPTH - 1);
    end

    repeat (2) @(negedge clk);
    $display("ram_2r2w %0dx%0d: running %0d cycles", DEPTH, WIDTH, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the reads of the last cycle
      for (int p = 0; p < PORTS; p++) begin
        if (expect_read[p]) begin
          check(rdata[p] == expected[p], $sformatf(
                "port %0d rdata %h, expected %h", p, rdata[p], expected[p]));
          read_checks++;
        end
      end

      // Pick the next writes, never both to one word, and reads, sometimes of a written word
      for (int p = 0; p < PORTS; p++) begin
        we[p] = ($urandom_range(9) < 6);
        re[p] = ($urandom_range(9) < 7);
        waddr[p] = random_addr();
        wdata[p] = random_word();
      end
      if (we[1] && waddr[1] == waddr[0]) begin
        waddr[1] = ADDR_W'((int'(waddr[0]) + 1) % DEPTH);
      end
      for (int p = 0; p < PORTS; p++) begin
        raddr[p] = ($urandom_range(3) == 0) ? waddr[$urandom_range(1)] : random_addr();
      end

      // The reads see the words before this cycle's writes
      for (int p = 0; p < PORTS; p++) begin
        expect_read[p] = re[p] && written[raddr[p]];
        expected[p] = model[raddr[p]];
        if (re[p] && written[raddr[p]] && ((we[0] && raddr[p] == waddr[0]) ||
                                           (we[1] && raddr[p] == waddr[1]))) begin
          collisions++;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (we[p]) begin
          if (last_port[waddr[p]] >= 0 && last_port[waddr[p]] != p) port_swaps++;
          model[waddr[p]]     = wdata[p];
          written[waddr[p]]   = 1'b1;
          last_port[waddr[p]] = p;
        end
      end
    end

    @(negedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (expect_read[p]) begin
        check(rdata[p] == expected[p], $sformatf("port %0d last read", p));
      end
    end
    we = '0;
    re = '0;
    check(read_checks > CYCLES / 2, "too few reads of written words");
    check(collisions > 10, "too few reads of a word being written");
    check(port_swaps > 10, "too few words written by one port after the other");
    done = 1'b1;
  end

endmodule
