// Egress guard check

module gfr_eg_guard
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned GROUPS = CFG.data_bytes / PI_BYTES,
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    // Beat in the mix stage, which is the mixed beat of the next cycle: its stream as a one-hot,
    // whether it is of the stream of the mixed beat, and its interval
    input logic [CFG.streams-1:0] next_select,
    input logic                   next_same,
    input logic                   next_long,

    // Beat in the mixed-beat stage, in output lane order
    input logic                    beat_valid,
    input logic    [ STREAM_W-1:0] beat_stream,
    input gfr_pi_t                 beat_pi,
    input logic                    beat_last,
    input logic    [DATA_BITS-1:0] beat_data,
    input logic    [   GROUPS-1:0] beat_marked,

    // Verdict, registered with the beat
    output gfr_guard_verdict_t verdict,

    // Failure on the beat that leaves the port
    input logic                              fail_valid,
    input gfr_guard_verdict_t                fail_verdict,
    input logic               [STREAM_W-1:0] fail_stream,
    input logic               [  FUNC_W-1:0] fail_func,
    input logic               [  USER_W-1:0] fail_user,
    input logic                              fail_long,

    output logic        guard_cap_valid,
    output gfr_pi_cap_t guard_cap
);

  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned GROUP_BITS = PI_BYTES * 8;
  localparam int unsigned GROUP_W = clog2_min1(GROUPS);
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned SHORT_GROUPS = (PI_SHORT_DATA + PI_BYTES) / PI_BYTES;
  localparam int unsigned LONG_GROUPS = (PI_LONG_DATA + PI_BYTES) / PI_BYTES;

  typedef logic [GROUPS-1:0][GUARD_W-1:0][GROUP_BITS-1:0] group_masks_t;
  typedef logic [GUARD_W-1:0][GUARD_W-1:0] square_masks_t;
  typedef logic [GROUPS-1:0][GUARD_W-1:0][GUARD_W-1:0] unshift_masks_t;

  // Build the CRC column of every data bit. Bit b of lane j, followed by the rest of the beat,
  // adds x^(8 x (DB - 1 - j) + b + 16) to the residue.
  function automatic group_masks_t lane_masks();
    group_masks_t masks;
    logic [GUARD_W-1:0] lane_base;
    logic [GUARD_W-1:0] column;
    lane_base = guard_shift(16'h0001, 2);
    for (int j = DB - 1; j >= 0; j--) begin
      column = lane_base;
      for (int b = 0; b < 8; b++) begin
        for (int r = 0; r < GUARD_W; r++) begin
          masks[j/PI_BYTES][r][(j%PI_BYTES)*8+b] = column[r];
        end
        column = column[GUARD_W-1] ? ((column << 1) ^ GUARD_POLY) : (column << 1);
      end
      lane_base = guard_shift(lane_base, 1);
    end
    return masks;
  endfunction

  // Matrix of a multiplication by x^(8 x DB)
  function automatic square_masks_t beat_shift_masks();
    square_masks_t masks;
    logic [GUARD_W-1:0] column;
    for (int i = 0; i < GUARD_W; i++) begin
      column = guard_shift(GUARD_W'(1) << i, DB);
      for (int r = 0; r < GUARD_W; r++) begin
        masks[r][i] = column[r];
      end
    end
    return masks;
  endfunction

  // Matrices that take a syndrome back to the end of the guard's block, one for each PI group
  function automatic unshift_masks_t group_unshift_masks();
    unshift_masks_t masks;
    logic [GUARD_W-1:0] column;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GUARD_W; i++) begin
        column = guard_unshift(GUARD_W'(1) << i, DB - PI_BYTES * g);
        for (int r = 0; r < GUARD_W; r++) begin
          masks[g][r][i] = column[r];
        end
      end
    end
    return masks;
  endfunction

  localparam group_masks_t LANE_MASKS = lane_masks();
  localparam square_masks_t BEAT_SHIFT = beat_shift_masks();
  localparam unshift_masks_t UNSHIFT = group_unshift_masks();

  // Running check of one stream
  typedef struct packed {
    logic [OFFSET_W-1:0]         offset;
    logic [GUARD_W-1:0]          residue;
    logic                        marked;
    logic [PI_BLOCK_INDEX_W-1:0] block;
  } state_t;

  state_t [STREAMS-1:0]              state_q;
  state_t                            current;
  state_t                            next_state;

  // Take each group's share of the CRC, in full and for its first two bytes
  logic   [ GROUPS-1:0][GUARD_W-1:0] full_share;
  logic   [ GROUPS-1:0][GUARD_W-1:0] guard_share;
  logic   [ GROUPS-1:0][GUARD_W-1:0] guard_bytes;
  logic   [ GROUPS-1:0]              escape_tag;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_BITS-1:0] bits;
      bits = beat_data[g*GROUP_BITS+:GROUP_BITS];
      for (int r = 0; r < GUARD_W; r++) begin
        full_share[g][r]  = ^(bits & LANE_MASKS[g][r]);
        guard_share[g][r] = ^(bits[15:0] & LANE_MASKS[g][r][15:0]);
      end
      guard_bytes[g] = {bits[7:0], bits[15:8]};
      escape_tag[g]  = {bits[23:16], bits[31:24]} == APP_TAG_ESCAPE;
    end
  end

  // Pending write of the state array. The write lands a cycle after its beat, from a registered
  // one-hot select, to keep the fan-out to every stream off the combine.
  logic                 write_now;
  logic   [STREAMS-1:0] write_select_q;
  state_t               write_state_q;

  assign write_now = beat_valid && (beat_pi.check || beat_last);

  // Select the next beat's state a cycle ahead. The beat in this stage and the pending write
  // are not in the array yet, so they are forwarded, the newer first.
  state_t                ahead;
  logic   [OFFSET_W-1:0] ahead_distance;
  logic                  ahead_pi_here;
  logic   [ GROUP_W-1:0] ahead_group;
  logic   [  GROUPS-1:0] ahead_head;
  logic   [  GROUPS-1:0] ahead_pi;
  logic   [  GROUPS-1:0] ahead_tail;

  always_comb begin
    logic [OFFSET_W-1:0] offset;
    if (write_now && next_same) begin
      ahead = next_state;
    end else if (|(write_select_q & next_select)) begin
      ahead = write_state_q;
    end else begin
      ahead = '0;
      for (int s = 0; s < STREAMS; s++) begin
        ahead |= next_select[s] ? state_q[s] : '0;
      end
    end
    offset = next_long ? OFFSET_W'(LONG_GROUPS - 1) : OFFSET_W'(SHORT_GROUPS - 1);
    ahead_distance = offset - ahead.offset;
    ahead_pi_here = ahead_distance < OFFSET_W'(GROUPS);
    ahead_group = ahead_distance[GROUP_W-1:0];
    for (int g = 0; g < GROUPS; g++) begin
      ahead_head[g] = !ahead_pi_here || (GROUP_W'(g) < ahead_group);
      ahead_pi[g]   = ahead_pi_here && (GROUP_W'(g) == ahead_group);
      ahead_tail[g] = ahead_pi_here && (GROUP_W'(g) > ahead_group);
    end
  end

  // Locate the PI field in the beat, from the registered state
  logic [OFFSET_W-1:0] distance;
  logic                pi_here;
  logic [ GROUP_W-1:0] pi_group;
  logic [  GROUPS-1:0] head_groups;
  logic [  GROUPS-1:0] pi_groups;
  logic [  GROUPS-1:0] tail_groups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current     <= '0;
      distance    <= '0;
      pi_here     <= 1'b0;
      pi_group    <= '0;
      head_groups <= '0;
      pi_groups   <= '0;
      tail_groups <= '0;
    end else begin
      current     <= ahead;
      distance    <= ahead_distance;
      pi_here     <= ahead_pi_here;
      pi_group    <= ahead_group;
      head_groups <= ahead_head;
      pi_groups   <= ahead_pi;
      tail_groups <= ahead_tail;
    end
  end

  // Combine the shares with the stream's residue
  logic [GUARD_W-1:0] shifted;
  logic [GUARD_W-1:0] head_sum;
  logic [GUARD_W-1:0] tail_sum;
  logic [GUARD_W-1:0] syndrome;
  logic [GUARD_W-1:0] received;
  logic               head_marked;
  logic               tail_marked;
  logic               escape;

  always_comb begin
    for (int r = 0; r < GUARD_W; r++) begin
      shifted[r] = ^(current.residue & BEAT_SHIFT[r]);
    end
    head_sum = '0;
    tail_sum = '0;
    syndrome = '0;
    received = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (head_groups[g]) begin
        head_sum ^= full_share[g];
      end
      if (tail_groups[g]) begin
        tail_sum ^= full_share[g];
      end
      if (pi_groups[g]) begin
        syndrome |= guard_share[g];
        received |= guard_bytes[g];
      end
    end
    syndrome ^= shifted ^ head_sum;
    head_marked = current.marked || |(beat_marked & (head_groups | pi_groups));
    tail_marked = |(beat_marked & tail_groups);
    escape = |(escape_tag & pi_groups);
  end

  assign verdict = '{
          test: beat_valid && beat_pi.check && pi_here && !head_marked && !escape,
          syndrome: syndrome,
          received: received,
          group: MAX_PI_GROUP_W'(pi_group),
          block: current.block
      };

  // Step the stream to the next beat. The last beat of a descriptor, the null beat included,
  // leaves the state clear for the next descriptor.
  always_comb begin
    if (beat_last) begin
      next_state = '0;
    end else if (pi_here) begin
      next_state = '{
          offset: OFFSET_W'(GROUPS - 1) - distance,
          residue: tail_sum,
          marked: tail_marked,
          block: current.block + 1'b1
      };
    end else begin
      next_state = '{
          offset: current.offset + OFFSET_W'(GROUPS),
          residue: shifted ^ head_sum,
          marked: head_marked,
          block: current.block
      };
    end
  end

  // Write the state back a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q <= '0;
      write_state_q  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        write_select_q[s] <= write_now && (beat_stream == STREAM_W'(s));
      end
      if (write_now) begin
        write_state_q <= next_state;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (write_select_q[s]) begin
          state_q[s] <= write_state_q;
        end
      end
    end
  end

  // Recover the expected guard of a failure that left
  logic [GUARD_W-1:0] unshifted;

  always_comb begin
    logic [GROUP_W-1:0] group;
    group = fail_verdict.group[GROUP_W-1:0];
    for (int r = 0; r < GUARD_W; r++) begin
      unshifted[r] = ^(fail_verdict.syndrome & UNSHIFT[group][r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_cap_valid <= 1'b0;
      guard_cap       <= '0;
    end else begin
      guard_cap_valid <= fail_valid;
      if (fail_valid) begin
        guard_cap <= '{
            long_interval: fail_long,
            user: fail_user,
            func: MAX_FUNC_W'(fail_func),
            stream: MAX_STREAM_W'(fail_stream),
            block: fail_verdict.block,
            expected: fail_verdict.received ^ unshifted,
            received: fail_verdict.received
        };
      end
    end
  end

`ifndef SYNTHESIS
  // State of the beat's stream as the array and its pending write hold it
  state_t                stored;
  logic   [OFFSET_W-1:0] pi_offset;

  assign stored = write_select_q[beat_stream] ? write_state_q : state_q[beat_stream];
  assign pi_offset = beat_pi.long_interval ? OFFSET_W'(LONG_GROUPS - 1) :
      OFFSET_W'(SHORT_GROUPS - 1);

  // The state selected a cycle ahead is the stored one, and its distance to the PI field is right
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> current == stored);
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> distance == pi_offset - current.offset);

  // At most one stream is written or selected at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_select_q));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(next_select));

  // A checked beat starts inside its extended block
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_pi.check |-> current.offset <= pi_offset);

  // A checked descriptor ends with a PI field in its last beat
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_pi.check && beat_last |-> pi_here);

  // Only a beat with a PI field is tested, and a failure is reported from a tested beat
  assert property (@(posedge clk) disable iff (!rst_n) verdict.test |-> pi_here);
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid |-> fail_verdict.test && (fail_verdict.syndrome != '0));

  // The expected guard differs from the received one exactly when the syndrome is not zero
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_cap_valid |-> guard_cap.expected != guard_cap.received);

  // A stream's state never passes the end of a long block
  for (genvar s = 0; s < STREAMS; s++) begin : g_state_check
    assert property (@(posedge clk) disable iff (!rst_n) 32'(state_q[s].offset) < LONG_GROUPS);
  end
`endif

endmodule
