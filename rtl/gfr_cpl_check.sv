// Completion checker

module gfr_cpl_check
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type cpl_hdr_t = gfr_cpl_hdr_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    input  logic all_init_done,

    // Completions
    input  logic                     cpl_valid,
    output logic                     cpl_ready,
    input  cpl_hdr_t                 cpl_hdr,
    input  logic     [DATA_BITS-1:0] cpl_data,
    input  logic                     cpl_last,

    // Live settings
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,

    // Tag events
    input  logic                             issue_valid,
    input  gfr_issue_t                       issue,
    input  logic                             tag_release_valid,
    input  logic         [MAX_TAG_IDX_W-1:0] tag_release_tag,
    input  logic                             tmo_valid,
    output logic                             tmo_ready,
    input  gfr_tmo_evt_t                     tmo,
    input  logic                             reset_evt_valid,
    input  logic         [   MAX_FUNC_W-1:0] reset_evt_func,

    // Writer, release and egress
    output logic                       cw_valid,
    output gfr_cw_t                    cw,
    output logic       [DATA_BITS-1:0] cw_data,
    output logic                       cwe_valid,
    output gfr_cw_t                    cwe,
    output logic                       early_valid,
    output gfr_early_t                 early,

    // Timer wheel, splitter and tag manager
    output logic                             arm_valid,
    output gfr_arm_t                         arm,
    output logic                             reissue_valid,
    output gfr_reissue_t                     reissue,
    output logic                             quar_valid,
    output logic         [MAX_TAG_IDX_W-1:0] quar_tag,
    output logic         [   MAX_FUNC_W-1:0] quar_func,
    output logic                             quar_end_valid,
    output logic         [MAX_TAG_IDX_W-1:0] quar_end_tag,
    output logic                             abort_valid,
    output logic         [ MAX_STREAM_W-1:0] abort_stream,

    // Statistics, interrupts and capture
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,
    output logic          cap_valid,
    output gfr_capture_t  cap,

    // Stream abort, function reset and report queue room
    input  logic                          ri_cancel_valid,
    input  gfr_reissue_t                  ri_cancel,
    input  logic                          rpt_hold,
    input  logic                          rpt_low,
    input  logic         [   STREAMS-1:0] stream_halted,
    input  logic                          func_free_valid,
    input  logic         [MAX_FUNC_W-1:0] func_free_func,
    output logic         [     FUNCS-1:0] sweep_busy
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned TAG_W = clog2_min1(TAGS);
  localparam int unsigned SLOT_W = clog2_min1(CFG.tags);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);

  // Issue-time fields read by completions
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [FUNC_W-1:0]       func;
    logic [READ_LEN_W-1:0]   length;
    logic [LOWER_ADDR_W-1:0] addr_lo;
  } cpl_ctx_t;

  // Widen local indices to message fields
  function automatic logic [MAX_TAG_IDX_W-1:0] to_tag(input logic [TAG_W-1:0] value);
    to_tag = '0;
    to_tag[TAG_W-1:0] = value;
  endfunction

  function automatic logic [MAX_SLOT_W-1:0] to_slot(input logic [SLOT_W-1:0] value);
    to_slot = '0;
    to_slot[SLOT_W-1:0] = value;
  endfunction

  function automatic logic [MAX_FUNC_W-1:0] to_func(input logic [FUNC_W-1:0] value);
    to_func = '0;
    to_func[FUNC_W-1:0] = value;
  endfunction

  function automatic logic [MAX_STREAM_W-1:0] to_stream(input logic [STREAM_W-1:0] value);
    to_stream = '0;
    to_stream[STREAM_W-1:0] = value;
  endfunction

  // Input stage
  logic                      cpl_fire;
  logic                      in_packet;
  logic                      first_beat;
  logic     [WIRE_TAG_W-1:0] tag_offset;
  logic                      tag_in_range;
  logic     [     TAG_W-1:0] cpl_tag;
  logic                      ctx_read;
  logic                      issue_take;

  // Check stage
  logic                      chk_valid;
  logic                      chk_first;
  logic                      chk_last;
  logic                      chk_in_range;
  logic     [     TAG_W-1:0] chk_tag;
  cpl_hdr_t                  chk_hdr;
  logic     [ DATA_BITS-1:0] chk_data;
  logic                      chk_fwd_write;
  logic                      chk_fwd_past;
  logic                      chk_head;
  cpl_ctx_t                  ctx;
  logic     [READ_LEN_W-1:0] progress_rdata;
  logic                      cur_free;
  logic                      cur_active;
  logic                      cur_quarantined;
  logic                      cur_fresh;
  logic                      cur_received;
  logic                      cur_doomed;

  // Verdict
  logic     [           3:0] miss_cause;
  logic                      cpl_touch;
  logic                      cpl_received_next;
  logic                      cpl_finish;
  logic                      cpl_quar_end;
  logic                      cpl_cw_valid;
  gfr_cw_t                   cpl_cw;
  gfr_evt_t                  cpl_evt;

  // Progress write
  logic                      write_valid;
  logic     [     TAG_W-1:0] write_tag;
  logic     [READ_LEN_W-1:0] write_remaining;

  // Events
  logic     [     TAG_W-1:0] ev_tag;
  logic                      ev_active;
  logic                      ev_quarantined;
  logic                      ev_received;
  logic                      ev_doomed;
  logic                      ev_abort_doom;
  logic                      ev_quarantine;
  logic                      ev_free;
  logic                      doom_valid;
  logic     [    FUNC_W-1:0] doom_func;
  logic                      rel_valid;
  logic     [     TAG_W-1:0] rel_tag;
  logic                      iss_valid;
  logic     [     TAG_W-1:0] iss_tag;
  logic     [    FUNC_W-1:0] iss_func;
  logic     [  STREAM_W-1:0] iss_stream;
  logic                      iss_received;
  logic                      iss_doom;
  logic                      iss_reset_doom;
  logic                      free_valid;
  logic     [    FUNC_W-1:0] free_func;
  logic     [      TAGS-1:0] sweep_reset_req;
  logic     [      TAGS-1:0] sweep_abort_req;
  logic                      quar_end_event;
  logic                      send_reset;
  logic                      send_fence;
  logic                      send_end;
  logic                      send_quarantine;
  logic                      send_abort;
  logic                      send_quar_end;
  logic     [     TAG_W-1:0] send_tag;
  logic     [    SLOT_W-1:0] send_slot;
  logic     [    FUNC_W-1:0] send_func;
  logic     [  STREAM_W-1:0] send_stream;
  logic     [ TIMEOUT_W-1:0] send_timeout_us;
  gfr_evt_t                  ev_evt;
  logic     [    FUNC_W-1:0] ev_evt_func;
  gfr_cw_t                   event_cw;

  // Fields this unit does not read
  logic                      unused_fields;

  assign unused_fields = ^{
    issue.addr_lo[PAGE_BITS-1:LOWER_ADDR_W],
    issue.host_beats,
    issue.out_beats,
    issue.nblocks,
    issue.place,
    issue.desc_off,
    issue.desc_first,
    issue.desc_last,
    issue.irq_on_done,
    issue.user,
    issue.timeout_us,
    issue.row,
    issue.tag,
    issue.slot,
    issue.func
  };

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Ready rises with every other input port of the block
  assign cpl_ready  = all_init_done;

  // ---------------------------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------------------------

  // Find the first beat of a completion
  assign cpl_fire   = cpl_valid && cpl_ready;
  assign first_beat = cpl_fire && !in_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (cpl_fire) begin
      in_packet <= !cpl_last;
    end
  end

  // Map the wire tag to a table index
  assign tag_offset = cpl_hdr.tag - WIRE_TAG_W'(TAG_BASE);
  assign tag_in_range = (cpl_hdr.tag >= WIRE_TAG_W'(TAG_BASE)) && (tag_offset < WIRE_TAG_W'(TAGS));
  assign cpl_tag = tag_offset[TAG_W-1:0];
  assign ctx_read = first_beat && tag_in_range;

  // Issue-time fields for completions, written at issue and never by a completion. A flush read
  // that holds a tag writes them too, so a completion for its tag is counted against its function.
  assign issue_take = issue_valid && issue.has_tag;

  gfr_ram_1r1w #(
      .WIDTH($bits(cpl_ctx_t)),
      .DEPTH(TAGS)
  ) u_cpl_ctx_ram (
      .clk(clk),
      .we(issue_take),
      .waddr(issue.tag[TAG_W-1:0]),
      .wdata({
        issue.slot[SLOT_W-1:0],
        issue.func[FUNC_W-1:0],
        issue.length,
        issue.addr_lo[LOWER_ADDR_W-1:0]
      }),
      .re(ctx_read),
      .raddr(cpl_tag),
      .rdata(ctx)
  );

  // Bytes still expected per tag
  gfr_ram_1r1w #(
      .WIDTH(READ_LEN_W),
      .DEPTH(TAGS)
  ) u_progress_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_tag),
      .wdata(write_remaining),
      .re   (ctx_read),
      .raddr(cpl_tag),
      .rdata(progress_rdata)
  );

  // Register the beat for the check stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid     <= 1'b0;
      chk_first     <= 1'b0;
      chk_last      <= 1'b0;
      chk_in_range  <= 1'b0;
      chk_tag       <= '0;
      chk_hdr       <= '0;
      chk_fwd_write <= 1'b0;
      chk_fwd_past  <= 1'b0;
    end else begin
      chk_valid <= cpl_fire;
      chk_first <= first_beat;
      chk_last  <= cpl_last;
      if (first_beat) begin
        chk_in_range  <= tag_in_range;
        chk_tag       <= cpl_tag;
        chk_hdr       <= cpl_hdr;
        chk_fwd_write <= (cpl_tag == chk_tag);
        chk_fwd_past  <= (cpl_tag == write_tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_fire) begin
      chk_data <= cpl_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Check stage
  // ---------------------------------------------------------------------------------------------

  // The tag RAMs' read data is used here without a register. The register-file macros answer in
  // about 0.22 ns, and a register here would cost a cycle of the completion-to-done latency.
  assign chk_head = chk_valid && chk_first;

  // Tag states, with the updates of every earlier cycle applied
  gfr_check_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk            (clk),
      .rst_n          (rst_n),
      .chk_tag        (chk_tag),
      .chk_free       (cur_free),
      .chk_active     (cur_active),
      .chk_quarantined(cur_quarantined),
      .chk_fresh      (cur_fresh),
      .chk_received   (cur_received),
      .chk_doomed     (cur_doomed),
      .ev_tag         (ev_tag),
      .ev_active      (ev_active),
      .ev_quarantined (ev_quarantined),
      .ev_received    (ev_received),
      .ev_doomed      (ev_doomed),
      .ev_abort_doom  (ev_abort_doom),
      .cpl_touch      (cpl_touch),
      .cpl_received   (cpl_received_next),
      .cpl_free       (cpl_quar_end),
      .ev_quarantine  (ev_quarantine),
      .ev_free        (ev_free),
      .doom_valid     (doom_valid),
      .doom_func      (doom_func),
      .abort_valid    (send_abort),
      .abort_stream   (send_stream),
      .rel_valid      (rel_valid),
      .rel_tag        (rel_tag),
      .iss_valid      (iss_valid),
      .iss_tag        (iss_tag),
      .iss_func       (iss_func),
      .iss_stream     (iss_stream),
      .iss_received   (iss_received),
      .iss_doom       (iss_doom),
      .iss_reset_doom (iss_reset_doom),
      .free_valid     (free_valid),
      .free_func      (free_func),
      .sweep_reset_req(sweep_reset_req),
      .sweep_abort_req(sweep_abort_req),
      .sweep_busy     (sweep_busy)
  );

  // Decide the completion and its progress
  gfr_check_verdict #(
      .CFG      (CFG),
      .cpl_hdr_t(cpl_hdr_t)
  ) u_verdict (
      .clk              (clk),
      .rst_n            (rst_n),
      .func_cfg         (func_cfg),
      .chk_head         (chk_head),
      .chk_valid        (chk_valid),
      .chk_last         (chk_last),
      .chk_in_range     (chk_in_range),
      .chk_tag          (chk_tag),
      .chk_hdr          (chk_hdr),
      .chk_fwd_write    (chk_fwd_write),
      .chk_fwd_past     (chk_fwd_past),
      .ctx_slot         (ctx.slot),
      .ctx_func         (ctx.func),
      .ctx_length       (ctx.length),
      .ctx_addr_lo      (ctx.addr_lo),
      .progress_rdata   (progress_rdata),
      .cur_free         (cur_free),
      .cur_active       (cur_active),
      .cur_quarantined  (cur_quarantined),
      .cur_fresh        (cur_fresh),
      .cur_received     (cur_received),
      .cur_doomed       (cur_doomed),
      .quar_end_event   (quar_end_event),
      .cpl_touch        (cpl_touch),
      .cpl_received_next(cpl_received_next),
      .cpl_finish       (cpl_finish),
      .cpl_quar_end     (cpl_quar_end),
      .cpl_cw_valid     (cpl_cw_valid),
      .cpl_cw           (cpl_cw),
      .cpl_evt          (cpl_evt),
      .miss_cause       (miss_cause),
      .write_valid      (write_valid),
      .write_tag        (write_tag),
      .write_remaining  (write_remaining)
  );

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------

  // Timer events, sweeps, cancels, function resets, releases and issues, ordered behind this
  // cycle's completion. Their writer items leave on their own port, in the same cycle as that
  // completion's item.
  gfr_check_events #(
      .CFG(CFG)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (cpl_ready),
      .rpt_hold         (rpt_hold),
      .rpt_low          (rpt_low),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .stream_halted    (stream_halted),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .tmo_valid        (tmo_valid),
      .tmo_ready        (tmo_ready),
      .tmo              (tmo),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .sweep_reset_req  (sweep_reset_req),
      .sweep_abort_req  (sweep_abort_req),
      .ev_tag           (ev_tag),
      .ev_active        (ev_active),
      .ev_quarantined   (ev_quarantined),
      .ev_received      (ev_received),
      .ev_doomed        (ev_doomed),
      .ev_abort_doom    (ev_abort_doom),
      .ev_quarantine    (ev_quarantine),
      .ev_free          (ev_free),
      .doom_valid       (doom_valid),
      .doom_func        (doom_func),
      .rel_valid        (rel_valid),
      .rel_tag          (rel_tag),
      .iss_valid        (iss_valid),
      .iss_tag          (iss_tag),
      .iss_func         (iss_func),
      .iss_stream       (iss_stream),
      .iss_received     (iss_received),
      .iss_doom         (iss_doom),
      .iss_reset_doom   (iss_reset_doom),
      .free_valid       (free_valid),
      .free_func        (free_func),
      .cpl_accept       (cpl_fire),
      .cpl_valid        (chk_head && chk_in_range),
      .cpl_tag          (chk_tag),
      .cpl_received     (cpl_received_next),
      .quar_end_event   (quar_end_event),
      .send_reset       (send_reset),
      .send_fence       (send_fence),
      .send_end         (send_end),
      .send_quarantine  (send_quarantine),
      .send_abort       (send_abort),
      .send_quar_end    (send_quar_end),
      .send_tag         (send_tag),
      .send_slot        (send_slot),
      .send_func        (send_func),
      .send_stream      (send_stream),
      .send_timeout_us  (send_timeout_us),
      .ev_evt           (ev_evt),
      .ev_evt_func      (ev_evt_func)
  );

  // Writer item of an event
  always_comb begin
    event_cw      = '0;
    event_cw.kind = CW_RESET;
    event_cw.slot = to_slot(send_slot);
    event_cw.func = to_func(send_func);
    if (send_fence) begin
      event_cw.kind = CW_FENCE;
      event_cw.slot = '0;
    end else if (send_end) begin
      event_cw.kind  = CW_END;
      event_cw.first = 1'b1;
      event_cw.last  = 1'b1;
      event_cw.err   = ERR_ABORT;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_valid       <= 1'b0;
      cw             <= '0;
      cwe_valid      <= 1'b0;
      cwe            <= '0;
      early_valid    <= 1'b0;
      early          <= '0;
      arm_valid      <= 1'b0;
      arm            <= '0;
      reissue_valid  <= 1'b0;
      reissue        <= '0;
      quar_valid     <= 1'b0;
      quar_tag       <= '0;
      quar_func      <= '0;
      quar_end_valid <= 1'b0;
      quar_end_tag   <= '0;
      abort_valid    <= 1'b0;
      abort_stream   <= '0;
      evt            <= '0;
      evt_func       <= '0;
      cap_valid      <= 1'b0;
      cap            <= '0;
    end else begin
      // Writer items, the completion's older than the event's
      cw_valid    <= cpl_cw_valid;
      cw          <= cpl_cw;
      cwe_valid   <= send_reset || send_fence || send_end;
      cwe         <= event_cw;

      // Early notice and deadline. A quarantine takes the arm port from a disarm in the same
      // cycle, and the disarm is dropped. The read's deadline then expires later, and the event
      // stage drops that expiry because the tag has all its bytes, is free or was issued again.
      early_valid <= cpl_finish;
      early.slot  <= to_slot(ctx.slot);
      early.tag   <= to_tag(chk_tag);
      arm_valid   <= cpl_finish || send_quarantine;
      if (send_quarantine) begin
        arm.kind       <= ARM_QUARANTINE;
        arm.tag        <= to_tag(send_tag);
        arm.timeout_us <= send_timeout_us;
      end else begin
        arm.kind       <= ARM_DISARM;
        arm.tag        <= to_tag(chk_tag);
        arm.timeout_us <= '0;
      end

      // Tag manager and splitter
      quar_valid <= send_quarantine;
      quar_tag <= to_tag(send_tag);
      quar_func <= to_func(send_func);
      reissue_valid <= send_reset;
      reissue.slot <= to_slot(send_slot);
      reissue.func <= to_func(send_func);
      reissue.stream <= to_stream(send_stream);
      abort_valid <= send_abort;
      abort_stream <= to_stream(send_stream);
      quar_end_valid <= cpl_quar_end || send_quar_end;
      quar_end_tag <= to_tag(cpl_quar_end ? chk_tag : send_tag);

      // Counted events
      evt <= cpl_evt | ev_evt;
      evt_func <= '0;
      evt_func[EVT_CPL_ACCEPTED] <= to_func(ctx.func);
      evt_func[EVT_CPL_WRONG_REQ] <= to_func(ctx.func);
      evt_func[EVT_CPL_MISSIZED] <= to_func(ctx.func);
      evt_func[EVT_CPL_LATE] <= to_func(ctx.func);
      evt_func[EVT_CPL_UR] <= to_func(ctx.func);
      evt_func[EVT_CPL_CA] <= to_func(ctx.func);
      evt_func[EVT_CPL_POISONED] <= to_func(ctx.func);
      evt_func[EVT_READ_TIMEOUT] <= to_func(ev_evt_func);
      evt_func[EVT_STREAM_ABORT] <= to_func(ev_evt_func);

      // Capture a rejected completion
      cap_valid <= cpl_evt.cpl_unexpected || cpl_evt.cpl_wrong_req || cpl_evt.cpl_missized;
      cap.data <= 128'(chk_hdr);
      if (cpl_evt.cpl_unexpected) begin
        cap.cause <= CCAP_UNEXPECTED;
      end else if (cpl_evt.cpl_wrong_req) begin
        cap.cause <= CCAP_WRONG_REQ;
      end else begin
        cap.cause <= miss_cause;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_cw_valid) begin
      cw_data <= chk_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [LEN_DW_W-1:0] beats_left;
  logic                out_open;

  // Track the beats left of the completion at the port and of the completion on the writer port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left <= '0;
      out_open   <= 1'b0;
    end else begin
      if (first_beat) begin
        beats_left <= LEN_DW_W'((int'(cpl_hdr.length_dw) * 4 + CFG.data_bytes - 1) /
                                CFG.data_bytes) - LEN_DW_W'(1);
      end else if (cpl_fire) begin
        beats_left <= beats_left - LEN_DW_W'(1);
      end
      if (cw_valid && (cw.kind == CW_DATA)) begin
        out_open <= !cw.last;
      end
    end
  end

  a_cpl_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready |=> cpl_ready)
  else $error("gfr_cpl_check: cpl_ready dropped");

  a_cpl_last_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_fire |-> (in_packet ?
                    ((beats_left != '0) && (cpl_last == (beats_left == LEN_DW_W'(1)))) :
                    (cpl_last == (cpl_hdr.length_dw <= LEN_DW_W'(CFG.data_bytes / 4)))))
  else $error("gfr_cpl_check: completion beats disagree with its DW length");

  a_early_with_disarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> (arm_valid && ((arm.kind == ARM_QUARANTINE) || (arm.tag == early.tag))))
  else $error("gfr_cpl_check: early notice without its disarm");

  a_disarm_with_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arm_valid && (arm.kind == ARM_DISARM)) |-> early_valid)
  else $error("gfr_cpl_check: disarm without its early notice");

  a_quar_with_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      quar_valid |-> (arm_valid && (arm.kind == ARM_QUARANTINE) && (arm.tag == quar_tag)))
  else $error("gfr_cpl_check: quarantine without its deadline");

  a_reissue_with_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      reissue_valid |-> (cwe_valid && (cwe.kind == CW_RESET) && (cwe.slot == reissue.slot)))
  else $error("gfr_cpl_check: reissue without its reset item");

  a_no_item_inside_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && out_open) |-> ((cw.kind == CW_DATA) && !cw.first))
  else $error("gfr_cpl_check: writer item inside an accepted completion");

  a_event_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!cwe_valid || (cwe.kind != CW_DATA)) &&
      (!cw_valid || (cw.kind == CW_DATA) || (cw.kind == CW_END)))
  else $error("gfr_cpl_check: writer item on the wrong port");

  a_one_quar_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_quar_end && send_quar_end))
  else $error("gfr_cpl_check: two quarantine ends in one cycle");

  a_event_end_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cwe_valid && (cwe.kind == CW_END)) |-> (cwe.err == ERR_ABORT))
  else $error("gfr_cpl_check: event end item without the abort code");

  a_abort_ends_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_valid |-> (quar_valid && cwe_valid && (cwe.kind == CW_END)))
  else $error("gfr_cpl_check: abort without the quarantine and end of its read");

  // No new item of a function follows its fence until its free step
  // Every event decided from the cycle in which a reset doom reaches the tag table finds the
  // function's reads doomed without the abort kind and its cancels marked, and the fence is decided
  // no earlier than that cycle. Completions checked from then on are discarded. Items leave in the
  // order they are decided, the completion's before the event's, and the writer keeps that order.
  logic [FUNCS-1:0] fenced;
  logic [FUNCS-1:0] fence_out;
  logic [FUNCS-1:0] free_hit;

  assign fence_out = (cwe_valid && (cwe.kind == CW_FENCE)) ? FUNCS'(1) << cwe.func[FUNC_W-1:0] : '0;
  assign free_hit = func_free_valid ? FUNCS'(1) << func_free_func[FUNC_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced <= '0;
    end else begin
      fenced <= (fenced | fence_out) & ~free_hit;
    end
  end

  a_nothing_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cw_valid && cw.first && fenced[cw.func[FUNC_W-1:0]])
      && !(cwe_valid && fenced[cwe.func[FUNC_W-1:0]]))
  else
    $error(
        "gfr_cpl_check: item of function %0d after its fence",
        (cwe_valid && fenced[cwe.func[FUNC_W-1:0]]) ? cwe.func : cw.func
    );

  a_one_fence_per_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_out & fenced) == '0)
  else $error("gfr_cpl_check: second fence of function %0d before its free", cwe.func);
`endif

endmodule
