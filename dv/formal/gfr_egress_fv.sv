// Egress proof harness

module gfr_egress_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG         = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS     = CFG.streams,
    localparam int unsigned SLOTS       = CFG.tags,
    localparam int unsigned BANKS       = CFG.banks,
    localparam int unsigned DB          = CFG.data_bytes,
    localparam int unsigned DB_W        = $clog2(DB),
    localparam int unsigned DATA_BITS   = DB * 8,
    localparam int unsigned LANES       = cfg_lanes(CFG),
    localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG)),
    localparam int unsigned SLOT_W      = clog2_min1(SLOTS),
    localparam int unsigned STREAM_W    = clog2_min1(STREAMS),
    localparam int unsigned SPAN_W      = READ_LEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Splitter, scoreboard and release sequencer
    input logic       issue_valid,
    input gfr_issue_t issue,
    input logic       done_valid,
    input gfr_done_t  done,
    input logic       grant_valid,
    input gfr_grant_t grant,

    // Banks and consumer
    input logic [BANKS-1:0]                brd_gnt,
    input logic [BANKS-1:0]                brd_busy,
    input logic [BANKS-1:0]                brd_rvalid,
    input logic [BANKS-1:0][DATA_BITS-1:0] brd_data,
    input logic [BANKS-1:0][    LANES-1:0] brd_poison,
    input logic                            m_axis_tready
);

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  logic                                      grant_ready;
  logic         [BANKS-1:0]                  brd_valid;
  logic         [BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic                                      eg_done_valid;
  gfr_eg_done_t                              eg_done;

  gfr_egress #(
      .CFG(CFG)
  ) u_eg (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .early_valid   (1'b0),
      .early         ('0),
      .done_valid    (done_valid),
      .done          (done),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant         (grant),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (brd_gnt),
      .brd_busy      (brd_busy),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison),
      .m_axis_tvalid (),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (),
      .m_axis_tkeep  (),
      .m_axis_tlast  (),
      .m_axis_tdest  (),
      .m_axis_tuser  (),
      .eg_done_valid (eg_done_valid),
      .eg_done       (eg_done),
      .func_busy     (),
      .desc_irq_valid(),
      .desc_irq_func (),
      .evt           (),
      .evt_func      (),
      .stream_open   ()
  );

  // Output beats of a read, from its place in the descriptor, as the splitter counts them
  function automatic logic [OUT_BEATS_W-1:0] out_beats_of(
      input logic desc_first, input logic desc_last, input logic [DB_W-1:0] desc_off,
      input logic [READ_LEN_W-1:0] length);
    logic [  DB_W-1:0] out_start;
    logic [SPAN_W-1:0] span;
    out_start = desc_first ? '0 : DB_W'(-desc_off);
    span = SPAN_W'(out_start) + SPAN_W'(length);
    return OUT_BEATS_W'(span >> DB_W) + OUT_BEATS_W'(desc_last && (span[DB_W-1:0] != '0));
  endfunction

  // Follow every slot and stream as the release sequencer sees them
  logic [      SLOTS-1:0]                  slot_live;
  logic [      SLOTS-1:0]                  slot_done;
  logic [      SLOTS-1:0]                  slot_granted;
  logic [      SLOTS-1:0][   STREAM_W-1:0] slot_stream;
  logic [      SLOTS-1:0][OUT_BEATS_W-1:0] slot_out;
  logic [    STREAMS-1:0]                  stream_busy;
  logic [    STREAMS-1:0][     SLOT_W-1:0] stream_read;
  logic [    STREAMS-1:0][OUT_BEATS_W-1:0] stream_left;

  logic                                    issue_new;
  logic [     SLOT_W-1:0]                  issue_slot;
  logic [   STREAM_W-1:0]                  issue_stream;
  logic [       DB_W-1:0]                  issue_start;
  logic [       DB_W-1:0]                  issue_off;
  logic [     SPAN_W-1:0]                  issue_span;
  logic                                    grant_take;
  logic [     SLOT_W-1:0]                  grant_slot;
  logic [   STREAM_W-1:0]                  grant_stream;
  logic [OUT_BEATS_W-1:0]                  grant_left;

  assign issue_new = issue_valid && !issue.reissue;
  assign issue_slot = issue.slot[SLOT_W-1:0];
  assign issue_stream = issue.stream[STREAM_W-1:0];
  assign issue_start = issue.addr_lo[DB_W-1:0];
  assign issue_off = issue.desc_off[DB_W-1:0];
  assign issue_span = SPAN_W'(issue_start) + SPAN_W'(issue.length);
  assign grant_take = grant_valid && grant_ready;
  assign grant_slot = grant.slot[SLOT_W-1:0];
  assign grant_stream = grant.stream[STREAM_W-1:0];
  assign grant_left = stream_busy[grant_stream] ? stream_left[grant_stream] : slot_out[grant_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live    <= '0;
      slot_done    <= '0;
      slot_granted <= '0;
      slot_stream  <= '0;
      slot_out     <= '0;
      stream_busy  <= '0;
      stream_read  <= '0;
      stream_left  <= '0;
    end else begin
      if (eg_done_valid) begin
        slot_live[eg_done.slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (done_valid) begin
        slot_done[done.slot[SLOT_W-1:0]] <= 1'b1;
      end
      if (issue_new) begin
        slot_live[issue_slot] <= 1'b1;
        slot_done[issue_slot] <= 1'b0;
        slot_granted[issue_slot] <= 1'b0;
        slot_stream[issue_slot] <= issue_stream;
        slot_out[issue_slot] <= out_beats_of(
            issue.desc_first, issue.desc_last, issue_off, issue.length
        );
      end
      if (grant_take) begin
        if (grant.close) begin
          stream_busy[grant_stream] <= 1'b0;
        end else begin
          slot_granted[grant_slot]  <= 1'b1;
          stream_busy[grant_stream] <= !grant.read_last;
          stream_read[grant_stream] <= grant_slot;
          stream_left[grant_stream] <= grant_left - grant.beats;
        end
      end
    end
  end

  // Hold a grant until it is taken
  logic       grant_held;
  gfr_grant_t grant_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_held   <= 1'b0;
      grant_before <= '0;
    end else begin
      grant_held   <= grant_valid && !grant_ready;
      grant_before <= grant;
    end
  end

  // Keep to what the splitter, the scoreboard, the release sequencer and the banks guarantee
  always_comb begin
    if (rst_n) begin
      if (grant_held) begin
        eg_grant_held : assume (grant_valid && (grant == grant_before));
      end
      if (issue_new) begin
        eg_issue_free :
        assume (!slot_live[issue_slot] &&
            (32'(issue.slot) < SLOTS) && (32'(issue.stream) < STREAMS));
        eg_issue_shape :
        assume ((issue.length != '0) && (32'(issue.length) <= CFG.max_mrrs) &&
            (32'(issue.desc_off) < DB) &&
            (issue_start == (issue.desc_first ? issue_off : '0)) &&
            (issue.desc_last || (issue_span[DB_W-1:0] == '0)) &&
            (issue.host_beats == HOST_BEATS_W'((issue_span + SPAN_W'(DB - 1)) >> DB_W)) &&
            (issue.out_beats == out_beats_of(
            issue.desc_first, issue.desc_last, issue_off, issue.length
        )));
      end
      if (done_valid) begin
        eg_done_live :
        assume ((32'(done.slot) < SLOTS) && slot_live[done.slot[SLOT_W-1:0]] &&
            !slot_done[done.slot[SLOT_W-1:0]] && !(issue_new && (issue_slot == done.slot[SLOT_W-1:0])));
      end
      if (grant_valid && grant.close) begin
        eg_grant_close :
        assume ((grant.beats == OUT_BEATS_W'(1)) && !grant.read_first &&
            !grant.read_last && (32'(grant.stream) < STREAMS));
      end
      if (grant_valid && !grant.close) begin
        eg_grant_read :
        assume ((32'(grant.slot) < SLOTS) && (32'(grant.stream) < STREAMS) &&
            slot_live[grant_slot] && slot_done[grant_slot] &&
            (slot_stream[grant_slot] == grant_stream) &&
            (grant.read_first == !stream_busy[grant_stream]) &&
            (stream_busy[grant_stream] ? (stream_read[grant_stream] == grant_slot) :
                                         !slot_granted[grant_slot]) &&
            (grant.beats <= grant_left) && (grant.read_last == (grant.beats == grant_left)) &&
            ((grant.beats != '0) || (grant_left == '0)));
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      assume (brd_gnt[b] == (brd_valid[b] && !brd_busy[b]));
    end
  end

  // Issue-time facts as the egress stores them
  localparam int unsigned KEEP_W = DB_W + 1;
  localparam int unsigned HB_W = HOST_BEATS_W;
  localparam int unsigned OWED_W = 12;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned PLACE_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned ROW_BLOCKS = cfg_read_blocks(CFG);

  typedef struct packed {
    logic [DB_W-1:0]                    start;
    logic [DB_W-1:0]                    desc_off;
    logic [READ_LEN_W-1:0]              length;
    logic [HB_W-1:0]                    host_beats;
    logic                               desc_first;
    logic                               desc_last;
    logic                               irq_on_done;
    logic [USER_W-1:0]                  user;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [PLACE_W-1:0]                 place;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
  } info_t;

  // Bytes of the last host beat, and whether the bytes past the offset need a beat of their own
  function automatic logic [KEEP_W-1:0] final_end_of(input info_t info);
    return KEEP_W'((KEEP_W'(info.start) + KEEP_W'(info.length - 1'b1)) & KEEP_W'(DB - 1)) +
        KEEP_W'(1);
  endfunction

  function automatic logic flush_of(input info_t info);
    return info.desc_last && (info.desc_off != '0) && (final_end_of(info) > KEEP_W'(info.desc_off));
  endfunction

  function automatic logic shaped(input info_t info);
    logic [SPAN_W-1:0] span;
    span = SPAN_W'(info.start) + SPAN_W'(info.length);
    return (info.length != '0) && (32'(info.length) <= CFG.max_mrrs) &&
        (info.start == (info.desc_first ? info.desc_off : '0)) &&
        (info.desc_last || (span[DB_W-1:0] == '0)) &&
        (info.host_beats == HB_W'((span + SPAN_W'(DB - 1)) >> DB_W));
  endfunction

  // Bytes of the descriptor's last output beat, as the property module records them
  function automatic logic [KEEP_W-1:0] final_bytes_of(input info_t info);
    logic [DB_W-1:0] out_end;
    out_end = (info.desc_first ? '0 : DB_W'(-info.desc_off)) + DB_W'(info.length);
    return (out_end == '0) ? KEEP_W'(DB) : KEEP_W'(out_end);
  endfunction

  // Output beats a job still has to make from a host beat on
  function automatic logic [OWED_W-1:0] job_beats(input logic close, input logic lag,
                                                  input logic flush, input logic [HB_W-1:0] from,
                                                  input logic [HB_W-1:0] end_beat);
    if (close) begin
      return OWED_W'(1);
    end
    return OWED_W'(end_beat) - OWED_W'(from) - OWED_W'(lag && (from == '0)) + OWED_W'(flush);
  endfunction

  // Kept bytes of a job's last beat, as the datapath frames it
  function automatic logic [KEEP_W-1:0] job_keep(input logic flush, input logic [DB_W-1:0] off,
                                                 input logic [KEEP_W-1:0] final_end);
    if (flush) begin
      return final_end - KEEP_W'(off);
    end
    return (off == '0) ? final_end : KEEP_W'(DB) - KEEP_W'(off) + final_end;
  endfunction

  function automatic info_t info_of(input logic [SLOT_W-1:0] slot);
    return info_t'(u_eg.u_intake.u_info_ram.g_flops.words[slot]);
  endfunction

  // Tie the followed stream's grants, jobs and beats to the beats it is owed
  logic [STREAM_W-1:0] stream;
  logic                following;
  logic [  OWED_W-1:0] ahead_left;
  logic [  OWED_W-1:0] mine;
  logic [  OWED_W-1:0] final_place;
  logic                eg_info_kept;
  logic                eg_jobs_kept;
  logic                eg_lookup_kept;
  logic                eg_next_kept;
  logic                eg_reads_kept;
  logic                eg_ends_kept;
  logic                eg_out_counted;
  logic                eg_owed_counted;
  logic                eg_follow_placed;

  assign stream = u_eg.u_egress_props.g_track[0].stream;
  assign following = u_eg.u_egress_props.g_track[0].following;

  always_comb begin
    logic [OWED_W-1:0] ahead;
    logic [OWED_W-1:0] sent;
    logic [OWED_W-1:0] span;
    ahead = u_eg.u_egress_props.g_track[0].ahead;
    sent = u_eg.u_egress_props.g_track[0].sent;
    span = u_eg.u_egress_props.g_track[0].span;
    ahead_left = (ahead > sent) ? ahead - sent : '0;
    mine = (ahead > sent) ? span : ahead + span - sent;
    final_place = ahead_left + mine - OWED_W'(1);
  end

  // Check a beat that sits at a place of the followed stream
  function automatic logic [DB-1:0] keep_mask(input logic [KEEP_W-1:0] bytes);
    logic [DB-1:0] mask;
    for (int unsigned j = 0; j < DB; j++) begin
      mask[j] = 32'(bytes) > j;
    end
    return mask;
  endfunction

  function automatic logic beat_framed(input logic [OWED_W-1:0] place, input logic last,
                                       input logic [DB-1:0] keep);
    if (!following || (place < ahead_left) || (place > final_place)) begin
      return 1'b1;
    end
    if (place == final_place) begin
      return (last == u_eg.u_egress_props.g_track[0].want_last) &&
          (keep == keep_mask(u_eg.u_egress_props.g_track[0].want_bytes));
    end
    return !last && (keep == '1);
  endfunction

  always_comb begin
    logic  [OWED_W-1:0] place;
    logic  [OWED_W-1:0] beats;
    logic  [      31:0] pending;
    logic               lookup_here;
    info_t              lookup_info;

    // Keep the stored facts of every listed read in shape
    eg_info_kept = 1'b1;
    for (int unsigned x = 0; x < SLOTS; x++) begin
      info_t info;
      info = info_of(SLOT_W'(x));
      if (slot_live[x] && !(shaped(
              info
          ) && (out_beats_of(
              info.desc_first, info.desc_last, info.desc_off, info.length
          ) == slot_out[x]) && (u_eg.u_egress_props.slot_desc_last[x] == info.desc_last) &&
              (u_eg.u_egress_props.slot_final[x] == final_bytes_of(
              info
          )))) begin
        eg_info_kept = 1'b0;
      end
    end

    // Keep every open read listed and granted, with beats still to come
    eg_reads_kept = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic [SLOT_W-1:0] read;
      read = stream_read[s];
      if (stream_busy[s] && !(slot_live[read] && slot_granted[read] &&
          (slot_stream[read] == STREAM_W'(s)) && (stream_left[s] != '0) &&
          (stream_left[s] <= slot_out[read]))) begin
        eg_reads_kept = 1'b0;
      end
    end

    // End every read once, after its last grant, and only while it is listed
    eg_ends_kept = 1'b1;
    for (int unsigned x = 0; x < SLOTS; x++) begin
      int unsigned ends;
      ends = 32'(u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close &&
          u_eg.u_intake.lookup.read_last &&
          (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == SLOT_W'(x))) +
          32'(u_eg.tk_valid && u_eg.tk.read_end && (u_eg.tk.slot == SLOT_W'(x))) +
          32'(u_eg.end_valid && u_eg.end_token.read_end && (u_eg.end_token.slot == SLOT_W'(x))) +
          32'(eg_done_valid && (eg_done.slot[SLOT_W-1:0] == SLOT_W'(x)));
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        ends = ends + 32'((32'(u_eg.job_count) > j) && !u_eg.job_queue[j].close &&
            u_eg.job_queue[j].read_last && (u_eg.job_queue[j].slot == SLOT_W'(x)));
      end
      // A read's jobs and its end leave in order, so nothing of it follows its end
      begin
        logic later;
        logic ended;
        later = u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close &&
            (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == SLOT_W'(x));
        ended = (u_eg.tk_valid && u_eg.tk.read_end && (u_eg.tk.slot == SLOT_W'(x))) ||
            (u_eg.end_valid && u_eg.end_token.read_end && (u_eg.end_token.slot == SLOT_W'(x))) ||
            (eg_done_valid && (eg_done.slot[SLOT_W-1:0] == SLOT_W'(x)));
        for (int j = JOB_DEPTH - 1; j >= 0; j--) begin
          if ((32'(u_eg.job_count) > 32'(j)) && !u_eg.job_queue[j].close &&
              (u_eg.job_queue[j].slot == SLOT_W'(x))) begin
            if (u_eg.job_queue[j].read_last && later) begin
              eg_ends_kept = 1'b0;
            end
            later = 1'b1;
          end
        end
        if (ended && later) begin
          eg_ends_kept = 1'b0;
        end
      end
      if ((ends > 1) || ((ends == 1) && !(slot_live[x] && slot_granted[x] &&
          !(stream_busy[slot_stream[x]] && (stream_read[slot_stream[x]] == SLOT_W'(x)))))) begin
        eg_ends_kept = 1'b0;
      end
    end
    eg_ends_kept = eg_ends_kept && !(u_eg.tk_valid && u_eg.tk.read_end && u_eg.tk.close) &&
        (!eg_done_valid || (32'(eg_done.slot) < SLOTS));

    // Build each job from its read's stored facts
    eg_jobs_kept = (32'(u_eg.job_count) + 32'(u_eg.u_intake.lookup_valid) <= JOB_DEPTH) &&
        (!u_eg.seq_active || ((u_eg.job_count != '0) && !u_eg.job_queue[0].close &&
         (u_eg.seq_beat != '0) && (u_eg.seq_beat <= u_eg.job_queue[0].end_beat)));
    for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
      info_t info;
      info = info_of(u_eg.job_queue[j].slot);
      if ((32'(u_eg.job_count) > j) && u_eg.job_queue[j].close) begin
        if (u_eg.job_queue[j].read_last || u_eg.job_queue[j].flush ||
            (u_eg.job_queue[j].first_beat != '0) || (u_eg.job_queue[j].end_beat != '0)) begin
          eg_jobs_kept = 1'b0;
        end
      end else if (32'(u_eg.job_count) > j) begin
        if (!(slot_live[u_eg.job_queue[j].slot] && slot_granted[u_eg.job_queue[j].slot] &&
            (slot_stream[u_eg.job_queue[j].slot] == u_eg.job_queue[j].stream) &&
            (u_eg.job_queue[j].start == info.start) &&
            (u_eg.job_queue[j].desc_off == info.desc_off) &&
            (u_eg.job_queue[j].desc_last == info.desc_last) &&
            (u_eg.job_queue[j].final_beat == info.host_beats - HB_W'(1)) &&
            (u_eg.job_queue[j].lag == (info.desc_first && (info.desc_off != '0))) &&
            (u_eg.job_queue[j].final_end == final_end_of(
                info
            )) && (u_eg.job_queue[j].read_flush == flush_of(
                info
            )) && (u_eg.job_queue[j].flush == (u_eg.job_queue[j].read_last && flush_of(
                info
            ))) && (u_eg.job_queue[j].first_beat <= u_eg.job_queue[j].end_beat) &&
                (!(u_eg.job_queue[j].lag && (u_eg.job_queue[j].first_beat == '0)) ||
                 (u_eg.job_queue[j].end_beat != '0)) &&
                (u_eg.job_queue[j].read_last ? (u_eg.job_queue[j].end_beat == info.host_beats) :
                 (32'(u_eg.job_queue[j].end_beat) + 32'(!flush_of(
                info
            )) <= 32'(info.host_beats))))) begin
          eg_jobs_kept = 1'b0;
        end
      end
    end

    // Look up a taken grant of a listed read, with the beats the release sequencer left it
    lookup_here = u_eg.u_intake.lookup_valid &&
        (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream);
    lookup_info = info_of(u_eg.u_intake.lookup.slot[SLOT_W-1:0]);
    eg_next_kept = 1'b1;
    eg_lookup_kept = 1'b1;
    eg_next_kept = 1'b1;
    if (u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close) begin
      logic [  SLOT_W-1:0] read;
      logic [STREAM_W-1:0] owner;
      logic [  OWED_W-1:0] left_after;
      logic [  OWED_W-1:0] done_before;
      read = u_eg.u_intake.lookup.slot[SLOT_W-1:0];
      owner = u_eg.u_intake.lookup.stream[STREAM_W-1:0];
      left_after = stream_busy[owner] ? OWED_W'(stream_left[owner]) : '0;
      done_before = OWED_W'(slot_out[read]) - left_after - OWED_W'(u_eg.u_intake.lookup.beats);
      eg_lookup_kept = (32'(u_eg.u_intake.lookup.slot) < SLOTS) &&
          (32'(u_eg.u_intake.lookup.stream) < STREAMS) &&
          slot_live[read] && slot_granted[read] && (slot_stream[read] == owner) &&
          (u_eg.u_intake.info_rdata == u_eg.u_intake.u_info_ram.g_flops.words[read]) &&
          (stream_busy[owner] == !u_eg.u_intake.lookup.read_last) &&
          (!stream_busy[owner] || (stream_read[owner] == read)) &&
          (32'(u_eg.u_intake.lookup.beats) + 32'(left_after) <= 32'(slot_out[read])) &&
          (!u_eg.u_intake.lookup.read_first || (done_before == '0)) &&
          ((u_eg.u_intake.lookup.beats != '0) ||
           (u_eg.u_intake.lookup.read_first && u_eg.u_intake.lookup.read_last));
      if (!u_eg.u_intake.lookup.read_first) begin
        eg_next_kept = OWED_W'(u_eg.u_intake.next_beat[owner]) ==
            done_before + OWED_W'(lookup_info.desc_first && (lookup_info.desc_off != '0));
      end
    end else if (u_eg.u_intake.lookup_valid) begin
      eg_lookup_kept = (u_eg.u_intake.lookup.beats == OUT_BEATS_W'(1)) &&
          !u_eg.u_intake.lookup.read_first && !u_eg.u_intake.lookup.read_last &&
          (32'(u_eg.u_intake.lookup.stream) < STREAMS) &&
          !stream_busy[u_eg.u_intake.lookup.stream[STREAM_W-1:0]];
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      info_t info;
      info = info_of(stream_read[s]);
      if (!(u_eg.u_intake.lookup_valid &&
            (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == STREAM_W'(s))) && stream_busy[s] &&
          (OWED_W'(u_eg.u_intake.next_beat[s]) != OWED_W'(slot_out[stream_read[s]]) -
           OWED_W'(stream_left[s]) + OWED_W'(info.desc_first && (info.desc_off != '0)))) begin
        eg_next_kept = 1'b0;
      end
    end

    // Count the beats between the sequencer and the port
    pending = 32'(u_eg.tk_valid && u_eg.tk.emit) +
        32'(u_eg.u_pack.mx_valid && u_eg.u_pack.mx.emit) + 32'(u_eg.u_pack.mb_valid) +
        32'(u_eg.u_pack.u_out_side_fifo.count) + 32'(u_eg.u_pack.o_valid);
    eg_out_counted = (32'(u_eg.pending_out) == pending) &&
        (32'(u_eg.pending_out) <= OUT_DEPTH + 1) &&
        (u_eg.u_pack.u_out_side_fifo.count == u_eg.u_pack.u_out_data_fifo.count) &&
        (u_eg.u_pack.u_out_side_fifo.read_ptr == u_eg.u_pack.u_out_data_fifo.read_ptr) &&
        (u_eg.u_pack.u_out_side_fifo.write_ptr == u_eg.u_pack.u_out_data_fifo.write_ptr) &&
        (u_eg.u_pack.u_out_side_fifo.write_ptr == 2'(u_eg.u_pack.u_out_side_fifo.read_ptr +
         2'(u_eg.u_pack.u_out_side_fifo.count))) &&
        ((u_eg.u_pack.u_out_side_fifo.count == '0) || u_eg.u_pack.o_valid);

    // Walk the followed stream's beats from the port back to the newest grant, and frame the
    // followed grant's beats where they fall
    place = '0;
    eg_follow_placed = !following ||
        ((u_eg.u_egress_props.g_track[0].sent <
          u_eg.u_egress_props.g_track[0].ahead + u_eg.u_egress_props.g_track[0].span) &&
         (u_eg.u_egress_props.g_track[0].span != '0) &&
         (32'(u_eg.u_egress_props.g_track[0].span) < (1 << OUT_BEATS_W)) &&
         (32'(u_eg.u_egress_props.g_track[0].ahead) + 32'(u_eg.u_egress_props.g_track[0].span) <
          (1 << OWED_W)) &&
         (32'(u_eg.u_egress_props.g_track[0].want_bytes) <= DB) &&
         (u_eg.u_egress_props.g_track[0].want_last ||
          (u_eg.u_egress_props.g_track[0].want_bytes == KEEP_W'(DB))) &&
         (final_place < u_eg.u_egress_props.g_track[0].owed));
    if (u_eg.u_pack.o_valid && (u_eg.u_pack.o_dest == stream)) begin
      eg_follow_placed = eg_follow_placed &&
          beat_framed(place, u_eg.u_pack.o_last, u_eg.u_pack.o_keep);
      place = place + OWED_W'(1);
    end
    for (int unsigned k = 0; k < OUT_DEPTH; k++) begin
      logic [1:0] index;
      index = 2'(u_eg.u_pack.u_out_side_fifo.read_ptr + 2'(k));
      if ((32'(u_eg.u_pack.u_out_side_fifo.count) > k) &&
          (u_eg.u_pack.u_out_side_fifo.entries[index].dest == stream)) begin
        eg_follow_placed = eg_follow_placed && beat_framed(
          place,
          u_eg.u_pack.u_out_side_fifo.entries[index].last,
          keep_mask(
            u_eg.u_pack.u_out_side_fifo.entries[index].keep)
        );
        place = place + OWED_W'(1);
      end
    end
    if (u_eg.u_pack.mb_valid && (u_eg.u_pack.mb_side.dest == stream)) begin
      eg_follow_placed = eg_follow_placed &&
          beat_framed(place, u_eg.u_pack.mb_side.last, keep_mask(u_eg.u_pack.mb_side.keep));
      place = place + OWED_W'(1);
    end
    if (u_eg.u_pack.mx_valid && u_eg.u_pack.mx.emit && (u_eg.u_pack.mx.stream == stream)) begin
      eg_follow_placed = eg_follow_placed &&
          beat_framed(place, u_eg.u_pack.mx.last, keep_mask(u_eg.u_pack.mx.keep));
      place = place + OWED_W'(1);
    end
    if (u_eg.tk_valid && u_eg.tk.emit && (u_eg.tk.stream == stream)) begin
      eg_follow_placed = eg_follow_placed &&
          beat_framed(place, u_eg.u_pack.mix_next.last, keep_mask(u_eg.u_pack.mix_next.keep));
      place = place + OWED_W'(1);
    end
    for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
      logic [HB_W-1:0] from;
      from = ((j == 0) && u_eg.seq_active) ? u_eg.seq_beat : u_eg.job_queue[j].first_beat;
      if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
        beats = job_beats(
          u_eg.job_queue[j].close,
          u_eg.job_queue[j].lag,
          u_eg.job_queue[j].flush,
          from,
          u_eg.job_queue[j].end_beat
        );
        if (following && (beats != '0) && (place + beats > ahead_left) &&
            (place + beats <= final_place)) begin
          eg_follow_placed = 1'b0;
        end
        if (following && (final_place >= place) && (final_place < place + beats)) begin
          if (u_eg.job_queue[j].close) begin
            eg_follow_placed = eg_follow_placed && (final_place == place) &&
                (ahead_left == place) &&
                u_eg.u_egress_props.g_track[0].want_last &&
                (u_eg.u_egress_props.g_track[0].want_bytes == '0);
          end else begin
            eg_follow_placed = eg_follow_placed && (final_place == place + beats - OWED_W'(1)) &&
                (place >= ahead_left) &&
                (u_eg.u_egress_props.g_track[0].want_last ==
                 (u_eg.job_queue[j].read_last && u_eg.job_queue[j].desc_last)) &&
                (u_eg.u_egress_props.g_track[0].want_bytes ==
                 ((u_eg.job_queue[j].read_last && u_eg.job_queue[j].desc_last) ?
                  job_keep(u_eg.job_queue[j].flush, u_eg.job_queue[j].desc_off,
                           u_eg.job_queue[j].final_end) : KEEP_W'(DB)));
          end
        end
        place = place + beats;
      end
    end
    if (lookup_here) begin
      beats = OWED_W'(u_eg.u_intake.lookup.beats);
      if (following && (beats != '0) && (place + beats > ahead_left) &&
          (place + beats <= final_place)) begin
        eg_follow_placed = 1'b0;
      end
      if (following && (final_place >= place) && (final_place < place + beats)) begin
        eg_follow_placed = eg_follow_placed && (final_place == place + beats - OWED_W'(1)) &&
            (place == ahead_left) &&
            (u_eg.u_egress_props.g_track[0].want_last == (u_eg.u_intake.lookup.close ||
             (u_eg.u_intake.lookup.read_last && lookup_info.desc_last))) &&
            (u_eg.u_egress_props.g_track[0].want_bytes == (u_eg.u_intake.lookup.close ? '0 :
             (u_eg.u_intake.lookup.read_last && lookup_info.desc_last) ?
             final_bytes_of(lookup_info) : KEEP_W'(DB)));
      end
      place = place + beats;
    end
    eg_owed_counted = place == u_eg.u_egress_props.g_track[0].owed;
  end

  always_comb begin
    if (rst_n) begin
      eg_info_kept_a : assert (eg_info_kept);
      eg_reads_kept_a : assert (eg_reads_kept);
      eg_ends_kept_a : assert (eg_ends_kept);
      eg_jobs_kept_a : assert (eg_jobs_kept);
      eg_lookup_kept_a : assert (eg_lookup_kept);
      eg_next_kept_a : assert (eg_next_kept);
      eg_out_counted_a : assert (eg_out_counted);
      eg_owed_counted_a : assert (eg_owed_counted);
      eg_follow_placed_a : assert (eg_follow_placed);
    end
  end

endmodule
