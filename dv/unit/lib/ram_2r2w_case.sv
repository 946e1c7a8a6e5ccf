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

  // Steps of one directed sequence on one word
  localparam int unsigned DIRECTED_STEPS = 8;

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
  int unsigned                         hold_checks;
  int unsigned                         collisions;
  int unsigned                         port_swaps;
  int                                  last_port   [DEPTH];
  string                               phase;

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
        $display("ERROR %0t ram_2r2w %0dx%0d %s: %s", $time, DEPTH, WIDTH, phase, what);
      end
    end
  endtask

  // Check what the ports show after the last cycle: the word read then, or the one read before
  // it while the port has not read again
  task automatic check_reads();
    for (int p = 0; p < PORTS; p++) begin
      if (expect_read[p]) begin
        check(rdata[p] == expected[p], $sformatf(
              "port %0d rdata %h, expected %h", p, rdata[p], expected[p]));
      end
    end
  endtask

  // Take this cycle's reads and writes into the model. Reads see the words before this cycle's
  // writes, and a port that does not read keeps its last word.
  task automatic apply_cycle();
    for (int p = 0; p < PORTS; p++) begin
      if (re[p]) begin
        expect_read[p] = written[raddr[p]];
        expected[p] = model[raddr[p]];
        if (expect_read[p]) begin
          read_checks++;
        end
        if (written[raddr[p]] && ((we[0] && raddr[p] == waddr[0]) ||
                                  (we[1] && raddr[p] == waddr[1]))) begin
          collisions++;
        end
      end else if (expect_read[p]) begin
        hold_checks++;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (we[p]) begin
        if (last_port[waddr[p]] >= 0 && last_port[waddr[p]] != p) begin
          port_swaps++;
        end
        model[waddr[p]]     = wdata[p];
        written[waddr[p]]   = 1'b1;
        last_port[waddr[p]] = p;
      end
    end
  endtask

  // Drive one step of a directed sequence on one word. The word was last written by port
  // first_port; port write_port writes it in step 1 and the other port in step 2, while port
  // read_port reads it in the same cycle as each write and in the cycle after.
  task automatic directed_step(input int unsigned step, input logic [ADDR_W-1:0] addr,
                               input int unsigned first_port, input int unsigned write_port,
                               input int unsigned read_port);
    int unsigned other_write;
    int unsigned other_read;
    other_write = 1 - write_port;
    other_read = 1 - read_port;
    we = '0;
    re = '0;
    for (int p = 0; p < PORTS; p++) begin
      waddr[p] = addr;
      raddr[p] = addr;
      wdata[p] = random_word();
    end
    case (step)
      // Write the word from the first port
      0: we[first_port] = 1'b1;
      // Write it from the write port and read it from both ports in the same cycle
      1: begin
        we[write_port] = 1'b1;
        re = '1;
      end
      // Write it from the other port, read it again on the read port, hold the other
      2: begin
        we[other_write] = 1'b1;
        re[read_port]   = 1'b1;
      end
      // Read the last write on both ports
      3: re = '1;
      // Hold both ports across a write
      4: we[write_port] = 1'b1;
      // Write again from the same port while the read port reads
      5: begin
        we[write_port] = 1'b1;
        re[read_port]  = 1'b1;
      end
      // Read on the other port alone
      6: re[other_read] = 1'b1;
      // Write from both ports, to the word and to its neighbour, and read both
      default: begin
        we = '1;
        waddr[other_write] = ADDR_W'((int'(addr) + 1) % DEPTH);
        raddr[other_read] = waddr[other_write];
        re = '1;
      end
    endcase
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    read_checks = 0;
    hold_checks = 0;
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

    // Run every order of ports on a word written in one cycle and read in that cycle and the next
    phase = "directed";
    $display("ram_2r2w %0dx%0d: running the directed port orders", DEPTH, WIDTH);
    for (int unsigned order = 0; order < 8; order++) begin
      for (int unsigned step = 0; step < DIRECTED_STEPS; step++) begin
        @(negedge clk);
        check_reads();
        directed_step(step, ADDR_W'(pool[order%4]), order % 2, (order / 2) % 2, order / 4);
        apply_cycle();
      end
    end

    phase = "random";
    $display("ram_2r2w %0dx%0d: running %0d random cycles", DEPTH, WIDTH, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_reads();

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
      apply_cycle();
    end

    // Check the last reads, then hold for a cycle
    @(negedge clk);
    check_reads();
    we = '0;
    re = '0;
    apply_cycle();
    @(negedge clk);
    check_reads();

    check(read_checks > CYCLES / 2, "too few reads of written words");
    check(hold_checks > CYCLES / 10, "too few cycles of held read data");
    check(collisions > 10, "too few reads of a word being written");
    check(port_swaps > 10, "too few words written by one port after the other");
    $display("ram_2r2w %0dx%0d: %0d reads, %0d held, %0d collisions, %0d port swaps", DEPTH, WIDTH,
             read_checks, hold_checks, collisions, port_swaps);
    done = 1'b1;
  end

endmodule
