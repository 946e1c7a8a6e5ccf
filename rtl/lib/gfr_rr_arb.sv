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

  logic [IDX_W-1:0] pointer;
  logic [    N-1:0] upper_mask;
  logic [    N-1:0] upper_req;
  logic [    N-1:0] candidates;

  // Mask requesters below the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = (IDX_W'(i) >= pointer);
    end
  end

  assign upper_req  = req & upper_mask;
  assign candidates = (|upper_req) ? upper_req : req;

  // Grant the lowest candidate
  assign gnt        = candidates & (~candidates + N'(1));
  assign gnt_valid  = |req;

  // Encode the grant
  always_comb begin
    gnt_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | IDX_W'(i);
      end
    end
  end

  // Move past the granted requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && gnt_valid) begin
      pointer <= (gnt_idx == IDX_W'(N - 1)) ? '0 : gnt_idx + IDX_W'(1);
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

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pointer) < N)
  else $error("gfr_rr_arb: pointer out of range");
`endif

endmodule
