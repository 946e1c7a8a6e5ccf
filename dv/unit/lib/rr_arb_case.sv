// Round-robin arbiter test case

module rr_arb_case #(
    parameter  int unsigned N      = 4,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned IDX_W  = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  logic                    rst_n;
  logic        [    N-1:0] req;
  logic                    advance;
  logic        [    N-1:0] gnt;
  logic        [IDX_W-1:0] gnt_idx;
  logic                    gnt_valid;

  // Plain model: a pointer and a search upward from it, wrapping at N
  int unsigned             pointer;
  int unsigned             expected_idx;
  bit                      expected_valid;
  int unsigned             grants;
  int unsigned             wraps;
  int unsigned             holds;
  int unsigned             resets;
  int unsigned             wins           [N];

  gfr_rr_arb #(
      .N(N)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .advance  (advance),
      .gnt      (gnt),
      .gnt_idx  (gnt_idx),
      .gnt_valid(gnt_valid)
  );

  task automatic model_pick();
    expected_valid = 1'b0;
    expected_idx   = 0;
    for (int unsigned step = 0; step < N; step++) begin
      if (!expected_valid && req[(pointer+step)%N]) begin
        expected_valid = 1'b1;
        expected_idx   = (pointer + step) % N;
      end
    end
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t rr_arb N=%0d: %s", $time, N, what);
      end
    end
  endtask

  // Draw requests in phases: sparse, dense, all, a single one, then half at random
  function automatic logic [N-1:0] random_req(input int unsigned phase);
    logic [N-1:0] bits;
    bits = '0;
    case (phase)
      0: for (int unsigned i = 0; i < N; i++) bits[i] = ($urandom_range(7) == 0);
      1: for (int unsigned i = 0; i < N; i++) bits[i] = ($urandom_range(3) != 0);
      2: bits = '1;
      3: bits[$urandom_range(N-1)] = 1'b1;
      default: for (int unsigned i = 0; i < N; i++) bits[i] = $urandom_range(1);
    endcase
    return bits;
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
    grants = 0;
    wraps  = 0;
    holds  = 0;
    resets = 0;
    for (int unsigned i = 0; i < N; i++) begin
      wins[i] = 0;
    end
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    pointer = 0;

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    $display("rr_arb N=%0d: running %0d cycles", N, CYCLES);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset now and then, and go back to the first place
      if ($urandom_range(499) == 0) begin
        rst_n   = 1'b0;
        pointer = 0;
        resets++;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Drive requests, and hold the turn in about a third of the cycles
      req = random_req((cycle / 200) % 5);
      advance = ($urandom_range(2) != 0);
      #1;

      // Compare the grant with the model
      model_pick();
      check(gnt_valid == expected_valid, $sformatf(
            "req %b pointer %0d: valid %b, expected %b", req, pointer, gnt_valid, expected_valid));
      if (expected_valid) begin
        check(int'(gnt_idx) == expected_idx, $sformatf(
              "req %b pointer %0d: index %0d, expected %0d", req, pointer, gnt_idx, expected_idx));
        check(gnt == (N'(1) << expected_idx), $sformatf(
              "req %b pointer %0d: grant %b, expected place %0d", req, pointer, gnt, expected_idx));
      end else begin
        check(gnt == '0, $sformatf("grant %b without requests", gnt));
      end

      // Move the model's turn with the design's
      if (expected_valid) begin
        if (advance) begin
          grants++;
          wins[expected_idx]++;
          if (expected_idx == N - 1) begin
            wraps++;
          end
          pointer = (expected_idx + 1) % N;
        end else begin
          holds++;
        end
      end
      @(negedge clk);
    end

    // Every place must have won, and the turn must have wrapped and been held
    for (int unsigned i = 0; i < N; i++) begin
      check(wins[i] > 0, $sformatf("place %0d never granted", i));
    end
    check(wraps > 0, "the turn never wrapped");
    check(holds > 0, "the turn was never held");
    $display("rr_arb N=%0d: %0d grants, %0d holds, %0d wraps, %0d resets, %0d errors", N, grants,
             holds, wraps, resets, errors);
    done = 1'b1;
  end

endmodule
