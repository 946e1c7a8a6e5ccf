// Egress grant and output properties

module gfr_egress_props
  import gfr_pkg::*;
#(
    parameter  gfr_cfg_t    CFG         = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS     = CFG.streams,
    localparam int unsigned SLOTS       = CFG.tags,
    localparam int unsigned DATA_BYTES  = CFG.data_bytes,
    localparam int unsigned DATA_BITS   = DATA_BYTES * 8,
    localparam int unsigned BANKS       = CFG.banks,
    localparam int unsigned LANES       = cfg_lanes(CFG),
    localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG)),
    localparam int unsigned STREAM_W    = clog2_min1(STREAMS),
    localparam int unsigned SLOT_W      = clog2_min1(SLOTS),
    localparam int unsigned DB_W        = $clog2(DATA_BYTES),
    localparam int unsigned KEEP_W      = DB_W + 1,
    localparam int unsigned OWED_W      = 12
) (
    input logic clk,
    input logic rst_n,

    // Reads and grants
    input logic             issue_valid,
    input gfr_issue_t       issue,
    input logic       [1:0] done_valid,
    input gfr_done_t  [1:0] done,
    input logic             grant_valid,
    input logic             grant_ready,
    input gfr_grant_t       grant,

    // Buffer reads
    input logic [BANKS-1:0]                  brd_valid,
    input logic [BANKS-1:0][BANK_ADDR_W-1:0] brd_addr,
    input logic [BANKS-1:0]                  brd_gnt,
    input logic [BANKS-1:0][  DATA_BITS-1:0] brd_data,
    input logic [BANKS-1:0][      LANES-1:0] brd_poison,

    // Output beats and read ends
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ DATA_BITS-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [DATA_BYTES-1:0] m_axis_tkeep,
    input logic [   TDEST_W-1:0] m_axis_tdest,
    input logic [   TUSER_W-1:0] m_axis_tuser,
    input logic                  eg_done_valid,
    input gfr_eg_done_t          eg_done
);

  localparam int unsigned BPB_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BPB_W;
  localparam int unsigned BANK_W = clog2_min1(BANKS);
  localparam int unsigned ROW_INDEX_W = clog2_min1(cfg_read_blocks(CFG));
  localparam int unsigned SPAN_W = READ_LEN_W + 1;

  // The byte check runs in simulation and in the proof of the byte's place
`ifndef FORMAL
`define GFR_EG_FOLLOW_BYTE
`elsif GFR_EGRESS_BYTE
`define GFR_EG_FOLLOW_BYTE
`endif

  // One stream is followed in the proof and every stream in simulation
`ifdef FORMAL
  localparam int unsigned TRACKS = 1;
