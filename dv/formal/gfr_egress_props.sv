// Egress grant and output properties

module gfr_egress_props
  import gfr_pkg::*;
#(
    parameter  int unsigned STREAMS    = 2,
    parameter  int unsigned SLOTS      = 8,
    parameter  int unsigned DATA_BYTES = 32,
    localparam int unsigned STREAM_W   = clog2_min1(STREAMS),
    localparam int unsigned SLOT_W     = clog2_min1(SLOTS),
    localparam int unsigned DB_W       = $clog2(DATA_BYTES),
    localparam int unsigned KEEP_W     = DB_W + 1,
    localparam int unsigned OWED_W     = 12
) (
    input logic clk,
    input logic rst_n,

    // Reads and grants
    input logic       issue_valid,
    input gfr_issue_t issue,
    input logic       grant_valid,
    input logic       grant_ready,
    input gfr_grant_t grant,

    // Output beats
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast,
    input logic [DATA_BYTES-1:0] m_axis_tkeep,
    input logic [   TDEST_W-1:0] m_axis_tdest
);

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

  // Record the end of every read's descriptor at issue
  logic [SLOTS-1:0]             slot_desc_last;
  logic [SLOTS-1:0][KEEP_W-1:0] slot_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_desc_last <= '0;
      slot_final     <= '0;
    end else if (issue_valid && !issue.reissue) begin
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
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      p1_eg_beat_granted : assert (granted_ok == '1);
      p1_eg_grant_framed : assert (framed_ok == '1);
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
`endif

endmodule
