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
    input logic       [1:0] done_valid,
    input gfr_done_t  [1:0] done,
    input logic       grant_valid,
    input gfr_grant_t grant,

    // Banks and consumer
    input logic [BANKS-1:0]                brd_gnt,
    input logic [BANKS-1:0]                brd_busy,
    input logic [BANKS-1:0]                brd_rvalid,
    input logic [BANKS-1:0][DATA_BITS-1:0] brd_data,
    input logic [BANKS-1:0][    LANES-1:0] brd_poison,
    input logic                            m_axis_tready,

    // Choice of the followed byte
    input logic                  byte_pick,
    input logic [READ_LEN_W-1:0] byte_pick_off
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
      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          slot_done[done[lane].slot[SLOT_W-1:0]] <= 1'b1;
        end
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
      begin
        logic lanes_live;
        lanes_live = !(&done_valid) || (done[0].slot != done[1].slot);
        for (int lane = 0; lane < 2; lane++) begin
          if (done_valid[lane] && !((32'(done[lane].slot) < SLOTS) &&
              slot_live[done[lane].slot[SLOT_W-1:0]] && !slot_done[done[lane].slot[SLOT_W-1:0]] &&
              !(issue_new && (issue_slot == done[lane].slot[SLOT_W-1:0])))) begin
            lanes_live = 1'b0;
          end
        end
        eg_done_live : assume (lanes_live);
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
  localparam int unsigned SLOT_LO_W = SLOT_W / 2;
  localparam int unsigned SLOT_LO_N = 1 << SLOT_LO_W;
  localparam int unsigned SLOT_HI_N = 1 << (SLOT_W - SLOT_LO_W);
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
    gfr_pi_t                            pi;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [PLACE_W-1:0]                 place;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
    logic                               lag;
    logic                               lag_only;
    logic                               has_blocks;
    logic                               one_token;
    logic                               read_flush;
    logic                               lone;
    logic [HB_W-1:0]                    skip_all;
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

  // A read of one host beat that starts and ends its unaligned descriptor leaves as one job
  // whose single token emits the flush
  function automatic logic lone_of(input info_t info, input logic read_last,
                                   input logic [HB_W-1:0] first_beat);
    return read_last && (first_beat == '0) && info.desc_first && (info.desc_off != '0) &&
        flush_of(info) && (info.host_beats == HB_W'(1));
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

  // Facts of a read, from the intake's issue register while their write is still pending
  function automatic info_t info_of(input logic [SLOT_W-1:0] slot);
    if (u_eg.u_intake.iss_new && (u_eg.u_intake.iss_slot == slot)) begin
      return info_t'(u_eg.u_intake.iss_info);
    end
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

    // Keep the stored facts of every listed read in shape, and write a read's facts before it can
    // be done or granted
    eg_info_kept = !u_eg.u_intake.iss_new || (slot_live[u_eg.u_intake.iss_slot] &&
        !slot_done[u_eg.u_intake.iss_slot] && !slot_granted[u_eg.u_intake.iss_slot]);
    for (int unsigned x = 0; x < SLOTS; x++) begin
      info_t info;
      info = info_of(SLOT_W'(x));
      if (slot_live[x] && !(shaped(
              info
          ) && (out_beats_of(
              info.desc_first, info.desc_last, info.desc_off, info.length
          ) == slot_out[x]) && (u_eg.u_egress_props.slot_desc_last[x] == info.desc_last) &&
              (info.lag == (info.desc_first && (info.desc_off != '0))) &&
              (info.lag_only == (info.lag && !info.desc_last && (info.host_beats == HB_W'(1)))) &&
              (info.has_blocks == (info.nblocks != '0)) &&
              (info.one_token == ((info.host_beats == HB_W'(1)) && !flush_of(info))) &&
              (info.read_flush == flush_of(info)) &&
              (info.lone == (info.lag && flush_of(info) && (info.host_beats == HB_W'(1)))) &&
              (info.skip_all == ((info.length == '0) ? '0 : HB_W'((SPAN_W'(info.length) +
               SPAN_W'(info.start) + SPAN_W'(DB - 1)) >> DB_W))) &&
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
      logic  lone;
      info = info_of(u_eg.job_queue[j].slot);
      lone = lone_of(info, u_eg.job_queue[j].read_last, u_eg.job_queue[j].first_beat);
      if ((32'(u_eg.job_count) > j) && u_eg.job_queue[j].close) begin
        if (u_eg.job_queue[j].read_last || u_eg.job_queue[j].flush ||
            u_eg.job_queue[j].lone_beat || (u_eg.job_queue[j].first_beat != '0) ||
            (u_eg.job_queue[j].end_beat != '0) || u_eg.job_single[j]) begin
          eg_jobs_kept = 1'b0;
        end
      end else if (32'(u_eg.job_count) > j) begin
        if (!(slot_live[u_eg.job_queue[j].slot] && slot_granted[u_eg.job_queue[j].slot] &&
            (slot_stream[u_eg.job_queue[j].slot] == u_eg.job_queue[j].stream) &&
            (u_eg.job_queue[j].start == info.start) &&
            (u_eg.job_queue[j].desc_off == info.desc_off) &&
            (u_eg.job_queue[j].desc_last == info.desc_last) &&
            (u_eg.job_queue[j].final_beat == info.host_beats - HB_W'(1)) &&
            (u_eg.job_single[j] == (!u_eg.job_queue[j].flush && !u_eg.job_queue[j].lone_beat &&
             (u_eg.job_queue[j].nblocks != '0) &&
             (u_eg.job_queue[j].end_beat == u_eg.job_queue[j].first_beat + HB_W'(1)) &&
             !(u_eg.job_queue[j].lag && (u_eg.job_queue[j].first_beat == '0)) &&
             (u_eg.job_queue[j].first_beat < u_eg.job_queue[j].skip_beat))) &&
            (u_eg.job_queue[j].lone_beat == lone) &&
            (u_eg.job_queue[j].lag == (info.desc_first && (info.desc_off != '0) && !lone)) &&
            (u_eg.job_queue[j].final_end == final_end_of(
                info
            )) && (u_eg.job_queue[j].read_flush == flush_of(
                info
            )) && (u_eg.job_queue[j].flush == (u_eg.job_queue[j].read_last && flush_of(
                info
            ) && !lone)) && (u_eg.job_queue[j].first_beat <= u_eg.job_queue[j].end_beat) &&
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

    // Hold the slot halves and beat facts registered beside the lookup to what they stand for
    if (u_eg.u_intake.lookup_valid) begin
      logic [HB_W-1:0] first;
      first = u_eg.u_intake.lookup.read_first ? '0 :
          u_eg.u_intake.next_beat[u_eg.u_intake.lookup.stream[STREAM_W-1:0]];
      if (!((u_eg.u_intake.slot_hi == SLOT_HI_N'(1) <<
             (u_eg.u_intake.lookup.slot[SLOT_W-1:0] >> SLOT_LO_W)) &&
            (u_eg.u_intake.slot_lo == SLOT_LO_N'(1) <<
             (u_eg.u_intake.lookup.slot[SLOT_W-1:0] & SLOT_W'(SLOT_LO_N - 1))) &&
            (u_eg.u_intake.facts.first_beat == first) &&
            (u_eg.u_intake.facts.first_next == first + HB_W'(1)) &&
            (u_eg.u_intake.facts.first_end == first + HB_W'(u_eg.u_intake.lookup.beats)) &&
            (u_eg.u_intake.facts.first_end_lag ==
             first + HB_W'(u_eg.u_intake.lookup.beats) + HB_W'(1)) &&
            (u_eg.u_intake.facts.first_zero == (first == '0)) &&
            (u_eg.u_intake.facts.beats_zero == (u_eg.u_intake.lookup.beats == '0)) &&
            (u_eg.u_intake.facts.beats_one == (u_eg.u_intake.lookup.beats == OUT_BEATS_W'(1))) &&
            (u_eg.u_intake.facts.beats_two == (u_eg.u_intake.lookup.beats == OUT_BEATS_W'(2))) &&
            (u_eg.join_same == (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == u_eg.join_stream))))
          begin
        eg_lookup_kept = 1'b0;
      end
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
                  job_keep(u_eg.job_queue[j].flush || u_eg.job_queue[j].lone_beat,
                           u_eg.job_queue[j].desc_off, u_eg.job_queue[j].final_end) :
                  KEEP_W'(DB)));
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

`ifndef GFR_EGRESS_BYTE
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
`elsif GFR_EGRESS_BYTE_INDUCT
  // Proved in the egress job
  always_comb begin
    if (rst_n) begin
      eg_info_kept_a : assume (eg_info_kept);
      eg_reads_kept_a : assume (eg_reads_kept);
      eg_ends_kept_a : assume (eg_ends_kept);
      eg_jobs_kept_a : assume (eg_jobs_kept);
      eg_lookup_kept_a : assume (eg_lookup_kept);
      eg_next_kept_a : assume (eg_next_kept);
      eg_out_counted_a : assume (eg_out_counted);
      eg_owed_counted_a : assume (eg_owed_counted);
      eg_follow_placed_a : assume (eg_follow_placed);
    end
  end
`endif

`ifdef GFR_EGRESS_BYTE
  // Pick the followed byte freely. A value left undriven inside the property module would be
  // folded away as unknown before it is made free.
  assign u_eg.u_egress_props.g_track[0].byte_pick = byte_pick;
  assign u_eg.u_egress_props.g_track[0].byte_pick_off = byte_pick_off;

  // Record each read's place in its descriptor, and for every stream whether its last read
  // granted leaves its descriptor open, with that descriptor's offset
  logic [  SLOTS-1:0]                 slot_first;
  logic [  SLOTS-1:0]                 slot_last;
  logic [  SLOTS-1:0]                 slot_flush;
  logic [  SLOTS-1:0][      DB_W-1:0] slot_off;
  logic [  SLOTS-1:0][READ_LEN_W-1:0] slot_length;
  logic [  SLOTS-1:0][     ERR_W-1:0] slot_err;
  logic [  SLOTS-1:0][READ_LEN_W-1:0] slot_err_off;
  logic [STREAMS-1:0]                 stream_cont;
  logic [STREAMS-1:0][      DB_W-1:0] stream_off;
  logic                               bank_holds;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_first   <= '0;
      slot_last    <= '0;
      slot_flush   <= '0;
      slot_off     <= '0;
      slot_length  <= '0;
      slot_err     <= '0;
      slot_err_off <= '0;
      stream_cont  <= '0;
      stream_off   <= '0;
    end else begin
      if (issue_new) begin
        slot_first[issue_slot]  <= issue.desc_first;
        slot_last[issue_slot]   <= issue.desc_last;
        slot_flush[issue_slot]  <= issue.nblocks == '0;
        slot_off[issue_slot]    <= issue_off;
        slot_length[issue_slot] <= issue.length;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          slot_err[done[lane].slot[SLOT_W-1:0]]     <= done[lane].err;
          slot_err_off[done[lane].slot[SLOT_W-1:0]] <= done[lane].err_off;
        end
      end
      if (grant_take && grant.close) begin
        stream_cont[grant_stream] <= 1'b0;
      end else if (grant_take && grant.read_first) begin
        stream_cont[grant_stream] <= !slot_last[grant_slot];
        stream_off[grant_stream]  <= slot_off[grant_slot];
      end
    end
  end

  // Keep to the order of reads on a stream, the reads' outcomes, the blocks' room and a fixed
  // memory under the followed byte
  always_comb begin
    if (rst_n) begin
      if (grant_valid && !grant.close && grant.read_first && !slot_first[grant_slot]) begin
        eg_grant_continues :
        assume (stream_cont[grant_stream] && (slot_off[grant_slot] == stream_off[grant_stream]));
      end
      begin
        logic lanes_shaped;
        lanes_shaped = 1'b1;
        for (int lane = 0; lane < 2; lane++) begin
          if (done_valid[lane] && !(((done[lane].err == ERR_NONE) ||
              (done[lane].err_off <= slot_length[done[lane].slot[SLOT_W-1:0]])) &&
              (!slot_flush[done[lane].slot[SLOT_W-1:0]] ||
               ((done[lane].err == ERR_ABORT) && (done[lane].err_off == '0))))) begin
            lanes_shaped = 1'b0;
          end
        end
        eg_done_outcome : assume (lanes_shaped);
      end
      if (issue_new && (issue.nblocks != '0)) begin
        eg_issue_fits :
        assume ((32'(issue.nblocks) <= ROW_BLOCKS) &&
            (32'(issue.host_beats) + 32'(issue.place[PLACE_W-1:0]) <=
             (32'(issue.nblocks) << PLACE_W)));
      end
      eg_bank_holds : assume (bank_holds);
    end
  end

  // A read of the followed byte's buffer beat after the first returns the same byte
  always_comb begin
    bank_holds = 1'b1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (u_eg.u_egress_props.g_track[0].byte_return[b] &&
          u_eg.u_egress_props.g_track[0].byte_held && u_eg.u_egress_props.g_track[0].byte_seen &&
          (32'(u_eg.u_egress_props.g_track[0].byte_bank) == b) && !(
          (brd_data[b][32'(u_eg.u_egress_props.g_track[0].byte_host_lane)*8+:8] ==
           u_eg.u_egress_props.g_track[0].byte_value) &&
          (brd_poison[b][32'(u_eg.u_egress_props.g_track[0].byte_host_lane)/LANE_BYTES] ==
           u_eg.u_egress_props.g_track[0].byte_poison))) begin
        bank_holds = 1'b0;
      end
    end
  end

`ifdef GFR_EGRESS_BYTE_INDUCT
  // Helper invariants of the byte proof. The token and mix stages are left to the induction
  // depth, and these tie the longer-lived state to the followed byte.
  localparam int unsigned BANK_W = clog2_min1(BANKS);
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + PLACE_W;
  localparam int unsigned ROW_INDEX_W = clog2_min1(ROW_BLOCKS);
  localparam int unsigned OFF_W = READ_LEN_W + 1;
  localparam int unsigned OUTCOME_W = ERR_W + READ_LEN_W + 1 + 3 * HB_W;

  function automatic logic [BEAT_ADDR_W-1:0] address_of(
      input logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row, input logic [HB_W-1:0] pos);
    return {row[ROW_INDEX_W'(pos >> PLACE_W)], pos[PLACE_W-1:0]};
  endfunction

  // Outcome word of a slot, from the copy of the done lane that wrote it last
  function automatic logic [OUTCOME_W-1:0] outcome_word(input logic [SLOT_W-1:0] slot);
    return u_eg.u_intake.done_lane[slot] ? u_eg.u_intake.g_done[1].u_done_ram.g_flops.words[slot] :
        u_eg.u_intake.g_done[0].u_done_ram.g_flops.words[slot];
  endfunction

  function automatic logic [OFF_W-1:0] received_of(input info_t info, input logic [ERR_W-1:0] err,
                                                   input logic [READ_LEN_W-1:0] err_off);
    if (info.nblocks == '0) begin
      return '0;
    end
    return (err == ERR_NONE) ? OFF_W'(info.length) : OFF_W'(err_off);
  endfunction

  // First host beat that holds no received byte
  function automatic logic [HB_W-1:0] skip_of(input info_t info, input logic [OFF_W-1:0] received);
    if (received == '0) begin
      return '0;
    end
    return HB_W'((received + OFF_W'(info.start) + OFF_W'(DB - 1)) >> DB_W);
  endfunction

  // Output beat of a read that a host beat starts, counted from the read's first output beat
  function automatic logic [OWED_W-1:0] index_of(input logic lag, input logic [HB_W-1:0] beat);
    return (lag && (beat == '0)) ? '0 : OWED_W'(beat) - OWED_W'(lag);
  endfunction

  // Token of the mix stage, and the followed read's place in its descriptor
  logic [SLOT_W-1:0] mx_slot;
  logic [  HB_W-1:0] mx_beat;
  logic              fb_first_q;
  logic [  HB_W-1:0] fb_host_beats_q;

  always_ff @(posedge clk) begin
    if (u_eg.tk_valid) begin
      mx_slot <= u_eg.tk.slot;
      mx_beat <= u_eg.tk.beat;
    end
    if (u_eg.u_egress_props.g_track[0].byte_picked) begin
      fb_first_q      <= issue.desc_first;
      fb_host_beats_q <= issue.host_beats;
    end
  end

  logic                 fb_on;
  logic                 fb_taken;
  logic                 fb_live;
  logic [   SLOT_W-1:0] fb_slot;
  info_t                fb_info;
  logic [     DB_W-1:0] fb_off;
  logic                 fb_high;
  logic                 fb_lag;
  logic [     HB_W-1:0] fb_beat;
  logic [   OWED_W-1:0] fb_index;
  logic [   OWED_W-1:0] fb_place;
  logic [          7:0] fb_want;
  logic [    ERR_W-1:0] fb_code;
  logic                 eg_byte_read_kept;
  logic                 eg_byte_jobs_kept;
  logic                 eg_byte_placed;
  logic                 eg_byte_out_kept;
  logic                 eg_byte_residue_kept;
  logic                 eg_byte_fetch_kept;
  logic                 eg_byte_token_kept;
  logic                 eg_byte_order_kept;
  logic                 eg_byte_intake_kept;

  always_comb begin
    fb_on = u_eg.u_egress_props.g_track[0].byte_on;
    fb_taken = u_eg.u_egress_props.g_track[0].byte_taken;
    fb_slot = u_eg.u_egress_props.g_track[0].byte_slot;
    fb_live = fb_on && (!u_eg.u_egress_props.g_track[0].byte_done ||
                        u_eg.u_egress_props.g_track[0].byte_held);
    fb_info = info_of(fb_slot);
    fb_off = DB_W'(u_eg.u_egress_props.g_track[0].byte_host_lane -
                   u_eg.u_egress_props.g_track[0].byte_lane);
    fb_beat = u_eg.u_egress_props.g_track[0].byte_host_beat;
    fb_high = (fb_off != '0) && (u_eg.u_egress_props.g_track[0].byte_host_lane >= fb_off);
    fb_lag = fb_first_q && (fb_off != '0);
    fb_index = u_eg.u_egress_props.g_track[0].byte_beat;
    fb_place = u_eg.u_egress_props.g_track[0].byte_ahead + fb_index -
        u_eg.u_egress_props.g_track[0].byte_sent;
    fb_want = u_eg.u_egress_props.g_track[0].byte_received ?
        u_eg.u_egress_props.g_track[0].byte_value : 8'h00;
    fb_code = u_eg.u_egress_props.g_track[0].byte_code;
  end

  // Places of the followed stream's beats, from the port back to the newest grant
  logic [                 1:0] at_fifo_valid;
  logic [         OWED_W-1:0] place_mb;
  logic [         OWED_W-1:0] place_mx;
  logic [         OWED_W-1:0] place_tk;
  logic [JOB_DEPTH-1:0][OWED_W-1:0] place_job;
  logic [JOB_DEPTH-1:0][OWED_W-1:0] beats_job;
  logic [JOB_DEPTH-1:0][  HB_W-1:0] from_job;
  logic [         OWED_W-1:0] place_lookup;
  logic [OUT_DEPTH-1:0][OWED_W-1:0] place_fifo;

  always_comb begin
    logic [OWED_W-1:0] place;
    place = OWED_W'(u_eg.u_pack.o_valid && (u_eg.u_pack.o_dest == stream));
    for (int unsigned k = 0; k < OUT_DEPTH; k++) begin
      logic [1:0] index;
      index = 2'(u_eg.u_pack.u_out_side_fifo.read_ptr + 2'(k));
      place_fifo[k] = place;
      if ((32'(u_eg.u_pack.u_out_side_fifo.count) > k) &&
          (u_eg.u_pack.u_out_side_fifo.entries[index].dest == stream)) begin
        place = place + OWED_W'(1);
      end
    end
    place_mb = place;
    if (u_eg.u_pack.mb_valid && (u_eg.u_pack.mb_side.dest == stream)) begin
      place = place + OWED_W'(1);
    end
    place_mx = place;
    if (u_eg.u_pack.mx_valid && u_eg.u_pack.mx.emit && (u_eg.u_pack.mx.stream == stream)) begin
      place = place + OWED_W'(1);
    end
    place_tk = place;
    if (u_eg.tk_valid && u_eg.tk.emit && (u_eg.tk.stream == stream)) begin
      place = place + OWED_W'(1);
    end
    for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
      from_job[j] = ((j == 0) && u_eg.seq_active) ? u_eg.seq_beat : u_eg.job_queue[j].first_beat;
      beats_job[j] = job_beats(u_eg.job_queue[j].close, u_eg.job_queue[j].lag,
                               u_eg.job_queue[j].flush, from_job[j], u_eg.job_queue[j].end_beat);
      place_job[j] = place;
      if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
        place = place + beats_job[j];
      end
    end
    place_lookup = place;
  end

  always_comb begin
    logic [SPAN_W-1:0] host;
    logic [SPAN_W-1:0] out;
    logic [HB_W-1:0] pos;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [OFF_W-1:0] received;
    logic lag_alone;

    // Keep the followed byte's facts those of its read, while the read is live
    host = SPAN_W'(fb_info.start) + SPAN_W'(u_eg.u_egress_props.g_track[0].byte_off);
    out = SPAN_W'(fb_info.desc_first ? '0 : DB_W'(-fb_info.desc_off)) +
        SPAN_W'(u_eg.u_egress_props.g_track[0].byte_off);
    pos = HB_W'(host >> DB_W) + HB_W'(fb_info.place);
    addr = address_of(fb_info.row, pos);
    eg_byte_read_kept = !fb_on || (fb_live ? (slot_live[fb_slot] &&
        (slot_stream[fb_slot] == stream) &&
        (u_eg.u_egress_props.g_track[0].byte_off < fb_info.length) &&
        (u_eg.u_egress_props.g_track[0].byte_host_lane == host[DB_W-1:0]) &&
        (fb_beat == HB_W'(host >> DB_W)) &&
        (u_eg.u_egress_props.g_track[0].byte_lane == out[DB_W-1:0]) &&
        (fb_index == OWED_W'(out >> DB_W)) &&
        (u_eg.u_egress_props.g_track[0].byte_out == slot_out[fb_slot]) &&
        (fb_off == fb_info.desc_off) && (fb_first_q == fb_info.desc_first) &&
        (fb_host_beats_q == fb_info.host_beats) &&
        ((fb_info.nblocks == '0) || ((32'(fb_info.nblocks) <= ROW_BLOCKS) &&
         (32'(fb_info.host_beats) + 32'(fb_info.place) <= (32'(fb_info.nblocks) << PLACE_W)))) &&
        (32'(u_eg.u_egress_props.g_track[0].byte_bank) == 32'(addr[BANK_W-1:0])) &&
        (32'(u_eg.u_egress_props.g_track[0].byte_row) == 32'(addr >> BANK_W)) &&
        (u_eg.u_egress_props.g_track[0].byte_done == slot_done[fb_slot]) &&
        (!slot_done[fb_slot] || ((slot_err[fb_slot] == u_eg.u_egress_props.g_track[0].byte_err) &&
          (slot_err_off[fb_slot] == u_eg.u_egress_props.g_track[0].byte_err_off))) &&
        (fb_taken == slot_granted[fb_slot]) &&
        (!(fb_taken && stream_busy[stream] && (stream_read[stream] == fb_slot)) ||
         (u_eg.u_egress_props.g_track[0].owed == u_eg.u_egress_props.g_track[0].byte_ahead +
          OWED_W'(slot_out[fb_slot]) - OWED_W'(stream_left[stream]) -
          u_eg.u_egress_props.g_track[0].byte_sent)) &&
        (!fb_taken || (u_eg.u_egress_props.g_track[0].byte_granted > fb_index) ||
         ((stream_busy[stream] && (stream_read[stream] == fb_slot)) ?
          (u_eg.u_egress_props.g_track[0].byte_granted ==
           OWED_W'(slot_out[fb_slot]) - OWED_W'(stream_left[stream])) :
          (u_eg.u_egress_props.g_track[0].byte_granted >= OWED_W'(slot_out[fb_slot]))))) :
        (fb_taken && u_eg.u_egress_props.g_track[0].byte_done &&
         ((u_eg.u_egress_props.g_track[0].byte_granted > fb_index) ||
          ((fb_index == OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
           (u_eg.u_egress_props.g_track[0].byte_granted >=
            OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)))) &&
         ((fb_place < place_mx) ||
          ((fb_index == OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
           (fb_place == place_mx)))));
    // Keep the byte's place in the output that of its place in the read, and its outcome known
    // before its first grant and its value only after that
    if (fb_on) begin
      eg_byte_read_kept = eg_byte_read_kept &&
          (!fb_taken || u_eg.u_egress_props.g_track[0].byte_done) &&
          (!u_eg.u_egress_props.g_track[0].byte_seen || u_eg.u_egress_props.g_track[0].byte_done) &&
          (!u_eg.u_egress_props.g_track[0].byte_held || u_eg.u_egress_props.g_track[0].byte_done) &&
          (u_eg.u_egress_props.g_track[0].byte_lane ==
           DB_W'(u_eg.u_egress_props.g_track[0].byte_host_lane - fb_off)) &&
          (!fb_first_q || (fb_beat != '0) ||
           (u_eg.u_egress_props.g_track[0].byte_host_lane >= fb_off)) &&
          (fb_index == OWED_W'(fb_beat) + OWED_W'(!fb_first_q && (fb_off != '0)) -
           OWED_W'(u_eg.u_egress_props.g_track[0].byte_host_lane < fb_off)) &&
          (fb_index <= OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
          (!(fb_lag && (fb_beat == '0) && (fb_host_beats_q >= HB_W'(2))) ||
           (fb_index != OWED_W'(u_eg.u_egress_props.g_track[0].byte_out))) &&
          ((fb_index != OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) || fb_high);
    end
    if (fb_on && fb_taken) begin
      // Before the byte's beat is granted, the stream owes exactly the beats up to the newest
      // grant, and the byte waits in a read that continues its descriptor
      if (u_eg.u_egress_props.g_track[0].byte_granted <= fb_index) begin
        eg_byte_read_kept = eg_byte_read_kept &&
            (u_eg.u_egress_props.g_track[0].byte_ahead +
             u_eg.u_egress_props.g_track[0].byte_granted -
             u_eg.u_egress_props.g_track[0].byte_sent == u_eg.u_egress_props.g_track[0].owed) &&
            (!(stream_busy[stream] && (stream_read[stream] == fb_slot) && fb_live) ->
             ((fb_index == OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
              stream_cont[stream] && (stream_off[stream] == fb_off) && !stream_busy[stream]));
      end
      // Once granted, the byte's beat is among the beats owed. The count of beats granted stops
      // at most one grant past the byte's beat, so it never wraps.
      eg_byte_read_kept = eg_byte_read_kept &&
          (u_eg.u_egress_props.g_track[0].byte_granted <=
           OWED_W'(u_eg.u_egress_props.g_track[0].byte_out) + OWED_W'((1 << OUT_BEATS_W) - 1)) &&
          (u_eg.u_egress_props.g_track[0].byte_sent <=
           u_eg.u_egress_props.g_track[0].byte_ahead + fb_index) &&
          ((u_eg.u_egress_props.g_track[0].byte_granted <= fb_index) ||
           (fb_place < u_eg.u_egress_props.g_track[0].owed));
    end

    // Build every job with the stored facts and outcome of its read
    eg_byte_jobs_kept = 1'b1;
    for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
      info_t info;
      info = info_of(u_eg.job_queue[j].slot);
      received = received_of(info, slot_err[u_eg.job_queue[j].slot],
                             slot_err_off[u_eg.job_queue[j].slot]);
      if ((32'(u_eg.job_count) > j) && !u_eg.job_queue[j].close) begin
        if (!((u_eg.job_queue[j].row == info.row) && (u_eg.job_queue[j].place == info.place) &&
              (u_eg.job_queue[j].nblocks == info.nblocks) &&
              slot_done[u_eg.job_queue[j].slot] &&
              (u_eg.job_queue[j].err == slot_err[u_eg.job_queue[j].slot]) &&
              (u_eg.job_queue[j].zero_base == received + OFF_W'(info.start)) &&
              (u_eg.job_queue[j].skip_beat == ((received == '0) ? '0 :
               HB_W'((received + OFF_W'(info.start) + OFF_W'(DB - 1)) >> DB_W))) &&
              (u_eg.job_queue[j].first_pos == u_eg.job_queue[j].first_beat + HB_W'(info.place)) &&
              (u_eg.job_queue[j].first_addr ==
               address_of(info.row, u_eg.job_queue[j].first_pos)) &&
              (u_eg.job_queue[j].pair_addr ==
               address_of(info.row, HB_W'(info.place) + HB_W'(1))))) begin
          eg_byte_jobs_kept = 1'b0;
        end
      end
    end
    if (u_eg.seq_active && !((u_eg.seq_beat > u_eg.job_queue[0].first_beat) &&
        (u_eg.seq_pos == u_eg.seq_beat + HB_W'(u_eg.job_queue[0].place)) &&
        (u_eg.seq_addr == address_of(u_eg.job_queue[0].row, u_eg.seq_pos)))) begin
      eg_byte_jobs_kept = 1'b0;
    end
    if (u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close &&
        (u_eg.u_intake.done_rdata[u_eg.u_intake.lookup_lane] !=
         outcome_word(u_eg.u_intake.lookup.slot[SLOT_W-1:0]))) begin
      eg_byte_jobs_kept = 1'b0;
    end
    for (int unsigned x = 0; x < SLOTS; x++) begin
      if (slot_live[x] && slot_done[x] &&
          ((outcome_word(SLOT_W'(x)) != {slot_err[x], slot_err_off[x],
            (slot_err[x] != ERR_NONE) && (slot_err_off[x] == '0), HB_W'(slot_err_off[x] >> DB_W),
            HB_W'(slot_err_off[x] >> DB_W) + HB_W'(1), HB_W'(slot_err_off[x] >> DB_W) + HB_W'(2)}) ||
           !((slot_err[x] == ERR_NONE) || (slot_err_off[x] <= slot_length[x])) ||
           (slot_flush[x] && !((slot_err[x] == ERR_ABORT) && (slot_err_off[x] == '0))))) begin
        eg_byte_jobs_kept = 1'b0;
      end
    end
    for (int unsigned x = 0; x < SLOTS; x++) begin
      info_t info;
      info = info_of(SLOT_W'(x));
      if (slot_live[x] && !((slot_first[x] == info.desc_first) &&
          (slot_last[x] == info.desc_last) && (slot_off[x] == info.desc_off) &&
          (slot_flush[x] == (info.nblocks == '0)) && (slot_length[x] == info.length) &&
          (u_eg.u_egress_props.slot_desc_first[x] == info.desc_first))) begin
        eg_byte_jobs_kept = 1'b0;
      end
    end
    for (int unsigned t = 0; t < STREAMS; t++) begin
      if (stream_busy[t] && !((stream_cont[t] == !slot_last[stream_read[t]]) &&
          (stream_off[t] == slot_off[stream_read[t]]))) begin
        eg_byte_jobs_kept = 1'b0;
      end
    end
    if (u_eg.u_pack.live_hit &&
        (u_eg.u_pack.u_residue_ram.g_flops.words[u_eg.u_pack.mx.stream] != u_eg.u_pack.live)) begin
      eg_byte_jobs_kept = 1'b0;
    end

    // Keep the jobs of a read on the followed stream together, from the mix stage to the grant
    // lookup, with at most a null beat cutting them short
    begin
      logic              open;
      logic [SLOT_W-1:0] open_slot;
      logic              seen;
      seen = u_eg.u_pack.mx_valid && (u_eg.u_pack.mx.stream == stream);
      open = seen && !u_eg.u_pack.mx.close && !(u_eg.end_valid && u_eg.end_token.read_end);
      open_slot = mx_slot;
      if (u_eg.tk_valid && (u_eg.tk.stream == stream)) begin
        if (open && !u_eg.tk.close && (u_eg.tk.slot != open_slot)) begin
          eg_byte_jobs_kept = 1'b0;
        end
        seen = 1'b1;
        open = !u_eg.tk.close && !u_eg.tk.read_end;
        open_slot = u_eg.tk.slot;
      end
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
          if (open && !u_eg.job_queue[j].close && (u_eg.job_queue[j].slot != open_slot)) begin
            eg_byte_jobs_kept = 1'b0;
          end
          seen = 1'b1;
          open = !u_eg.job_queue[j].close && !u_eg.job_queue[j].read_last;
          open_slot = u_eg.job_queue[j].slot;
        end
      end
      if (u_eg.u_intake.lookup_valid &&
          (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream)) begin
        if (open && !u_eg.u_intake.lookup.close &&
            (u_eg.u_intake.lookup.slot[SLOT_W-1:0] != open_slot)) begin
          eg_byte_jobs_kept = 1'b0;
        end
        seen = 1'b1;
        open = !u_eg.u_intake.lookup.close && !u_eg.u_intake.lookup.read_last;
        open_slot = u_eg.u_intake.lookup.slot[SLOT_W-1:0];
      end
      if (seen && ((open != stream_busy[stream]) ||
                   (open && (stream_read[stream] != open_slot)))) begin
        eg_byte_jobs_kept = 1'b0;
      end
    end

    // Keep the host beats of the followed stream in order. A job of a read starts where the
    // read's previous job ended, and after a read's end or a null beat the next job starts at
    // host beat 0, of a read that starts a descriptor or continues the one left open.
    eg_byte_order_kept = 1'b1;
    begin
      logic              seen;
      logic              ended;
      logic              closed;
      logic [SLOT_W-1:0] last_slot;
      logic              end_known;
      logic [  HB_W-1:0] end_beat;
      seen = u_eg.u_pack.mx_valid && (u_eg.u_pack.mx.stream == stream);
      closed = u_eg.u_pack.mx.close;
      ended = u_eg.end_valid && u_eg.end_token.read_end;
      last_slot = mx_slot;
      end_known = 1'b0;
      end_beat = '0;
      if (u_eg.tk_valid && (u_eg.tk.stream == stream)) begin
        seen = 1'b1;
        closed = u_eg.tk.close;
        ended = u_eg.tk.read_end;
        last_slot = u_eg.tk.slot;
      end
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
          if (seen && !u_eg.job_queue[j].close) begin
            if (!closed && !ended && end_known &&
                (u_eg.job_queue[j].first_beat != end_beat)) begin
              eg_byte_order_kept = 1'b0;
            end
            if ((closed || ended) && !((u_eg.job_queue[j].first_beat == '0) &&
                (slot_first[u_eg.job_queue[j].slot] || (ended && !closed &&
                 !slot_last[last_slot] &&
                 (slot_off[u_eg.job_queue[j].slot] == slot_off[last_slot]))))) begin
              eg_byte_order_kept = 1'b0;
            end
          end
          seen = 1'b1;
          closed = u_eg.job_queue[j].close;
          ended = u_eg.job_queue[j].read_last;
          last_slot = u_eg.job_queue[j].slot;
          end_known = 1'b1;
          end_beat = u_eg.job_queue[j].end_beat;
        end
      end
      if (seen && u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close &&
          (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream)) begin
        if (!closed && !ended && u_eg.u_intake.lookup.read_first) begin
          eg_byte_order_kept = 1'b0;
        end
        if ((closed || ended) && !(u_eg.u_intake.lookup.read_first &&
            (slot_first[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] || (ended && !closed &&
             !slot_last[last_slot] &&
             (slot_off[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] == slot_off[last_slot]))))) begin
          eg_byte_order_kept = 1'b0;
        end
      end
      if (u_eg.u_intake.lookup_valid && (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream)) begin
        seen = 1'b1;
        closed = u_eg.u_intake.lookup.close;
        ended = u_eg.u_intake.lookup.read_last;
        last_slot = u_eg.u_intake.lookup.slot[SLOT_W-1:0];
      end

      // Keep the open descriptor of the newest read that ended, and none after a null beat
      if (seen && closed && stream_cont[stream]) begin
        eg_byte_order_kept = 1'b0;
      end
      if (seen && !closed && ended && !((stream_cont[stream] == !slot_last[last_slot]) &&
          (stream_off[stream] == slot_off[last_slot]))) begin
        eg_byte_order_kept = 1'b0;
      end
    end

    // Keep the followed byte's descriptor open behind its read up to the grant of the byte's
    // beat, because a null beat or a new descriptor granted before then drops the byte
    if (fb_on && fb_taken) begin
      logic behind;
      logic due;
      due = u_eg.u_egress_props.g_track[0].byte_granted <= fb_index;
      behind = 1'b1;
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream) &&
            !u_eg.job_queue[j].close && (u_eg.job_queue[j].slot == fb_slot) && fb_live) begin
          behind = 1'b0;
        end
      end
      if (u_eg.u_intake.lookup_valid && (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream) &&
          !u_eg.u_intake.lookup.close && (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == fb_slot) &&
          fb_live) begin
        behind = 1'b0;
      end
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
          if (!u_eg.job_queue[j].close && (u_eg.job_queue[j].slot == fb_slot) && fb_live) begin
            behind = 1'b1;
          end else if (behind && (due || (place_job[j] <= fb_place)) &&
                       (u_eg.job_queue[j].close || slot_first[u_eg.job_queue[j].slot])) begin
            eg_byte_order_kept = 1'b0;
          end
        end
      end
      if (behind && (due || (place_lookup <= fb_place)) && u_eg.u_intake.lookup_valid &&
          (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream) &&
          !(!u_eg.u_intake.lookup.close && (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == fb_slot) &&
            fb_live) &&
          (u_eg.u_intake.lookup.close || slot_first[u_eg.u_intake.lookup.slot[SLOT_W-1:0]])) begin
        eg_byte_order_kept = 1'b0;
      end
    end

    // Tie the intake's next host beat of every stream to the end of its newest queued job, and
    // to zero when the stream's last grant ended its read or closed the stream
    eg_byte_intake_kept = 1'b1;
    for (int unsigned t = 0; t < STREAMS; t++) begin
      logic queued;
      logic [HB_W-1:0] next_want;
      logic here;
      queued = 1'b0;
      next_want = '0;
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == STREAM_W'(t))) begin
          queued = 1'b1;
          next_want = (u_eg.job_queue[j].close || u_eg.job_queue[j].read_last) ? '0 :
              u_eg.job_queue[j].end_beat;
        end
      end
      here = u_eg.u_intake.lookup_valid &&
          (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == STREAM_W'(t));
      if (queued && (u_eg.u_intake.next_beat[t] != next_want)) begin
        eg_byte_intake_kept = 1'b0;
      end
      if (((here && !u_eg.u_intake.lookup.close && u_eg.u_intake.lookup.read_first) ||
           (!here && !stream_busy[t])) && (u_eg.u_intake.next_beat[t] != '0)) begin
        eg_byte_intake_kept = 1'b0;
      end
    end

    // Place the followed byte's beat: every job and grant lookup of its read sits at the place
    // that its first output beat gives, and a beat of another read at the byte's place is the
    // first of the read that continues the descriptor
    eg_byte_placed = 1'b1;
    if (fb_on && fb_taken) begin
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream)) begin
          if (!u_eg.job_queue[j].close && (u_eg.job_queue[j].slot == fb_slot) && fb_live) begin
            if (place_job[j] + fb_index != fb_place + index_of(fb_lag, from_job[j])) begin
              eg_byte_placed = 1'b0;
            end
          end else if ((fb_place >= place_job[j]) && (fb_place < place_job[j] + beats_job[j])) begin
            if (!((fb_index == OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
                  !u_eg.job_queue[j].close && (fb_place == place_job[j]) &&
                  (from_job[j] == '0) && !u_eg.job_queue[j].lag &&
                  (u_eg.job_queue[j].desc_off == fb_off) && (u_eg.job_queue[j].start == '0))) begin
              eg_byte_placed = 1'b0;
            end
          end
        end
      end
      if (u_eg.u_intake.lookup_valid && (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream)) begin
        if (!u_eg.u_intake.lookup.close && (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == fb_slot) &&
            fb_live) begin
          logic [OWED_W-1:0] left_after;
          left_after = stream_busy[stream] ? OWED_W'(stream_left[stream]) : '0;
          if (place_lookup + fb_index != fb_place + OWED_W'(slot_out[fb_slot]) - left_after -
              OWED_W'(u_eg.u_intake.lookup.beats)) begin
            eg_byte_placed = 1'b0;
          end
        end else if ((fb_place >= place_lookup) &&
                     (fb_place < place_lookup + OWED_W'(u_eg.u_intake.lookup.beats))) begin
          if (!((fb_index == OWED_W'(u_eg.u_egress_props.g_track[0].byte_out)) &&
                !u_eg.u_intake.lookup.close && u_eg.u_intake.lookup.read_first &&
                (fb_place == place_lookup) && !slot_first[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] &&
                (slot_off[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] == fb_off))) begin
            eg_byte_placed = 1'b0;
          end
        end
      end
    end

    // Place the token and mix stages of the byte's read as its jobs are placed
    if (fb_on && fb_taken && fb_live) begin
      if (u_eg.tk_valid && !u_eg.tk.close && (u_eg.tk.slot == fb_slot) &&
          (u_eg.tk.stream == stream) &&
          (place_tk + fb_index != fb_place + index_of(fb_lag, u_eg.tk.beat))) begin
        eg_byte_placed = 1'b0;
      end
      if (u_eg.u_pack.mx_valid && !u_eg.u_pack.mx.close && (mx_slot == fb_slot) &&
          (u_eg.u_pack.mx.stream == stream) &&
          (place_mx + fb_index != fb_place + index_of(fb_lag, mx_beat))) begin
        eg_byte_placed = 1'b0;
      end
    end

    // Build the token and mix registers from their read's stored facts and outcome. A token
    // that reads host beats is the one that writes or emits, because a job that has nothing left
    // makes a token that does neither.
    eg_byte_token_kept = 1'b1;
    if (u_eg.tk_valid && !u_eg.tk.close) begin
      info_t info;
      logic reads;
      logic lag_first;
      logic [HB_W-1:0] skip;
      logic [BEAT_ADDR_W-1:0] x_addr;
      logic [BEAT_ADDR_W-1:0] y_addr;
      info = info_of(u_eg.tk.slot);
      received = received_of(info, slot_err[u_eg.tk.slot], slot_err_off[u_eg.tk.slot]);
      skip = skip_of(info, received);
      reads = !(u_eg.tk.is_flush && u_eg.tk.use_residue) &&
          (u_eg.tk.emit || u_eg.tk.write_residue);
      lag_first = info.desc_first && (info.desc_off != '0) && (u_eg.tk.beat == '0);
      x_addr = address_of(info.row, u_eg.tk.beat + HB_W'(info.place));
      y_addr = address_of(info.row, HB_W'(info.place) + HB_W'(1));
      if (!(slot_live[u_eg.tk.slot] && slot_granted[u_eg.tk.slot] && slot_done[u_eg.tk.slot] &&
            (slot_stream[u_eg.tk.slot] == u_eg.tk.stream) && (u_eg.tk.start == info.start) &&
            (u_eg.tk.desc_off == info.desc_off) &&
            (u_eg.tk.final_beat == info.host_beats - HB_W'(1)) &&
            (u_eg.tk.final_end == final_end_of(info)) &&
            (u_eg.tk.zero_base == received + OFF_W'(info.start)) &&
            (u_eg.tk.err == slot_err[u_eg.tk.slot]) && (u_eg.tk.nblocks == info.nblocks) &&
            (u_eg.tk.row == info.row) && (u_eg.tk.beat <= info.host_beats) &&
            (!u_eg.tk.is_flush || (u_eg.tk.emit && u_eg.tk.b_zero && !u_eg.tk.b_from_y &&
             flush_of(info) && (u_eg.tk.use_residue ||
             (lag_first && (info.host_beats == HB_W'(1)))))) &&
            (!u_eg.tk.b_from_y || (lag_first && (info.host_beats >= HB_W'(2)))) &&
            (!reads || (u_eg.tk.beat < info.host_beats)) &&
            (u_eg.tk.x_read == (reads && (u_eg.tk.beat < skip))) &&
            (u_eg.tk.y_read == (u_eg.tk.b_from_y && (skip >= HB_W'(2)))) &&
            (!u_eg.tk.x_read || (u_eg.tk.x_bank == x_addr[BANK_W-1:0])) &&
            (!u_eg.tk.y_read || (u_eg.tk.y_bank == y_addr[BANK_W-1:0])) &&
            (!reads || ((u_eg.tk.write_residue == (info.desc_off != '0)) &&
             (u_eg.tk.use_residue == ((info.desc_off != '0) && !lag_first && !u_eg.tk.b_from_y)) &&
             (u_eg.tk.b_zero == u_eg.tk.is_flush) &&
             (u_eg.tk.emit == (!lag_first || u_eg.tk.b_from_y || u_eg.tk.is_flush)))))) begin
        eg_byte_token_kept = 1'b0;
      end
    end
    if (u_eg.u_pack.mx_valid && !u_eg.u_pack.mx.close) begin
      info_t info;
      logic [HB_W-1:0] skip;
      info = info_of(mx_slot);
      received = received_of(info, slot_err[mx_slot], slot_err_off[mx_slot]);
      skip = skip_of(info, received);
      if (!(slot_live[mx_slot] && (slot_stream[mx_slot] == u_eg.u_pack.mx.stream) &&
            (u_eg.u_pack.mx.desc_off == info.desc_off) &&
            (u_eg.u_pack.mx.err == slot_err[mx_slot]) &&
            (mx_beat <= info.host_beats) && (!u_eg.u_pack.mx.x_read || (mx_beat < skip)) &&
            (!u_eg.u_pack.mx.b_from_y || (info.desc_first && (info.desc_off != '0) &&
             (mx_beat == '0))))) begin
        eg_byte_token_kept = 1'b0;
      end
    end

    // Read the byte's buffer beat for the token of the byte's read that takes its host beat,
    // two cycles before the token's mix
    eg_byte_fetch_kept = 1'b1;
    if (fb_live && u_eg.u_egress_props.g_track[0].byte_done) begin
      if (u_eg.tk_valid && (u_eg.tk.stream == stream) && (u_eg.tk.slot == fb_slot)) begin
        if (u_eg.tk.x_read && (u_eg.tk.beat == fb_beat) &&
            !(u_eg.u_egress_props.g_track[0].byte_hit[u_eg.tk.x_bank] &&
              (u_eg.tk.x_bank == u_eg.u_egress_props.g_track[0].byte_bank))) begin
          eg_byte_fetch_kept = 1'b0;
        end
        if (u_eg.tk.y_read && (fb_beat == HB_W'(1)) &&
            !(u_eg.u_egress_props.g_track[0].byte_hit[u_eg.tk.y_bank] &&
              (u_eg.tk.y_bank == u_eg.u_egress_props.g_track[0].byte_bank))) begin
          eg_byte_fetch_kept = 1'b0;
        end
      end
      if (u_eg.u_pack.mx_valid && (u_eg.u_pack.mx.stream == stream) && (mx_slot == fb_slot)) begin
        if (u_eg.u_pack.mx.x_read && (mx_beat == fb_beat) &&
            !(u_eg.u_egress_props.g_track[0].byte_return[u_eg.u_pack.mx.x_bank] &&
              (u_eg.u_pack.mx.x_bank == u_eg.u_egress_props.g_track[0].byte_bank))) begin
          eg_byte_fetch_kept = 1'b0;
        end
        if (u_eg.u_pack.mx.y_read && (fb_beat == HB_W'(1)) &&
            !(u_eg.u_egress_props.g_track[0].byte_return[u_eg.u_pack.mx.y_bank] &&
              (u_eg.u_pack.mx.y_bank == u_eg.u_egress_props.g_track[0].byte_bank))) begin
          eg_byte_fetch_kept = 1'b0;
        end
      end
    end

    // Hold the byte in its beat once the beat is mixed, at its host lane, and after the
    // fine rotation at its own lane
    eg_byte_out_kept = 1'b1;
    if (fb_on && fb_taken) begin
      if (u_eg.u_pack.o_valid && (u_eg.u_pack.o_dest == stream) && (fb_place == '0)) begin
        eg_byte_out_kept = u_eg.u_pack.o_keep[u_eg.u_egress_props.g_track[0].byte_lane] &&
            (u_eg.u_pack.o_data[32'(u_eg.u_egress_props.g_track[0].byte_lane)*8+:8] == fb_want) &&
            (u_eg.u_pack.o_err >= fb_code);
      end
      for (int unsigned k = 0; k < OUT_DEPTH; k++) begin
        logic [1:0] index;
        logic [DB_W-1:0] lane;
        index = 2'(u_eg.u_pack.u_out_side_fifo.read_ptr + 2'(k));
        lane = u_eg.u_egress_props.g_track[0].byte_lane +
            DB_W'(u_eg.u_pack.u_out_side_fifo.entries[index].fine);
        if ((32'(u_eg.u_pack.u_out_side_fifo.count) > k) &&
            (u_eg.u_pack.u_out_side_fifo.entries[index].dest == stream) &&
            (place_fifo[k] == fb_place) && !(
            (u_eg.u_pack.u_out_side_fifo.entries[index].fine == fb_off[2:0]) &&
            (u_eg.u_pack.u_out_side_fifo.entries[index].keep >
             KEEP_W'(u_eg.u_egress_props.g_track[0].byte_lane)) &&
            (u_eg.u_pack.u_out_side_fifo.entries[index].err >= fb_code) &&
            (u_eg.u_pack.u_out_data_fifo.entries[index][32'(lane)*8+:8] == fb_want))) begin
          eg_byte_out_kept = 1'b0;
        end
      end
      if (u_eg.u_pack.mb_valid && (u_eg.u_pack.mb_side.dest == stream) && (place_mb == fb_place) &&
          !((u_eg.u_pack.mb_side.fine == fb_off[2:0]) &&
            (u_eg.u_pack.mb_coarse == fb_off[DB_W-1:3]) &&
            (u_eg.u_pack.mb_side.keep > KEEP_W'(u_eg.u_egress_props.g_track[0].byte_lane)) &&
            (u_eg.u_pack.mb_side.err >= fb_code) &&
            (u_eg.u_pack.mb_data[32'(u_eg.u_egress_props.g_track[0].byte_host_lane)*8+:8] ==
             fb_want))) begin
        eg_byte_out_kept = 1'b0;
      end
      eg_byte_out_kept = eg_byte_out_kept && (!u_eg.u_egress_props.g_track[0].byte_received ||
          u_eg.u_egress_props.g_track[0].byte_seen || (fb_place >= place_mx));
    end

    // Keep a byte above the offset in the stream's residue from the cycle after its host beat
    // is mixed until the beat that it completes is mixed. Its host beat is read by the token
    // of the output beat before the byte's, which is still to come while a job or lookup of
    // the read holds that beat or its grant is not yet taken.
    // The first two host beats of a read normally leave as one pair. A write that holds the
    // second one's bank makes the sequencer take the first alone, and then a byte of it waits in
    // the residue like any other, until host beat 1 is mixed.
    lag_alone = (u_eg.seq_active && (u_eg.job_count != '0) && !u_eg.job_queue[0].close &&
                 (u_eg.job_queue[0].slot == fb_slot) && (u_eg.job_queue[0].stream == stream) &&
                 (u_eg.job_queue[0].first_beat == '0) && (u_eg.seq_beat == HB_W'(1))) ||
        (u_eg.tk_valid && !u_eg.tk.close && (u_eg.tk.slot == fb_slot) &&
         (u_eg.tk.stream == stream) && !u_eg.tk.b_from_y && (u_eg.tk.beat <= HB_W'(1))) ||
        (u_eg.u_pack.mx_valid && !u_eg.u_pack.mx.close && (mx_slot == fb_slot) &&
         (u_eg.u_pack.mx.stream == stream) && !u_eg.u_pack.mx.b_from_y && (mx_beat <= HB_W'(1)));
    eg_byte_residue_kept = 1'b1;
    if (fb_on && fb_taken && fb_high &&
        (!(fb_lag && (fb_beat == '0) && (fb_host_beats_q >= HB_W'(2))) || lag_alone) &&
        (fb_place >= place_mx)) begin
      logic                 reader_due;
      logic [DATA_BITS+ERR_W-1:0] residue_word;
      residue_word = u_eg.u_pack.u_residue_ram.g_flops.words[stream];
      reader_due = fb_live && !(fb_lag && (fb_beat == '0)) &&
          (u_eg.u_egress_props.g_track[0].byte_granted + OWED_W'(fb_lag) <= OWED_W'(fb_beat));
      for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
        if ((32'(u_eg.job_count) > j) && !u_eg.job_queue[j].close &&
            (u_eg.job_queue[j].slot == fb_slot) && fb_live && (from_job[j] <= fb_beat) &&
            (fb_beat < u_eg.job_queue[j].end_beat)) begin
          reader_due = 1'b1;
        end
      end
      if (u_eg.u_intake.lookup_valid && !u_eg.u_intake.lookup.close &&
          (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == fb_slot) && fb_live) begin
        reader_due = 1'b1;
      end
      if (u_eg.tk_valid && !u_eg.tk.close && (u_eg.tk.slot == fb_slot) &&
          (u_eg.tk.stream == stream) && fb_live &&
          ((u_eg.tk.beat == fb_beat) || (u_eg.tk.b_from_y && (fb_beat == HB_W'(1))))) begin
        reader_due = 1'b1;
      end
      if (u_eg.u_pack.mx_valid && u_eg.u_pack.mx.write_residue && !u_eg.u_pack.mx.close &&
          (u_eg.u_pack.mx.stream == stream) && (mx_slot == fb_slot) &&
          ((mx_beat == fb_beat) || (u_eg.u_pack.mx.b_from_y && (fb_beat == HB_W'(1))))) begin
        reader_due = 1'b1;
      end
      if (!reader_due && !(
          (!u_eg.u_egress_props.g_track[0].byte_received ||
           u_eg.u_egress_props.g_track[0].byte_seen) &&
          (residue_word[32'(u_eg.u_egress_props.g_track[0].byte_host_lane)*8+:8] == fb_want) &&
          (residue_word[DATA_BITS+:ERR_W] >= fb_code) && (fb_place == place_mx))) begin
        eg_byte_residue_kept = 1'b0;
      end

      // While the byte waits there, the next writer of the stream's residue is the beat that
      // the byte completes, and nothing of another read comes between. Once the byte's read has
      // ended, every job and lookup of the stream comes after it.
      if (!reader_due) begin
        if (u_eg.u_pack.mx_valid && u_eg.u_pack.mx.write_residue &&
            (u_eg.u_pack.mx.stream == stream) &&
            !(u_eg.u_pack.mx.use_residue && u_eg.u_pack.mx.emit && !u_eg.u_pack.mx.close)) begin
          eg_byte_residue_kept = 1'b0;
        end
        if (u_eg.tk_valid && u_eg.tk.write_residue && (u_eg.tk.stream == stream) &&
            (place_tk <= fb_place) && !(u_eg.tk.use_residue && u_eg.tk.emit && !u_eg.tk.close)) begin
          eg_byte_residue_kept = 1'b0;
        end
      end
      if (!reader_due || !fb_live) begin
        for (int unsigned j = 0; j < JOB_DEPTH; j++) begin
          if ((32'(u_eg.job_count) > j) && (u_eg.job_queue[j].stream == stream) &&
              !(!u_eg.job_queue[j].close && (u_eg.job_queue[j].slot == fb_slot) && fb_live) &&
              (place_job[j] <= fb_place) &&
              !(!u_eg.job_queue[j].close && (fb_place == place_job[j]) && (from_job[j] == '0) &&
                !u_eg.job_queue[j].lag && (u_eg.job_queue[j].desc_off == fb_off) &&
                (u_eg.job_queue[j].start == '0))) begin
            eg_byte_residue_kept = 1'b0;
          end
        end
        if (u_eg.u_intake.lookup_valid &&
            (u_eg.u_intake.lookup.stream[STREAM_W-1:0] == stream) &&
            !(!u_eg.u_intake.lookup.close &&
              (u_eg.u_intake.lookup.slot[SLOT_W-1:0] == fb_slot) && fb_live) &&
            (place_lookup <= fb_place) &&
            !(!u_eg.u_intake.lookup.close && u_eg.u_intake.lookup.read_first &&
              (fb_place == place_lookup) && !slot_first[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] &&
              (slot_off[u_eg.u_intake.lookup.slot[SLOT_W-1:0]] == fb_off))) begin
          eg_byte_residue_kept = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      eg_byte_read_kept_a : assert (eg_byte_read_kept);
      eg_byte_jobs_kept_a : assert (eg_byte_jobs_kept);
      eg_byte_placed_a : assert (eg_byte_placed);
      eg_byte_out_kept_a : assert (eg_byte_out_kept);
      eg_byte_residue_kept_a : assert (eg_byte_residue_kept);
      eg_byte_fetch_kept_a : assert (eg_byte_fetch_kept);
      eg_byte_token_kept_a : assert (eg_byte_token_kept);
      eg_byte_order_kept_a : assert (eg_byte_order_kept);
      eg_byte_intake_kept_a : assert (eg_byte_intake_kept);
    end
  end
`endif

`ifdef GFR_EGRESS_REACH_BYTE
  // Reach a followed byte on the output that was read from the buffer
  always_comb begin
    if (rst_n) begin
      reach_eg_byte :
      assert (!(u_eg.u_egress_props.g_track[0].byte_checked &&
                u_eg.u_egress_props.g_track[0].byte_received &&
                u_eg.u_egress_props.g_track[0].byte_seen));
    end
  end
`endif

`ifdef GFR_EGRESS_REACH_ACROSS
  // Reach a followed byte that waited in the residue for the read after its own
  always_comb begin
    if (rst_n) begin
      reach_eg_byte_across :
      assert (!(u_eg.u_egress_props.g_track[0].byte_checked &&
                u_eg.u_egress_props.g_track[0].byte_next &&
                u_eg.u_egress_props.g_track[0].byte_received &&
                u_eg.u_egress_props.g_track[0].byte_seen));
    end
  end
`endif
`endif

endmodule
