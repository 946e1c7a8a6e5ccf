// Round-robin arbiter

module gfr_rr_arb
  import gfr_pkg::*;
#(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = clog2_min1(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx,
    output logic             gnt_valid
);

  // Keep the turn as a thermometer mask of the places at or above the pointer, so that no compare
  // or carry chain sits between its register and the grant. The two candidate sets each take a
  // prefix OR in parallel, and the mask only selects between the results. After a grant to the
  // last place the mask is left empty, which grants exactly as a full mask does, so the wrap
  // needs no select of its own.
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_below;
  logic [N-1:0] all_below;
  logic [N-1:0] upper_gnt;
  logic [N-1:0] all_gnt;
  logic [N-1:0] next_mask;
  logic         upper_any;

  // Find the requesters below each place
  function automatic logic [N-1:0] below_or(input logic [N-1:0] bits);
    logic [N:0] span;
    span = {bits, 1'b0};
    for (int unsigned step = 1; step < N; step = step * 2) begin
      span = span | (span << step);
    end
    return span[N-1:0];
  endfunction

  assign upper_req   = req & upper_mask;
  assign upper_below = below_or(upper_req);
  assign all_below   = below_or(req);

  // Grant the lowest request at or above the pointer, else the lowest request
  assign upper_gnt   = upper_req & ~upper_below;
  assign all_gnt     = req & ~all_below;
  assign upper_any   = upper_below[N-1] || upper_req[N-1];
  assign gnt         = upper_any ? upper_gnt : all_gnt;
  assign gnt_valid   = all_below[N-1] || req[N-1];

  // Encode the grant
  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | IDX_W'(i);
      end
    end
  end

  // Move the turn past the granted requester
  assign next_mask = upper_any ? upper_below : all_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_mask <= '1;
    end else if (advance && gnt_valid) begin
      upper_mask <= next_mask;
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("gfr_rr_arb: grant not one-hot");

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("gfr_rr_arb: grant without request");

  a_gnt_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (|gnt))
  else $error("gfr_rr_arb: grant valid mismatch");

  // The mask holds every place from the pointer up, or none after the last place
  function automatic bit thermometer(input logic [N-1:0] mask);
    for (int unsigned i = 0; i + 1 < N; i++) begin
      if (mask[i] && !mask[i+1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_mask_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n) thermometer(upper_mask))
  else $error("gfr_rr_arb: turn mask %b is not a thermometer", upper_mask);
`endif

endmodule
