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
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  ri_cancel_valid,
    input  gfr_reissue_t          ri_cancel,
    input  logic                  rpt_hold,
    input  logic [CFG.streams-1:0] stream_halted,
    input  logic                  func_free_valid,
    input  logic [MAX_FUNC_W-1:0] func_free_func,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  CFG.funcs-1:0] sweep_busy
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned TAG_W = clog2_min1(TAGS);
  localparam int unsigned SLOT_W = clog2_min1(CFG.tags);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned BEAT_OFF_W = $clog2(CFG.data_bytes);
  localparam int unsigned NEED_DW_W = BYTE_COUNT_W - 1;

  typedef enum logic [2:0] {
    VERDICT_UNEXPECTED = 3'd0,
    VERDICT_LATE       = 3'd1,
    VERDICT_WRONG_REQ  = 3'd2,
    VERDICT_MISSIZED   = 3'd3,
    VERDICT_END        = 3'd4,
    VERDICT_ACCEPT     = 3'd5
  } verdict_e;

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
  logic                        cpl_fire;
  logic                        in_packet;
  logic                        first_beat;
  logic     [  WIRE_TAG_W-1:0] tag_offset;
  logic                        tag_in_range;
  logic     [       TAG_W-1:0] cpl_tag;
  logic                        ctx_read;
  logic                        issue_take;

  // Check stage
  logic                        chk_valid;
  logic                        chk_first;
  logic                        chk_last;
  logic                        chk_in_range;
  logic     [       TAG_W-1:0] chk_tag;
  cpl_hdr_t                    chk_hdr;
  logic     [   DATA_BITS-1:0] chk_data;
  logic                        chk_fwd_write;
  logic                        chk_fwd_past;
  logic                        chk_head;
  cpl_ctx_t                    ctx;
  logic     [  READ_LEN_W-1:0] progress_rdata;
  logic     [  READ_LEN_W-1:0] prior_remaining;
  logic     [  READ_LEN_W-1:0] remaining;
  logic                        cur_free;
  logic                        cur_active;
  logic                        cur_quarantined;
  logic                        cur_fresh;
  logic                        cur_received;
  logic                        cur_doomed;

  // Header arithmetic
  logic                        status_sc;
  logic                        status_ur;
  logic                        has_data;
  logic     [  READ_LEN_W-1:0] payload;
  logic     [   NEED_DW_W-1:0] need_dw;
  logic                        is_final;
  logic                        too_long;
  logic                        ends_aligned;
  logic     [  READ_LEN_W-1:0] late_bytes;
  logic     [  READ_LEN_W-1:0] late_left;
  logic     [LOWER_ADDR_W-1:0] expect_lower;
  logic     [  READ_LEN_W-1:0] host_off;
  logic                        req_id_ok;

  // Verdict
  verdict_e                    verdict;
  logic     [             3:0] miss_cause;
  logic                        cpl_touch;
  logic     [  READ_LEN_W-1:0] upd_remaining;
  logic                        cpl_received_next;
  logic                        cpl_finish;
  logic                        cpl_quar_end;
  logic                        cpl_cw_valid;
  gfr_cw_t                     cpl_cw;
  gfr_evt_t                    cpl_evt;
  logic                        pkt_open;
  gfr_cw_t                     pkt_item;

  // Progress write and forwarding
  logic                        write_valid;
  logic     [       TAG_W-1:0] write_tag;
  logic     [  READ_LEN_W-1:0] write_remaining;
  logic                        past_valid;
  logic     [  READ_LEN_W-1:0] past_remaining;

  // Events
  logic     [       TAG_W-1:0] ev_tag;
  logic                        ev_active;
  logic                        ev_quarantined;
  logic                        ev_received;
  logic                        ev_doomed;
  logic                        ev_quarantine;
  logic                        ev_free;
  logic                        doom_valid;
  logic     [      FUNC_W-1:0] doom_func;
  logic                        rel_valid;
  logic     [       TAG_W-1:0] rel_tag;
  logic                        iss_valid;
  logic     [       TAG_W-1:0] iss_tag;
  logic     [      FUNC_W-1:0] iss_func;
  logic                        quar_end_event;
  logic                        send_reset;
  logic                        send_fence;
  logic                        send_quarantine;
  logic                        send_abort;
  logic                        send_quar_end;
  logic     [       TAG_W-1:0] send_tag;
  logic     [      SLOT_W-1:0] send_slot;
  logic     [      FUNC_W-1:0] send_func;
  logic     [    STREAM_W-1:0] send_stream;
  logic     [   TIMEOUT_W-1:0] send_timeout_us;
  gfr_evt_t                    ev_evt;
  logic     [      FUNC_W-1:0] ev_evt_func;
  gfr_cw_t                     event_cw;

  // Fields this unit does not read
  logic                        unused_fields;

  assign unused_fields = ^{
    issue.addr_lo[PAGE_BITS-1:LOWER_ADDR_W],
    issue.host_beats,
    issue.out_beats,
    issue.nblocks,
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
  assign cpl_ready = all_init_done;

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

  // Issue-time fields for completions, written at issue and never by a completion
  assign issue_take = issue_valid && !issue.flush;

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
      .cpl_touch      (cpl_touch),
      .cpl_received   (cpl_received_next),
      .cpl_free       (cpl_quar_end),
      .ev_quarantine  (ev_quarantine),
      .ev_free        (ev_free),
      .doom_valid     (doom_valid),
      .doom_func      (doom_func),
      .rel_valid      (rel_valid),
      .rel_tag        (rel_tag),
      .iss_valid      (iss_valid),
      .iss_tag        (iss_tag),
      .iss_func       (iss_func)
  );

  // Forward updates that the RAM read did not see
  always_comb begin
    if (chk_fwd_write && write_valid) begin
      prior_remaining = write_remaining;
    end else if (chk_fwd_past && past_valid) begin
      prior_remaining = past_remaining;
    end else begin
      prior_remaining = progress_rdata;
    end
  end

  assign remaining = cur_fresh ? ctx.length : prior_remaining;

  // Decode the status
  assign status_sc = (chk_hdr.status == CPL_SC);
  assign status_ur = (chk_hdr.status == CPL_UR);

  // Size the payload
  assign has_data = (chk_hdr.length_dw != '0);
  assign payload = {chk_hdr.length_dw, 2'b00} - READ_LEN_W'(chk_hdr.lower_addr[1:0]);
  assign need_dw = NEED_DW_W'(((BYTE_COUNT_W + 1)'(chk_hdr.byte_count) +
                               (BYTE_COUNT_W + 1)'(chk_hdr.lower_addr[1:0]) +
                               (BYTE_COUNT_W + 1)'(3)) >> 2);
  assign is_final = (NEED_DW_W'(chk_hdr.length_dw) == need_dw);
  assign too_long = (NEED_DW_W'(chk_hdr.length_dw) > need_dw);
  assign ends_aligned = (chk_hdr.lower_addr[5:2] + chk_hdr.length_dw[3:0]) == 4'd0;

  // Bytes a late completion takes off its tag's count
  always_comb begin
    late_bytes = '0;
    if (has_data) begin
      late_bytes = (payload < chk_hdr.byte_count) ? payload : chk_hdr.byte_count;
    end
    late_left = (remaining > late_bytes) ? remaining - late_bytes : '0;
  end

  // Expected position of an accepted completion, from its byte count
  assign expect_lower = ctx.addr_lo + ctx.length[LOWER_ADDR_W-1:0] -
                        chk_hdr.byte_count[LOWER_ADDR_W-1:0];
  assign host_off = READ_LEN_W'(ctx.addr_lo[BEAT_OFF_W-1:0]) + ctx.length - chk_hdr.byte_count;
  assign req_id_ok = (chk_hdr.req_id == func_cfg[ctx.func].req_id);

  // Check in the order of the error table
  always_comb begin
    verdict    = VERDICT_ACCEPT;
    miss_cause = '0;
    if (!chk_in_range || cur_free) begin
      verdict = VERDICT_UNEXPECTED;
    end else if (cur_quarantined || (cur_active && cur_doomed)) begin
      verdict = VERDICT_LATE;
    end else if (!req_id_ok) begin
      verdict = VERDICT_WRONG_REQ;
    end else if (!status_sc) begin
      // A read that has all its bytes cannot end again
      if (cur_received) begin
        verdict    = VERDICT_MISSIZED;
        miss_cause = CCAP_BYTE_COUNT;
      end else begin
        verdict = VERDICT_END;
      end
    end else if (cur_received || (chk_hdr.byte_count != remaining)) begin
      verdict    = VERDICT_MISSIZED;
      miss_cause = CCAP_BYTE_COUNT;
    end else if (chk_hdr.lower_addr != expect_lower) begin
      verdict    = VERDICT_MISSIZED;
      miss_cause = CCAP_LOWER_ADDR;
    end else if (too_long) begin
      verdict    = VERDICT_MISSIZED;
      miss_cause = CCAP_PAYLOAD;
    end else if (!has_data) begin
      verdict    = VERDICT_MISSIZED;
      miss_cause = CCAP_LENGTH;
    end else if (!is_final && !ends_aligned) begin
      verdict    = VERDICT_MISSIZED;
      miss_cause = CCAP_BOUNDARY;
    end
  end

  // Work out the tag's new progress
  always_comb begin
    cpl_touch         = 1'b0;
    upd_remaining     = remaining;
    cpl_received_next = cur_received;
    cpl_finish        = 1'b0;
    cpl_quar_end      = 1'b0;
    if (chk_head) begin
      case (verdict)
        VERDICT_LATE: begin
          cpl_touch     = 1'b1;
          upd_remaining = late_left;
          // A timer quarantine end in the event stage takes the quar_end port, so a tag whose
          // count runs out in that cycle stays quarantined until its own deadline.
          cpl_quar_end  = cur_quarantined && (late_left == '0) && !quar_end_event;
        end
        VERDICT_END: begin
          cpl_touch         = 1'b1;
          upd_remaining     = '0;
          cpl_received_next = 1'b1;
          cpl_finish        = 1'b1;
        end
        VERDICT_ACCEPT: begin
          cpl_touch = 1'b1;
          if (is_final) begin
            upd_remaining     = '0;
            cpl_received_next = 1'b1;
            cpl_finish        = 1'b1;
          end else begin
            upd_remaining = chk_hdr.byte_count - payload;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Build the writer item
  always_comb begin
    cpl_cw_valid    = 1'b0;
    cpl_cw          = '0;
    cpl_cw.kind     = CW_DATA;
    cpl_cw.slot     = to_slot(ctx.slot);
    cpl_cw.func     = to_func(ctx.func);
    cpl_cw.host_off = host_off;
    cpl_cw.bytes    = is_final ? chk_hdr.byte_count : payload;
    cpl_cw.first    = 1'b1;
    cpl_cw.last     = chk_last;
    cpl_cw.poisoned = chk_hdr.poisoned;
    if (chk_head) begin
      if (verdict == VERDICT_ACCEPT) begin
        cpl_cw_valid = 1'b1;
      end else if (verdict == VERDICT_END) begin
        cpl_cw_valid    = 1'b1;
        cpl_cw.kind     = CW_END;
        cpl_cw.host_off = '0;
        cpl_cw.bytes    = remaining;
        cpl_cw.last     = 1'b1;
        cpl_cw.poisoned = 1'b0;
        cpl_cw.err      = status_ur ? ERR_UR : ERR_CA;
      end
    end else if (chk_valid && pkt_open) begin
      cpl_cw_valid = 1'b1;
      cpl_cw       = pkt_item;
      cpl_cw.first = 1'b0;
      cpl_cw.last  = chk_last;
    end
  end

  // Hold the item for the remaining beats of an accepted completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open <= 1'b0;
      pkt_item <= '0;
    end else if (chk_head) begin
      pkt_open <= (verdict == VERDICT_ACCEPT) && !chk_last;
      pkt_item <= cpl_cw;
    end else if (chk_valid && chk_last) begin
      pkt_open <= 1'b0;
    end
  end

  // Count the completion
  always_comb begin
    cpl_evt = '0;
    if (chk_head) begin
      case (verdict)
        VERDICT_UNEXPECTED: cpl_evt.cpl_unexpected = 1'b1;
        VERDICT_LATE:       cpl_evt.cpl_late = 1'b1;
        VERDICT_WRONG_REQ:  cpl_evt.cpl_wrong_req = 1'b1;
        VERDICT_MISSIZED:   cpl_evt.cpl_missized = 1'b1;
        VERDICT_END: begin
          cpl_evt.cpl_ur = status_ur;
          cpl_evt.cpl_ca = !status_ur;
        end
        default: begin
          cpl_evt.cpl_accepted = 1'b1;
          cpl_evt.cpl_poisoned = chk_hdr.poisoned;
        end
      endcase
    end
  end

  // Register the progress write and the one before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid     <= 1'b0;
      write_tag       <= '0;
      write_remaining <= '0;
      past_valid      <= 1'b0;
      past_remaining  <= '0;
    end else begin
      write_valid <= cpl_touch;
      if (cpl_touch) begin
        write_tag       <= chk_tag;
        write_remaining <= upd_remaining;
      end
      past_valid     <= write_valid;
      past_remaining <= write_remaining;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------

  // Timer events, function resets, releases and issues, ordered behind this cycle's completion.
  // Their writer items leave on their own port, in the same cycle as that completion's item.
  gfr_check_events #(
      .CFG(CFG)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (cpl_ready),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .tmo_valid        (tmo_valid),
      .tmo_ready        (tmo_ready),
      .tmo              (tmo),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .ev_tag           (ev_tag),
      .ev_active        (ev_active),
      .ev_quarantined   (ev_quarantined),
      .ev_received      (ev_received),
      .ev_doomed        (ev_doomed),
      .ev_quarantine    (ev_quarantine),
      .ev_free          (ev_free),
      .doom_valid       (doom_valid),
      .doom_func        (doom_func),
      .rel_valid        (rel_valid),
      .rel_tag          (rel_tag),
      .iss_valid        (iss_valid),
      .iss_tag          (iss_tag),
      .iss_func         (iss_func),
      .cpl_valid        (chk_head && chk_in_range),
      .cpl_tag          (chk_tag),
      .cpl_received     (cpl_received_next),
      .quar_end_event   (quar_end_event),
      .send_reset       (send_reset),
      .send_fence       (send_fence),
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
    event_cw.kind = send_fence ? CW_FENCE : CW_RESET;
    event_cw.slot = send_fence ? '0 : to_slot(send_slot);
    event_cw.func = to_func(send_func);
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
      cwe_valid   <= send_reset || send_fence;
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

  // Quarantine sweep of a function reset, not built yet
  assign sweep_busy = '0;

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

  a_progress_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_ACCEPT) && !is_final) |->
      (chk_hdr.byte_count > payload))
  else $error("gfr_cpl_check: non-final completion larger than its byte count");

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
      (!cwe_valid || (cwe.kind == CW_RESET) || (cwe.kind == CW_FENCE)) &&
      (!cw_valid || (cw.kind == CW_DATA) || (cw.kind == CW_END)))
  else $error("gfr_cpl_check: writer item on the wrong port");

  a_one_quar_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_quar_end && send_quar_end))
  else $error("gfr_cpl_check: two quarantine ends in one cycle");

  a_accept_needs_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_ACCEPT)) |-> (remaining != '0))
  else $error("gfr_cpl_check: accepted completion for a read with nothing left");
`endif

endmodule
