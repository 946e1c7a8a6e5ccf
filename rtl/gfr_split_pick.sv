// Splitter stream pick

module gfr_split_pick
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter int unsigned CUT_DEPTH = 8,
    parameter int unsigned SPOTS = 3,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic all_init_done,

    // Function and stream state
    input logic [  FUNCS-1:0] func_hold,
    input logic [STREAMS-1:0] q_nonempty,
    input logic [STREAMS-1:0] stream_halted,

    // Stream progress
    input logic [STREAMS-1:0][              1:0] st_count,
    input logic [STREAMS-1:0][              1:0] st_loading,
    input logic [STREAMS-1:0]                    st_recut,
    input logic [STREAMS-1:0]                    st_last,
    input logic [STREAMS-1:0][READ_BLOCKS_W-1:0] st_nblocks,

    // Headroom and settings
    input logic [  FUNCS-1:0]             func_ok,
    input logic [STREAMS-1:0][FUNC_W-1:0] st_func_q,
    input logic [STREAMS-1:0][ FUNCS-1:0] st_func_sel_q,
    input logic [STREAMS-1:0]             st_enable_q,
    input logic [STREAMS-1:0]             mrrs_ok_q,
    input logic [STREAMS-1:0]             read_fits,
    input logic [STREAMS-1:0]             flush_room,

    // Back end
    input logic                   np_ok,
    input logic                   tag_avail,
    input logic                   slot_avail,
    input logic [CUT_COUNT_W-1:0] cut_count,
    input logic [            1:0] cut_reads,
    input logic                   recut_busy,

    // Second stage
    output logic                     p1_valid,
    output logic                     p1_flush,
    output logic                     p1_pop,
    output logic [      STREAMS-1:0] p1_gnt,
    output logic [     STREAM_W-1:0] p1_stream,
    output logic [       FUNC_W-1:0] p1_func,
    output logic [READ_BLOCKS_W-1:0] p1_nblocks,
    output logic                     read_go,
    output logic                     recut_go
);

  // What a pick does
  typedef enum logic [1:0] {
    PICK_READ,
    PICK_POP,
    PICK_RECUT
  } pick_kind_e;

  pick_kind_e       p1_kind;

  // Global checks
  logic       [2:0] front_reads;
  logic             room_ok;
  logic             recut_free;

  assign front_reads = 3'(p1_valid && (p1_kind == PICK_READ)) + 3'(cut_reads);
  assign room_ok = (32'(cut_count) + 32'(front_reads)) < CUT_DEPTH;
  assign recut_free = !recut_busy && !(p1_valid && (p1_kind == PICK_RECUT));

  // Stream eligibility
  // A stream is not picked in the cycle after its own pick, while its progress is updated.
  logic       [STREAMS-1:0] eligible;
  pick_kind_e [STREAMS-1:0] kind;
  logic       [STREAMS-1:0] pop_with;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic enabled;
      logic mrrs_ok;
      logic has_read;
      logic spot_free;
      logic read_ok;
      logic flush_ok;

      enabled = all_init_done && st_enable_q[s] && |(st_func_sel_q[s] & func_ok) &&
          !(p1_valid && p1_gnt[s]);
      mrrs_ok = mrrs_ok_q[s];
      has_read = st_count[s] != '0;
      spot_free = (32'(st_count[s]) + 32'(st_loading[s])) < SPOTS;
      read_ok = !stream_halted[s] && read_fits[s] && np_ok && tag_avail;
      flush_ok = stream_halted[s] && flush_room[s];

      kind[s] = PICK_READ;
      eligible[s] = 1'b0;
      if (!has_read && spot_free) begin
        kind[s] = PICK_POP;
        eligible[s] = enabled && q_nonempty[s];
      end else if (has_read && !st_recut[s] && !mrrs_ok) begin
        kind[s] = PICK_RECUT;
        eligible[s] = enabled && recut_free;
      end else if (has_read && !st_recut[s]) begin
        eligible[s] = enabled && room_ok && slot_avail && (read_ok || flush_ok);
      end
      pop_with[s] = q_nonempty[s] && ((kind[s] == PICK_POP) ||
          ((kind[s] == PICK_READ) && (spot_free || st_last[s])));
    end
  end

  // Pick a stream
  // The round-robin pointer moves past the stream in the second stage, one cycle after its
  // pick, to keep the grant off the pointer's input. That stream is not picked again in this
  // cycle, so the pick still goes round the streams in turn.
  logic [ STREAMS-1:0] pick_gnt;
  logic [STREAM_W-1:0] pick_idx;
  logic                pick_valid;
  logic [ STREAMS-1:0] upper_mask;
  logic [ STREAMS-1:0] upper_eligible;

  assign upper_eligible = eligible & upper_mask;

  // Grant the lowest candidate with prefix ORs, because synthesis built the increment of the
  // usual lowest-bit trick as a ripple chain across the streams
  function automatic logic [STREAMS-1:0] below_or(input logic [STREAMS-1:0] bits);
    logic [STREAMS:0] span;
    span = {bits, 1'b0};
    for (int unsigned step = 1; step < STREAMS; step = step * 2) begin
      span = span | (span << step);
    end
    return span[STREAMS-1:0];
  endfunction

  logic [STREAMS-1:0] upper_below;
  logic [STREAMS-1:0] all_below;
  logic               upper_any;

  assign upper_below = below_or(upper_eligible);
  assign all_below   = below_or(eligible);
  assign upper_any   = |upper_eligible;
  assign pick_gnt    = upper_any ? (upper_eligible & ~upper_below) : (eligible & ~all_below);
  assign pick_valid  = |eligible;

  // Encode the grant
  always_comb begin
    pick_idx = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (pick_gnt[s]) begin
        pick_idx = pick_idx | STREAM_W'(s);
      end
    end
  end

  // Move past the stream picked last cycle
  // The turn is kept as a mask of the streams above it. After the last stream it is left empty,
  // which picks as a full mask does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_mask <= '1;
    end else if (p1_valid) begin
      upper_mask <= below_or(p1_gnt);
    end
  end

  // Select the picked stream's fields with the one-hot grant
  pick_kind_e                     pick_kind;
  logic       [       FUNC_W-1:0] pick_func;
  logic       [READ_BLOCKS_W-1:0] pick_nblocks;

  always_comb begin
    logic [1:0] kind_bits;
    kind_bits = '0;
    pick_func = '0;
    pick_nblocks = '0;
    for (int s = 0; s < STREAMS; s++) begin
      kind_bits = kind_bits | ({2{pick_gnt[s]}} & kind[s]);
      pick_func = pick_func | ({FUNC_W{pick_gnt[s]}} & st_func_q[s]);
      pick_nblocks = pick_nblocks | ({READ_BLOCKS_W{pick_gnt[s]}} & st_nblocks[s]);
    end
    pick_kind = pick_kind_e'(kind_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p1_kind    <= PICK_READ;
      p1_flush   <= 1'b0;
      p1_pop     <= 1'b0;
      p1_gnt     <= '0;
      p1_stream  <= '0;
      p1_func    <= '0;
      p1_nblocks <= '0;
    end else begin
      p1_valid   <= pick_valid;
      p1_kind    <= pick_kind;
      p1_flush   <= |(pick_gnt & stream_halted);
      p1_pop     <= |(pick_gnt & pop_with);
      p1_gnt     <= pick_gnt;
      p1_stream  <= pick_idx;
      p1_func    <= pick_func;
      p1_nblocks <= pick_nblocks;
    end
  end

  assign read_go  = p1_valid && (p1_kind == PICK_READ);
  assign recut_go = p1_valid && (p1_kind == PICK_RECUT);


`ifndef SYNTHESIS
  a_hold_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !func_hold[pick_func])
  else $error("gfr_split_pick: stream %0d of held function %0d picked", pick_idx, pick_func);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(cut_count) + 32'(front_reads) <= CUT_DEPTH)
  else $error("gfr_split_pick: more reads in flight than the cut queue holds");

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_gnt
  ) && ((pick_gnt & ~eligible) == '0))
  else $error("gfr_split_pick: pick grant not one-hot or not eligible");

  a_gnt_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid |-> p1_gnt == (STREAMS'(1) << p1_stream))
  else $error("gfr_split_pick: one-hot grant disagrees with stream %0d", p1_stream);

  a_no_repick :
  assert property (@(posedge clk) disable iff (!rst_n) !(p1_valid && |(p1_gnt & pick_gnt)))
  else $error("gfr_split_pick: stream %0d picked in two cycles running", pick_idx);
`endif

endmodule
