// Release stream credits

module gfr_release_credits
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Consumer credits
    input  logic                    credit_valid,
    input  logic [     TDEST_W-1:0] credit_stream,
    input  logic [CREDIT_RET_W-1:0] credit_count,
    output logic                    return_valid,
    output logic [    STREAM_W-1:0] return_stream,
    output logic [    CREDIT_W-1:0] return_count,

    // Grant of this cycle and the credits it leaves
    input logic                grant_fire,
    input logic                grant_close,
    input logic [ STREAMS-1:0] grant_onehot,
    input logic [CREDIT_W-1:0] grant_credits,

    // Credits of every stream, and the take of the last grant
    output logic [ STREAMS-1:0][CREDIT_W-1:0] credits,
    output logic [ STREAMS-1:0][CREDIT_W-1:0] credit_now,
    output logic [ STREAMS-1:0]               credit_any,
    output logic                              take_any,
    output logic [CREDIT_W-1:0]               take_result,

    // Null beats
    input  logic [ STREAMS-1:0] kill,
    input  logic [ STREAMS-1:0] stream_open,
    input  logic                close_pop,
    input  logic [STREAM_W-1:0] close_pop_stream,
    output logic [ STREAMS-1:0] pending_close,
    output logic [ STREAMS-1:0] close_taken,
    output logic [ STREAMS-1:0] close_held,
    output logic [ STREAMS-1:0] stream_closing
);

  function automatic logic [STREAMS-1:0] onehot_of(input logic [STREAM_W-1:0] stream);
    logic [STREAMS-1:0] onehot;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      onehot[s] = (stream == STREAM_W'(s));
    end
    return onehot;
  endfunction

  logic [ STREAMS-1:0]               return_hit;
  logic [CREDIT_W-1:0]               return_add;
  logic [ STREAMS-1:0]               has_credit;
  logic [ STREAMS-1:0][CREDIT_W-1:0] credits_next;
  logic [ STREAMS-1:0]               has_credit_next;
  logic [ STREAMS-1:0]               take_hit;
  logic                              take_left;
  logic [ STREAMS-1:0]               close_queued;
  logic [ STREAMS-1:0]               close_owed;

  // Register credit returns and their stream decode, which keeps the port off the grant decision
  // and the decode off the credit adders. The count is registered twice. The copy on the port
  // feeds only the two sizings, and the other feeds the adders of every stream, whose fan-out
  // had put the sizing over the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid  <= 1'b0;
      return_stream <= '0;
      return_hit    <= '0;
      return_count  <= '0;
      return_add    <= '0;
    end else begin
      return_valid  <= credit_valid;
      return_stream <= credit_stream[STREAM_W-1:0];
      return_hit    <= credit_valid ? onehot_of(credit_stream[STREAM_W-1:0]) : '0;
      return_count  <= CREDIT_W'(credit_count);
      return_add    <= CREDIT_W'(credit_count);
    end
  end

  // Count credits. A grant's stream takes the credits that the sizing left in the next cycle,
  // which keeps the fan-out to every stream off the sizing path. Until then the stream's credits
  // are shown from the registered take, which holds the result rather than the operands, so no
  // subtraction sits in front of the next sizing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_hit    <= '0;
      take_any    <= 1'b0;
      take_result <= '0;
      close_taken <= '0;
    end else begin
      take_hit    <= grant_fire ? grant_onehot : '0;
      take_any    <= grant_fire;
      take_result <= grant_credits;
      close_taken <= (grant_fire && grant_close) ? grant_onehot : '0;
    end
  end

  assign take_left = take_result != '0;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      credit_now[s] = take_hit[s] ? take_result : credits[s];
      credit_any[s] = take_hit[s] ? take_left : has_credit[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (return_hit[s]) begin
        credits_next[s] = credit_now[s] + return_add;
        has_credit_next[s] = 1'b1;
      end else begin
        credits_next[s] = credit_now[s];
        has_credit_next[s] = credit_any[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits    <= '0;
      has_credit <= '0;
    end else begin
      credits    <= credits_next;
      has_credit <= has_credit_next;
    end
  end

  // Track null beats granted but not yet taken by the egress. The egress still shows such a
  // stream open, so a second reset in that time must not owe it another null beat. The flags
  // move one cycle after the grant, from the registered take, which keeps the grant decision
  // off the per-stream registers. In that cycle the stream is neither the current one nor the
  // candidate, so only the candidate pick must skip it. The take of a null beat has a register
  // of its own beside take_hit, because the fan-out of take_hit to the credit counts put
  // stream_closing over its output budget.
  assign close_owed = pending_close & ~close_taken;
  assign close_held = close_queued | close_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_queued <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (close_pop && (close_pop_stream == STREAM_W'(s))) begin
          close_queued[s] <= 1'b0;
        end else if (close_taken[s]) begin
          close_queued[s] <= 1'b1;
        end
      end
    end
  end

  // Owe a null beat to every open stream of a function under reset. No stream is granted in
  // the cycle of its reset, so none of them can take a null beat then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_close <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (kill[s]) begin
          pending_close[s] <= stream_open[s] && !close_held[s];
        end else if (close_taken[s]) begin
          pending_close[s] <= 1'b0;
        end
      end
    end
  end

  // Keep the stream closing until the egress has taken its null beat
  assign stream_closing = close_owed | close_held;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^credit_stream;

`ifndef SYNTHESIS
  // A stream never owes a null beat while one is on its way to the egress
  for (genvar s = 0; s < STREAMS; s++) begin : g_close_checks
    assert property (@(posedge clk) disable iff (!rst_n) !(close_owed[s] && close_held[s]));
  end

  // The registered take names at most one stream, and a null beat's take is among them
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_hit));
  assert property (@(posedge clk) disable iff (!rst_n) take_any == (take_hit != '0));
  assert property (@(posedge clk) disable iff (!rst_n) (close_taken & ~take_hit) == '0);

  // Both copies of the returned count agree
  assert property (@(posedge clk) disable iff (!rst_n) return_add == return_count);

  // Credit counters never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> {1'b0, credit_now[return_stream]} + (CREDIT_W + 1)'(return_count) <
          (CREDIT_W + 1)'(1 << CREDIT_W));
  for (genvar s = 0; s < STREAMS; s++) begin : g_credit_checks
    assert property (@(posedge clk) disable iff (!rst_n) has_credit[s] == (credits[s] != '0));
    assert property (@(posedge clk) disable iff (!rst_n) credit_any[s] == (credit_now[s] != '0));
  end
`endif

endmodule
