// Two-level round-robin picker

module gfr_pick_tree
  import gfr_pkg::*;
#(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 8,
    localparam int unsigned GROUPS = N / GROUP,
    localparam int unsigned GROUP_W = clog2_min1(GROUPS),
    localparam int unsigned MEMBER_W = clog2_min1(GROUP),
    localparam int unsigned IDX_W = clog2_min1(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             take,
    output logic             valid,
    output logic [IDX_W-1:0] index
);

  logic [ GROUPS-1:0]               group_any_q;
  // The arbiters' one-hot grants are not needed, only their indices.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ GROUPS-1:0]               group_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUP_W-1:0]               group_sel;
  logic                             group_valid;
  logic [GROUP_W-1:0]               group_q;
  logic                             group_valid_q;
  logic [ GROUPS-1:0][   GROUP-1:0] member_req;
  logic [ GROUPS-1:0][MEMBER_W-1:0] member_idx;
  logic [ GROUPS-1:0]               member_valid;
  logic [ GROUPS-1:0]               member_advance;
  logic                             group_advance;

  // Summarize each group, one cycle behind
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      member_req[g] = req[g*GROUP+:GROUP];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_q[g] <= |member_req[g];
      end
    end
  end

  // Pick a group from the summary
  gfr_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (group_any_q),
      .advance  (group_advance),
      .gnt      (group_gnt),
      .gnt_idx  (group_sel),
      .gnt_valid(group_valid)
  );

  // Pick a member inside every group
  for (genvar g = 0; g < GROUPS; g++) begin : g_member
    /* verilator lint_off UNUSEDSIGNAL */
    logic [GROUP-1:0] member_gnt;
    /* verilator lint_on UNUSEDSIGNAL */

    gfr_rr_arb #(
        .N(GROUP)
    ) u_member_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (member_req[g]),
        .advance  (member_advance[g]),
        .gnt      (member_gnt),
        .gnt_idx  (member_idx[g]),
        .gnt_valid(member_valid[g])
    );

    assign member_advance[g] = take && (group_q == GROUP_W'(g));
  end

  // Register the group, then pick its member from the live requests
  // A group whose summary is stale may have no member left; its turn is then skipped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q       <= '0;
      group_valid_q <= 1'b0;
    end else begin
      group_q       <= group_sel;
      group_valid_q <= group_valid;
    end
  end

  assign valid = group_valid_q && member_valid[group_q];
  assign group_advance = group_valid;

  if (GROUPS > 1) begin : g_index_groups
    assign index = {group_q, member_idx[group_q]};
  end else begin : g_index_single
    assign index = member_idx[0];
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid)
  else $error("gfr_pick_tree: take without a pick");

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> req[index])
  else $error("gfr_pick_tree: pick of an idle requester");

  a_shape :
  assert property (@(posedge clk) (GROUPS * GROUP == N) && (GROUP >= 2))
  else $error("gfr_pick_tree: %0d requesters do not fill groups of %0d", N, GROUP);
`endif

endmodule
