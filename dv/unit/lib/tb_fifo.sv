// FIFO unit test

module tb_fifo;

  typedef struct packed {
    logic [6:0]  tag;
    logic [12:0] length;
  } item_t;

  localparam int unsigned DEPTH = 5;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 4000;

  logic                      clk;
  logic                      rst_n;
  logic                      push;
  item_t                     din;
  logic                      pop;
  item_t                     dout;
  logic                      empty;
  logic                      full;
  logic        [COUNT_W-1:0] count;

  logic                      one_push;
  logic                      one_pop;
  item_t                     one_din;
  item_t                     one_dout;
  logic                      one_empty;
  logic                      one_full;
  logic                      one_count;

  item_t                     expected    [$];
  item_t                     one_expected[$];
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               full_seen;
  int unsigned               both_seen;
  string                     name;

  gfr_fifo #(
      .T    (item_t),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .din  (din),
      .pop  (pop),
      .dout (dout),
      .empty(empty),
      .full (full),
      .count(count)
  );

  gfr_fifo #(
      .T    (item_t),
      .DEPTH(1)
  ) dut_one (
      .clk  (clk),
      .rst_n(rst_n),
      .push (one_push),
      .din  (one_din),
      .pop  (one_pop),
      .dout (one_dout),
      .empty(one_empty),
      .full (one_full),
      .count(one_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: %s", $time, what);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", name)) begin
      name = "lib_fifo";
    end
    errors = 0;
    checks = 0;
    full_seen = 0;
    both_seen = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    din = '0;
    one_push = 1'b0;
    one_pop = 1'b0;
    one_din = '0;

    // Hold reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_fifo: reset released, running %0d cycles", CYCLES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the state left by the last edge
      check(count == COUNT_W'(expected.size()), $sformatf(
            "count %0d, expected %0d", count, expected.size()));
      check(empty == (expected.size() == 0), "empty flag");
      check(full == (expected.size() == DEPTH), "full flag");
      if (expected.size() != 0) begin
        check(dout == expected[0], $sformatf("dout %h, expected %h", dout, expected[0]));
      end
      check(one_empty == (one_expected.size() == 0), "depth-1 empty flag");
      check(one_full == (one_expected.size() == 1), "depth-1 full flag");
      check(one_count == (one_expected.size() == 1), "depth-1 count");
      if (one_expected.size() != 0) begin
        check(one_dout == one_expected[0], "depth-1 dout");
      end
      full_seen += int'(full);

      // Drive the next cycle, favouring fill in the first half and drain in the second
      push = !full && ($urandom_range(99) < ((cycle % 400) < 200 ? 70 : 30));
      pop = !empty && ($urandom_range(99) < ((cycle % 400) < 200 ? 30 : 70));
      din = item_t'($urandom);
      one_push = !one_full && ($urandom_range(1) == 1);
      one_pop = !one_empty && ($urandom_range(1) == 1);
      one_din = item_t'($urandom);
      both_seen += int'(push && pop);

      // Update the model
      if (pop) begin
        void'(expected.pop_front());
      end
      if (push) begin
        expected.push_back(din);
      end
      if (one_pop) begin
        void'(one_expected.pop_front());
      end
      if (one_push) begin
        one_expected.push_back(one_din);
      end
    end

    check(full_seen > 0, "FIFO never filled");
    check(both_seen > 0, "no push and pop in one cycle");
    $display("tb_fifo: %0d checks, %0d errors, full for %0d cycles", checks, errors, full_seen);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_fifo failed");
    end
  end

endmodule
