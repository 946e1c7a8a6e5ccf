// Free-entry pool with prefetch queue

module gfr_free_pool
  import gfr_pkg::*;
#(
    parameter  int unsigned ENTRIES     = 512,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned IDX_W       = clog2_min1(ENTRIES),
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ENTRIES-1:0] release_mask,
    input  logic               take0,
    input  logic               take1,
    output logic [  IDX_W-1:0] head0,
    output logic [  IDX_W-1:0] head1,
    output logic [COUNT_W-1:0] queued,
    output logic [COUNT_W-1:0] queued_next,
    output logic [ENTRIES-1:0] in_use
);

  // Find tree shape
  localparam int unsigned GROUP_SIZE = (ENTRIES >= 32) ? 16 : ENTRIES / 2;
  localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE;
  localparam int unsigned LOW_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_W = clog2_min1(GROUPS);
  localparam int unsigned PAD_DEPTH = QUEUE_DEPTH + 2;

  if ((ENTRIES < 4) || ((ENTRIES & (ENTRIES - 1)) != 0)) begin : g_bad_entries
    $error("gfr_free_pool: ENTRIES must be a power of two of at least 4");
  end
  if (QUEUE_DEPTH < 2) begin : g_bad_depth
    $error("gfr_free_pool: QUEUE_DEPTH must be at least 2");
  end

  // Entries free and not yet picked
  logic [    ENTRIES-1:0]                             free_map;

  // First level, registered
  logic [     GROUPS-1:0]                             group_any_d;
  logic [     GROUPS-1:0][      LOW_W-1:0]            group_low_d;
  logic [     GROUPS-1:0]                             group_any;
  logic [     GROUPS-1:0][      LOW_W-1:0]            group_low;
  logic [     GROUPS-1:0]                             last_group;

  // Second level
  logic [     GROUPS-1:0]                             group_cand;
  logic [    GROUP_W-1:0]                             pick_group;
  logic                                               pick_found;
  logic                                               pick_valid;
  logic [      IDX_W-1:0]                             pick_idx;
  logic [    ENTRIES-1:0]                             pick_mask;

  // Prefetch queue
  logic [QUEUE_DEPTH-1:0][      IDX_W-1:0]            queue;
  logic [  PAD_DEPTH-1:0][      IDX_W-1:0]            queue_ext;
  logic [QUEUE_DEPTH-1:0][      IDX_W-1:0]            queue_d;
  logic [    COUNT_W-1:0]                             queued_d;
  logic                                               remove0;
  logic                                               remove1;
  logic [            3:0][QUEUE_DEPTH-1:0][IDX_W-1:0] queue_shape;
  logic [            3:0][    COUNT_W-1:0]            queued_shape;
  logic [    ENTRIES-1:0]                             take_mask;
  logic [    ENTRIES-1:0]                             taken_mask;
  logic [    ENTRIES-1:0]                             in_use_q;

  // Summarize each group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any_d[g] = |free_map[g*GROUP_SIZE+:GROUP_SIZE];
      group_low_d[g] = '0;
      for (int b = GROUP_SIZE - 1; b >= 0; b--) begin
        if (free_map[g*GROUP_SIZE+b]) begin
          group_low_d[g] = LOW_W'(b);
        end
      end
    end
  end

  // Skip the group picked last cycle, whose summary is one pick stale.
  assign group_cand = group_any & ~last_group;

  // Pick the lowest candidate group
  always_comb begin
    pick_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_cand[g]) begin
        pick_group = GROUP_W'(g);
      end
    end
  end

  assign pick_found = |group_cand;
  assign pick_valid = pick_found && (queued < COUNT_W'(QUEUE_DEPTH));
  assign pick_idx   = IDX_W'({pick_group, group_low[pick_group]});

  always_comb begin
    pick_mask = '0;
    if (pick_valid) begin
      pick_mask[pick_idx] = 1'b1;
    end
  end

  // Choose the queue entries taken
  assign head0   = queue[0];
  assign head1   = (queued >= COUNT_W'(2)) ? queue[1] : queue[0];
  assign remove0 = take0 || (take1 && (queued < COUNT_W'(2)));
  assign remove1 = take1 && (queued >= COUNT_W'(2));

  // Register the takes before the in-use map
  // A take arrives late in the cycle, and its decode reaches every entry. It is registered
  // first and ORed into the map's output, so the map reads as if it were written at once.
  logic             take0_q;
  logic             take1_q;
  logic [IDX_W-1:0] head0_q;
  logic [IDX_W-1:0] head1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take0_q <= 1'b0;
      take1_q <= 1'b0;
      head0_q <= '0;
      head1_q <= '0;
    end else begin
      take0_q <= take0;
      take1_q <= take1;
      head0_q <= head0;
      head1_q <= head1;
    end
  end

  always_comb begin
    taken_mask = '0;
    if (take0_q) begin
      taken_mask[head0_q] = 1'b1;
    end
    if (take1_q) begin
      taken_mask[head1_q] = 1'b1;
    end
  end

  // Decode this cycle's takes for the checks
  always_comb begin
    take_mask = '0;
    if (take0) begin
      take_mask[head0] = 1'b1;
    end
    if (take1) begin
      take_mask[head1] = 1'b1;
    end
  end

  // Compact the queue and append the pick
  // Every pattern of removals is worked out from registers, and the takes, which arrive late
  // from the queue head of the splitter, only select one of them.
  always_comb begin
    queue_ext = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_ext[i] = queue[i];
    end
    for (int shape = 0; shape < 4; shape++) begin
      logic               drop0;
      logic               drop1;
      logic [COUNT_W-1:0] kept;
      drop0 = (shape % 2) != 0;
      drop1 = shape >= 2;
      kept  = queued - COUNT_W'(drop0) - COUNT_W'(drop1);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if ((i == 0) && !drop0) begin
          queue_shape[shape][i] = queue_ext[i];
        end else if (drop0 && drop1) begin
          queue_shape[shape][i] = queue_ext[i+2];
        end else if (drop0 || drop1) begin
          queue_shape[shape][i] = queue_ext[i+1];
        end else begin
          queue_shape[shape][i] = queue_ext[i];
        end
        if (pick_valid && (kept == COUNT_W'(i))) begin
          queue_shape[shape][i] = pick_idx;
        end
      end
      queued_shape[shape] = kept + COUNT_W'(pick_valid);
    end
  end

  assign queue_d  = queue_shape[{remove1, remove0}];
  assign queued_d = queued_shape[{remove1, remove0}];

  // Give the next count, so users can register what they offer from it
  assign queued_next = queued_d;

  assign in_use   = in_use_q | taken_mask;

  // Update state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map   <= '1;
      in_use_q   <= '0;
      group_any  <= '0;
      group_low  <= '0;
      last_group <= '0;
      queue      <= '0;
      queued     <= '0;
    end else begin
      free_map   <= (free_map & ~pick_mask) | release_mask;
      in_use_q   <= in_use & ~release_mask;
      group_any  <= group_any_d;
      group_low  <= group_low_d;
      last_group <= pick_valid ? (GROUPS'(1) << pick_group) : '0;
      queue      <= queue_d;
      queued     <= queued_d;
    end
  end

`ifndef SYNTHESIS
  int free_count;
  int use_count;

  assign free_count = $countones(free_map);
  assign use_count  = $countones(in_use);

  logic queue_ok;

  // Check queued entries are neither free, in use nor queued twice
  always_comb begin
    queue_ok = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (COUNT_W'(i) < queued) begin
        if (free_map[queue[i]] || in_use[queue[i]]) begin
          queue_ok = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (queue[j] == queue[i]) begin
            queue_ok = 1'b0;
          end
        end
      end
    end
  end

  a_take_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (take0 || take1) |-> (queued != '0))
  else $error("gfr_free_pool: take from an empty queue");

  a_two_takes :
  assert property (@(posedge clk) disable iff (!rst_n) (take0 && take1) |-> (queued >= COUNT_W'(2)))
  else $error("gfr_free_pool: two takes with fewer than two queued");

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~in_use) == '0)
  else $error("gfr_free_pool: release of an entry not in use");

  a_taken_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) (take_mask & (in_use | free_map)) == '0)
  else $error("gfr_free_pool: take of an entry not in the queue");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= COUNT_W'(QUEUE_DEPTH))
  else $error("gfr_free_pool: queue past its depth");

  a_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (free_map & in_use) == '0)
  else $error("gfr_free_pool: entry both free and in use");

  a_queue_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok)
  else $error("gfr_free_pool: queued entry also free, in use or queued twice");

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_count + int'(queued) + use_count) == ENTRIES)
  else $error("gfr_free_pool: entries lost or duplicated");

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> free_map[pick_idx])
  else $error("gfr_free_pool: pick of an entry that is not free");
`endif

endmodule
