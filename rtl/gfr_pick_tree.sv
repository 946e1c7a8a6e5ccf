// Two-level round-robin picker

module gfr_pick_tree
  import gfr_pkg::*;
#(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 8,
    parameter bit MEMBER_STAGE = 1'b0,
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
  logic                             index_live;
  logic                             pick_valid;
  logic [       MEMBER_W-1:0]       pick_idx;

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

  if (!MEMBER_STAGE) begin : g_member_live
    // Mark the member picks of the group about to be taken
    for (genvar g = 0; g < GROUPS; g++) begin : g_advance
      assign member_advance[g] = take && (group_q == GROUP_W'(g));
    end

    // Pick a member inside every group from the live requests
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
    end

    assign index_live = 1'b1;
    assign pick_valid = member_valid[group_q];
    assign pick_idx   = member_idx[group_q];
  end else begin : g_member_registered
    // Register every group's member pick beside the group pick, so that the requests reach only
    // registers and the output is a select of registers. Each group works out two picks in
    // parallel: one for the case in which its present pick stays, and one for the case in which
    // it is taken, with the taken member left out and the turn moved past it. A flag registered
    // from the take chooses between them in the next cycle, so the take itself drives one
    // register per group. A registered pick can go stale when its request drops without a take,
    // so the output is valid only while the live request of the pick still stands. A taken
    // requester must leave the requests within two cycles of its take. The group is also kept
    // one-hot, because the take and the picks of every group hang on it late in the cycle.
    logic [GROUPS-1:0][   GROUP-1:0] turn_mask_q;
    logic [GROUPS-1:0][   GROUP-1:0] last_after_q;
    logic [GROUPS-1:0]               took_q;
    logic [GROUPS-1:0][   GROUP-1:0] stay_gnt_q;
    logic [GROUPS-1:0][   GROUP-1:0] stay_after_q;
    logic [GROUPS-1:0][MEMBER_W-1:0] stay_idx_q;
    logic [GROUPS-1:0]               stay_valid_q;
    logic [GROUPS-1:0][   GROUP-1:0] taken_gnt_q;
    logic [GROUPS-1:0][   GROUP-1:0] taken_after_q;
    logic [GROUPS-1:0][MEMBER_W-1:0] taken_idx_q;
    logic [GROUPS-1:0]               taken_valid_q;
    logic [GROUPS-1:0][   GROUP-1:0] turn_mask;
    logic [GROUPS-1:0][   GROUP-1:0] pick_gnt;
    logic [GROUPS-1:0][   GROUP-1:0] pick_after;
    logic [GROUPS-1:0]               group_hot_q;
    logic [GROUPS-1:0]               group_live;

    // Find the requesters below each place
    function automatic logic [GROUP-1:0] below_or(input logic [GROUP-1:0] bits);
      logic [GROUP:0] span;
      span = {bits, 1'b0};
      for (int unsigned step = 1; step < GROUP; step = step * 2) begin
        span = span | (span << step);
      end
      return span[GROUP-1:0];
    endfunction

    // Grant the lowest request at or above the turn, else the lowest request, and give the turn
    // after the grant. The turn is empty after a grant to the last place, which grants exactly as
    // a full turn does.
    function automatic logic [2*GROUP:0] rr_pick(input logic [GROUP-1:0] bits,
                                                 input logic [GROUP-1:0] mask);
      logic [GROUP-1:0] upper;
      logic [GROUP-1:0] upper_below;
      logic [GROUP-1:0] all_below;
      logic             upper_any;
      logic [GROUP-1:0] gnt;
      logic [GROUP-1:0] after;
      upper       = bits & mask;
      upper_below = below_or(upper);
      all_below   = below_or(bits);
      upper_any   = upper_below[GROUP-1] || upper[GROUP-1];
      gnt         = upper_any ? (upper & ~upper_below) : (bits & ~all_below);
      after       = upper_any ? upper_below : all_below;
      return {all_below[GROUP-1] || bits[GROUP-1], after, gnt};
    endfunction

    function automatic logic [MEMBER_W-1:0] encode(input logic [GROUP-1:0] onehot);
      encode = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        if (onehot[i]) begin
          encode = encode | MEMBER_W'(i);
        end
      end
    endfunction

    // Register the group one-hot beside its index
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_hot_q <= GROUPS'(1);
      end else begin
        group_hot_q <= GROUPS'(1) << group_sel;
      end
    end

    // Mark the member picks of the group about to be taken
    for (genvar g = 0; g < GROUPS; g++) begin : g_advance
      assign member_advance[g] = take && group_hot_q[g];
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_member
      logic [GROUP-1:0] stay_gnt;
      logic [GROUP-1:0] stay_after;
      logic             stay_valid;
      logic [GROUP-1:0] taken_gnt;
      logic [GROUP-1:0] taken_after;
      logic             taken_valid;

      // Select the present turn and pick by the last take
      assign turn_mask[g]    = took_q[g] ? last_after_q[g] : turn_mask_q[g];
      assign pick_gnt[g]     = took_q[g] ? taken_gnt_q[g] : stay_gnt_q[g];
      assign pick_after[g]   = took_q[g] ? taken_after_q[g] : stay_after_q[g];
      assign member_idx[g]   = took_q[g] ? taken_idx_q[g] : stay_idx_q[g];
      assign member_valid[g] = took_q[g] ? taken_valid_q[g] : stay_valid_q[g];

      assign group_live[g]   = |(member_req[g] & pick_gnt[g]);

      // Work out both next picks
      assign {stay_valid, stay_after, stay_gnt} = rr_pick(member_req[g], turn_mask[g]);
      assign {taken_valid, taken_after, taken_gnt} =
          rr_pick(member_req[g] & ~pick_gnt[g], pick_after[g]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          turn_mask_q[g]   <= '1;
          last_after_q[g]  <= '1;
          took_q[g]        <= 1'b0;
          stay_gnt_q[g]    <= '0;
          stay_after_q[g]  <= '1;
          stay_idx_q[g]    <= '0;
          stay_valid_q[g]  <= 1'b0;
          taken_gnt_q[g]   <= '0;
          taken_after_q[g] <= '1;
          taken_idx_q[g]   <= '0;
          taken_valid_q[g] <= 1'b0;
        end else begin
          turn_mask_q[g]   <= turn_mask[g];
          last_after_q[g]  <= pick_after[g];
          took_q[g]        <= member_advance[g];
          stay_gnt_q[g]    <= stay_gnt;
          stay_after_q[g]  <= stay_after;
          stay_idx_q[g]    <= encode(stay_gnt);
          stay_valid_q[g]  <= stay_valid;
          taken_gnt_q[g]   <= taken_gnt;
          taken_after_q[g] <= taken_after;
          taken_idx_q[g]   <= encode(taken_gnt);
          taken_valid_q[g] <= taken_valid;
        end
      end
    end

    // Select the picked group's member by the one-hot group
    always_comb begin
      pick_valid = 1'b0;
      pick_idx   = '0;
      for (int g = 0; g < GROUPS; g++) begin
        pick_valid = pick_valid | (group_hot_q[g] & member_valid[g]);
        pick_idx   = pick_idx | ({MEMBER_W{group_hot_q[g]}} & member_idx[g]);
      end
    end

    assign index_live = |(group_hot_q & group_live);
  end

  // Register the group, then select its member pick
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

  assign valid = group_valid_q && pick_valid && index_live;
  assign group_advance = group_valid;

  if (GROUPS > 1) begin : g_index_groups
    assign index = {group_q, pick_idx};
  end else begin : g_index_single
    assign index = pick_idx;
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

  if (MEMBER_STAGE) begin : g_stage_checks
    // The one-hot group stands for the group index
    a_group_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_member_registered.group_hot_q == (GROUPS'(1) << group_q))
    else $error("gfr_pick_tree: one-hot group disagrees with group %0d", group_q);

    // A member pick is one-hot and matches its index
    for (genvar g = 0; g < GROUPS; g++) begin : g_pick_check
      a_pick_onehot :
      assert property (@(posedge clk) disable iff (!rst_n)
          (member_valid[g] == (g_member_registered.pick_gnt[g] != '0)) &&
          $onehot0(g_member_registered.pick_gnt[g]) &&
          (!member_valid[g] || g_member_registered.pick_gnt[g][member_idx[g]]))
      else $error("gfr_pick_tree: member pick of group %0d is malformed", g);
    end
  end
`endif

endmodule