`else
  localparam int unsigned TRACKS = STREAMS;
`endif

  // Bytes of a descriptor's last output beat, from the read that ends it. A read after the
  // first starts at the MRRS-aligned address, which is lane -desc_off of the output.
  function automatic logic [KEEP_W-1:0] final_bytes(
      input logic desc_first, input logic [DB_W-1:0] desc_off, input logic [READ_LEN_W-1:0] length);
    logic [DB_W-1:0] out_start;
    logic [DB_W-1:0] out_end;
    out_start = desc_first ? '0 : DB_W'(-desc_off);
    out_end   = out_start + DB_W'(length);
    return (out_end == '0) ? KEEP_W'(DATA_BYTES) : KEEP_W'(out_end);
  endfunction

  function automatic logic [DATA_BYTES-1:0] keep_mask(input logic [KEEP_W-1:0] bytes);
    logic [DATA_BYTES-1:0] mask;
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      mask[j] = 32'(bytes) > j;
    end
    return mask;
  endfunction

  // Record the place of every read in its descriptor at issue
  logic [SLOTS-1:0]             slot_desc_first;
  logic [SLOTS-1:0]             slot_desc_last;
  logic [SLOTS-1:0][KEEP_W-1:0] slot_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_desc_first <= '0;
      slot_desc_last  <= '0;
      slot_final      <= '0;
    end else if (issue_valid && !issue.reissue) begin
      slot_desc_first[issue.slot[SLOT_W-1:0]] <= issue.desc_first;
      slot_desc_last[issue.slot[SLOT_W-1:0]] <= issue.desc_last;
      slot_final[issue.slot[SLOT_W-1:0]] <= final_bytes(
          issue.desc_first, issue.desc_off[DB_W-1:0], issue.length
      );
    end
  end

  logic grant_take;
  logic beat_out;

  assign grant_take = grant_valid && grant_ready;
  assign beat_out   = m_axis_tvalid && m_axis_tready;

  // Framing that a grant's last beat must carry
  logic              grant_ends;
  logic [KEEP_W-1:0] grant_bytes;

  assign grant_ends = grant.close || (grant.read_last && slot_desc_last[grant.slot[SLOT_W-1:0]]);
  assign grant_bytes = grant.close ? '0 :
      grant_ends ? slot_final[grant.slot[SLOT_W-1:0]] : KEEP_W'(DATA_BYTES);

  // Pick a grant to follow. The proof picks freely, and simulation follows every grant.
`ifdef FORMAL
  logic track_pick;
`else
  typedef struct {
    logic [OWED_W-1:0] left;
    logic              last;
    logic [KEEP_W-1:0] bytes;
  } due_t;
`endif

  logic [TRACKS-1:0] granted_ok;
  logic [TRACKS-1:0] framed_ok;
  logic [TRACKS-1:0] byte_ok;
  logic [TRACKS-1:0] byte_at;
  logic [TRACKS-1:0] byte_zero;
  logic [TRACKS-1:0] byte_marked;
  logic [TRACKS-1:0] byte_across;

  for (genvar t = 0; t < TRACKS; t++) begin : g_track
    logic [STREAM_W-1:0] stream;
    logic [  OWED_W-1:0] owed;
    logic                taking;
    logic                sending;
`ifdef FORMAL
    logic              following;
    logic [OWED_W-1:0] ahead;
    logic [OWED_W-1:0] span;
    logic [OWED_W-1:0] sent;
    logic              want_last;
    logic [KEEP_W-1:0] want_bytes;
    logic [OWED_W-1:0] place;
`endif

`ifdef FORMAL
    // Symbolic stream, chosen freely and held
    always_ff @(posedge clk) begin
      stream <= stream;
    end
`else
    assign stream = STREAM_W'(t);
`endif

    assign taking  = grant_take && (grant.stream[STREAM_W-1:0] == stream);
    assign sending = beat_out && (m_axis_tdest[STREAM_W-1:0] == stream);

    // Count beats granted to the stream and not yet sent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed <= '0;
      end else begin
        owed <= owed + (taking ? OWED_W'(grant.beats) : '0) - OWED_W'(sending);
      end
    end

`ifdef FORMAL
    // Follow one grant from its take to its last beat, with the beats owed ahead of it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        following  <= 1'b0;
        ahead      <= '0;
        span       <= '0;
        sent       <= '0;
        want_last  <= 1'b0;
        want_bytes <= '0;
      end else begin
        if (following && sending) begin
          sent <= sent + OWED_W'(1);
          if (sent + OWED_W'(1) == ahead + span) begin
            following <= 1'b0;
          end
        end
        if (!following && taking && (grant.beats != '0) && track_pick) begin
          following  <= 1'b1;
          ahead      <= owed - OWED_W'(sending);
          span       <= OWED_W'(grant.beats);
          sent       <= '0;
          want_last  <= grant_ends;
          want_bytes <= grant_bytes;
        end
      end
    end

    // Place of this cycle's beat among the stream's beats since the take, from one
    assign place = sent + OWED_W'(1);

    // Send only granted beats, and frame the followed grant's beats where they fall
    always_comb begin
      granted_ok[t] = !sending || (owed != '0);
      framed_ok[t]  = 1'b1;
      if (following && sending && (place > ahead)) begin
        if (place == ahead + span) begin
          framed_ok[t] = (m_axis_tlast == want_last) && (m_axis_tkeep == keep_mask(want_bytes));
        end else begin
          framed_ok[t] = !m_axis_tlast && (m_axis_tkeep == '1);
        end
      end
    end
`else
    // Queue every grant's beats and framing, and check each beat against the oldest
    due_t due[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due.delete();
      end else begin
        if (sending && (due.size() != 0)) begin
          if (due[0].left == OWED_W'(1)) begin
            void'(due.pop_front());
          end else begin
            due[0].left = due[0].left - OWED_W'(1);
          end
        end
        if (taking && (grant.beats != '0)) begin
          due.push_back('{left: OWED_W'(grant.beats), last: grant_ends, bytes: grant_bytes});
        end
      end
    end

    always_comb begin
      granted_ok[t] = !sending || ((owed != '0) && (due.size() != 0));
      framed_ok[t]  = 1'b1;
      if (sending && (due.size() != 0)) begin
        if (due[0].left == OWED_W'(1)) begin
          framed_ok[t] = (m_axis_tlast == due[0].last) && (m_axis_tkeep == keep_mask(due[0].bytes));
        end else begin
          framed_ok[t] = !m_axis_tlast && (m_axis_tkeep == '1);
        end
      end
    end
`endif

`ifdef GFR_EG_FOLLOW_BYTE
    // Follow one byte of a read of the stream from its host beat in the buffer to its output
    // beat. The proof harness picks the read and the offset freely. Simulation follows the next
    // read issued on the stream once the last followed byte has left or was dropped, and steps
    // the offset from one read to the next.
    logic                        byte_pick;
    logic [      READ_LEN_W-1:0] byte_pick_off;
    logic                        byte_on;
    logic                        byte_taken;
    logic                        byte_done;
    logic                        byte_held;
    logic                        byte_seen;
    logic                        byte_next;
    logic [    HOST_BEATS_W-1:0] byte_host_beat;
    logic [     OUT_BEATS_W-1:0] byte_out;
    logic [          SLOT_W-1:0] byte_slot;
    logic [      READ_LEN_W-1:0] byte_off;
    logic [            DB_W-1:0] byte_host_lane;
    logic [            DB_W-1:0] byte_lane;
    logic [          OWED_W-1:0] byte_beat;
    logic [          BANK_W-1:0] byte_bank;
    logic [     BANK_ADDR_W-1:0] byte_row;
    logic [          OWED_W-1:0] byte_ahead;
    logic [          OWED_W-1:0] byte_sent;
    logic [          OWED_W-1:0] byte_granted;
    logic [           ERR_W-1:0] byte_err;
    logic [      READ_LEN_W-1:0] byte_err_off;
    logic [                 7:0] byte_value;
    logic                        byte_poison;
    logic [           BANKS-1:0] byte_hit;
    logic [           BANKS-1:0] byte_return;
    logic                        byte_picked;
    logic                        byte_taking;
    logic                        byte_dropped;
    logic                        byte_checked;
    logic                        byte_received;
    logic [           ERR_W-1:0] byte_code;
    logic [            DB_W-1:0] pick_host_lane;
    logic [    HOST_BEATS_W-1:0] pick_host_beat;
    logic [            DB_W-1:0] pick_lane;
    logic [          OWED_W-1:0] pick_beat;
    logic [          BANK_W-1:0] pick_bank;
    logic [     BANK_ADDR_W-1:0] pick_row;
    logic                        pick_next;

`ifndef FORMAL
    logic [READ_LEN_W-1:0] byte_seed;

    assign byte_pick = 1'b1;
    assign byte_pick_off = (issue.length == '0) ? '0 : byte_seed % issue.length;
`endif

    assign byte_picked = !byte_on && issue_valid && !issue.reissue &&
        (issue.stream[STREAM_W-1:0] == stream) && byte_pick && (byte_pick_off < issue.length);

    // Place the picked byte. Its host beat v sits at position v + place of the read's block
    // row, and the buffer spreads its beats over the banks by the low bits of the position. In
    // the output it takes the lane and beat that its place in the descriptor gives, and a read
    // after the first starts at lane -desc_off of the output.
    always_comb begin
      logic [      SPAN_W-1:0] host;
      logic [      SPAN_W-1:0] out;
      logic [HOST_BEATS_W-1:0] pos;
      logic [ BEAT_ADDR_W-1:0] addr;
      host = SPAN_W'(issue.addr_lo[DB_W-1:0]) + SPAN_W'(byte_pick_off);
      out = SPAN_W'(issue.desc_first ? '0 : DB_W'(-issue.desc_off[DB_W-1:0])) +
          SPAN_W'(byte_pick_off);
      pos = HOST_BEATS_W'(host >> DB_W) + HOST_BEATS_W'(issue.place[BPB_W-1:0]);
      addr = {issue.row[ROW_INDEX_W'(pos >> BPB_W)][BLOCK_W-1:0], pos[BPB_W-1:0]};
      pick_host_lane = host[DB_W-1:0];
      pick_host_beat = HOST_BEATS_W'(host >> DB_W);
      pick_lane = out[DB_W-1:0];
      pick_beat = OWED_W'(out >> DB_W);
      pick_bank = addr[BANK_W-1:0];
      pick_row = BANK_ADDR_W'(addr >> BANK_W);
      pick_next = pick_beat >= OWED_W'(issue.out_beats);
    end

    // Take the read's first grant, and drop the byte when a null beat or a new descriptor
    // comes on the stream before the byte's beat is granted
    assign byte_taking = byte_on && !byte_taken && taking && !grant.close && grant.read_first &&
        (grant.slot[SLOT_W-1:0] == byte_slot);
    assign byte_dropped = byte_on && ((byte_taken && taking && (byte_granted <= byte_beat) &&
        (grant.close || (grant.read_first && slot_desc_first[grant.slot[SLOT_W-1:0]]))) ||
        (!byte_taken && issue_valid && !issue.reissue && (issue.slot[SLOT_W-1:0] == byte_slot)));
    assign byte_checked = byte_on && byte_taken && sending && (byte_sent == byte_ahead + byte_beat);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        byte_on      <= 1'b0;
        byte_taken   <= 1'b0;
        byte_done    <= 1'b0;
        byte_held    <= 1'b0;
        byte_seen    <= 1'b0;
        byte_next    <= 1'b0;
        byte_host_beat <= '0;
        byte_out     <= '0;
        byte_slot    <= '0;
        byte_off     <= '0;
        byte_host_lane <= '0;
        byte_lane    <= '0;
        byte_beat    <= '0;
        byte_bank    <= '0;
        byte_row     <= '0;
        byte_ahead   <= '0;
        byte_sent    <= '0;
        byte_granted <= '0;
        byte_err     <= '0;
        byte_err_off <= '0;
        byte_value   <= '0;
        byte_poison  <= 1'b0;
        byte_hit     <= '0;
        byte_return  <= '0;
      end else begin
        // Delay every read of the byte's buffer beat to its data, two cycles after the grant
        for (int unsigned b = 0; b < BANKS; b++) begin
          byte_hit[b] <= byte_on && brd_valid[b] && brd_gnt[b] && (BANK_W'(b) == byte_bank) &&
              (brd_addr[b] == byte_row);
        end
        byte_return <= byte_hit;

        // Record the read's outcome from either done lane, and the byte while the read holds its
        // blocks
        for (int lane = 0; lane < 2; lane++) begin
          if (byte_on && !byte_done && done_valid[lane] &&
              (done[lane].slot[SLOT_W-1:0] == byte_slot)) begin
            byte_done    <= 1'b1;
            byte_held    <= 1'b1;
            byte_err     <= done[lane].err;
            byte_err_off <= done[lane].err_off;
          end
        end
        if (byte_held && !byte_seen && byte_return[byte_bank]) begin
          byte_seen   <= 1'b1;
          byte_value  <= brd_data[byte_bank][32'(byte_host_lane)*8+:8];
          byte_poison <= brd_poison[byte_bank][32'(byte_host_lane)/LANE_BYTES];
        end
        if ((eg_done_valid && (eg_done.slot[SLOT_W-1:0] == byte_slot)) ||
            (issue_valid && !issue.reissue && (issue.slot[SLOT_W-1:0] == byte_slot))) begin
          byte_held <= 1'b0;
        end

        // Count the stream's beats granted and sent from the read's first grant on
        if (byte_taking) begin
          byte_taken   <= 1'b1;
          byte_ahead   <= owed - OWED_W'(sending);
          byte_sent    <= '0;
          byte_granted <= OWED_W'(grant.beats);
        end else begin
          if (byte_taken && taking && (byte_granted <= byte_beat)) begin
            byte_granted <= byte_granted + OWED_W'(grant.beats);
          end
          if (byte_taken && sending) begin
            byte_sent <= byte_sent + OWED_W'(1);
          end
        end

        if (byte_checked || byte_dropped) begin
          byte_on    <= 1'b0;
          byte_taken <= 1'b0;
          byte_done  <= 1'b0;
          byte_held  <= 1'b0;
          byte_seen  <= 1'b0;
        end
        if (byte_picked) begin
          byte_on        <= 1'b1;
          byte_taken     <= 1'b0;
          byte_done      <= 1'b0;
          byte_held      <= 1'b0;
          byte_seen      <= 1'b0;
          byte_next      <= pick_next;
          byte_host_beat <= pick_host_beat;
          byte_out       <= issue.out_beats;
          byte_slot      <= issue.slot[SLOT_W-1:0];
          byte_off       <= byte_pick_off;
          byte_host_lane <= pick_host_lane;
          byte_lane      <= pick_lane;
          byte_beat      <= pick_beat;
          byte_bank      <= pick_bank;
          byte_row       <= pick_row;
        end
      end
    end

`ifndef FORMAL
    // Step the offset by a prime, so that every lane and host beat comes round
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        byte_seed <= READ_LEN_W'(t);
      end else if (byte_picked) begin
        byte_seed <= byte_seed + READ_LEN_W'(37);
      end
    end
`endif

    // Check the byte in its beat: kept, and as read from the buffer, or zero with the read's
    // error code when it was never received, or marked poisoned when its lane was
    always_comb begin
      byte_received = (byte_err == ERR_NONE) || (byte_off < byte_err_off);
      byte_code = !byte_received ? byte_err : byte_poison ? ERR_POISON : ERR_NONE;
      byte_ok[t] = !byte_checked || (byte_done && m_axis_tkeep[byte_lane] &&
          (!byte_received || byte_seen) &&
          (m_axis_tdata[32'(byte_lane)*8+:8] == (byte_received ? byte_value : 8'h00)) &&
          (m_axis_tuser[ERR_W-1:0] >= byte_code));
    end

    assign byte_at[t] = byte_checked;
    assign byte_zero[t] = byte_checked && !byte_received;
    assign byte_marked[t] = byte_checked && byte_received && byte_poison;
    assign byte_across[t] = byte_checked && byte_next;
`else
    assign byte_ok[t] = 1'b1;
    assign byte_at[t] = 1'b0;
    assign byte_zero[t] = 1'b0;
    assign byte_marked[t] = 1'b0;
    assign byte_across[t] = 1'b0;
`endif
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef GFR_EGRESS_BYTE
`ifdef GFR_EGRESS_BYTE_INDUCT
      // Proved in the egress job
      p1_eg_beat_granted : assume (granted_ok == '1);
      p1_eg_grant_framed : assume (framed_ok == '1);
`endif
`ifndef GFR_EGRESS_REACH_BYTE
`ifndef GFR_EGRESS_REACH_ACROSS
      p1_eg_byte_placed : assert (byte_ok == '1);
`endif
`endif
`else
      p1_eg_beat_granted : assert (granted_ok == '1);
      p1_eg_grant_framed : assert (framed_ok == '1);
`endif
    end
  end
`else
  p1_eg_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) granted_ok == '1)
  else $error("output beat on a stream with no granted beat left");

  p1_eg_grant_framed :
  assert property (@(posedge clk) disable iff (!rst_n) framed_ok == '1)
  else
    $error("beat of a grant left out of place, or with TLAST or TKEEP other than its read gives");

  p1_eg_byte_placed :
  assert property (@(posedge clk) disable iff (!rst_n) byte_ok == '1)
  else $error("followed byte left out of its lane, changed, unkept or without its error code");

  // Count the followed bytes, so that a run shows what the check saw
  int unsigned byte_count = 0;
  int unsigned byte_zero_count = 0;
  int unsigned byte_marked_count = 0;
  int unsigned byte_across_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      byte_count <= byte_count + $countones(byte_at);
      byte_zero_count <= byte_zero_count + $countones(byte_zero);
      byte_marked_count <= byte_marked_count + $countones(byte_marked);
      byte_across_count <= byte_across_count + $countones(byte_across);
    end
  end

  final
    $display(
        "egress byte checks: %0d bytes placed, %0d zero filled, %0d poisoned, %0d across reads",
        byte_count, byte_zero_count, byte_marked_count, byte_across_count);
`endif

`undef GFR_EG_FOLLOW_BYTE

endmodule
