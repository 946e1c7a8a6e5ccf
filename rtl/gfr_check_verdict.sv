// Completion checker verdict

module gfr_check_verdict
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type cpl_hdr_t = gfr_cpl_hdr_t,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned TAG_W = clog2_min1(CFG.tags),
    localparam int unsigned SLOT_W = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    // Live settings
    input gfr_func_cfg_t [FUNCS-1:0] func_cfg,

    // Beat in the check stage
    input logic                 chk_head,
    input logic                 chk_valid,
    input logic                 chk_last,
    input logic                 chk_in_range,
    input logic     [TAG_W-1:0] chk_tag,
    input cpl_hdr_t             chk_hdr,
    input logic                 chk_fwd_write,
    input logic                 chk_fwd_past,

    // Issue-time fields and progress of the tag
    input logic [      SLOT_W-1:0] ctx_slot,
    input logic [      FUNC_W-1:0] ctx_func,
    input logic [  READ_LEN_W-1:0] ctx_length,
    input logic [LOWER_ADDR_W-1:0] ctx_addr_lo,
    input logic [  READ_LEN_W-1:0] progress_rdata,

    // Tag state
    input logic cur_free,
    input logic cur_active,
    input logic cur_quarantined,
    input logic cur_fresh,
    input logic cur_received,
    input logic cur_doomed,

    // A timer quarantine end in the event stage holds the quarantine end port
    input logic quar_end_event,

    // Outcome of the completion
    output logic           cpl_touch,
    output logic           cpl_received_next,
    output logic           cpl_finish,
    output logic           cpl_quar_end,
    output logic           cpl_cw_valid,
    output gfr_cw_t        cpl_cw,
    output gfr_evt_t       cpl_evt,
    output logic     [3:0] miss_cause,

    // Progress write
    output logic                  write_valid,
    output logic [     TAG_W-1:0] write_tag,
    output logic [READ_LEN_W-1:0] write_remaining
);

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

  // Progress
  logic     [  READ_LEN_W-1:0] prior_remaining;
  logic     [  READ_LEN_W-1:0] remaining;
  logic                        past_valid;
  logic     [  READ_LEN_W-1:0] past_remaining;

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
  logic                        late_counts;
  logic     [LOWER_ADDR_W-1:0] expect_lower;
  logic     [  READ_LEN_W-1:0] host_off;
  logic                        req_id_ok;

  // Verdict and writer item
  verdict_e                    verdict;
  logic     [  READ_LEN_W-1:0] upd_remaining;
  logic                        pkt_open;
  gfr_cw_t                     pkt_item;

  // The tag was matched in the input stage
  logic                        unused_tag;

  assign unused_tag = ^chk_hdr.tag;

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

  assign remaining = cur_fresh ? ctx_length : prior_remaining;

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
  assign expect_lower = ctx_addr_lo + ctx_length[LOWER_ADDR_W-1:0] -
                        chk_hdr.byte_count[LOWER_ADDR_W-1:0];
  assign host_off = READ_LEN_W'(ctx_addr_lo[BEAT_OFF_W-1:0]) + ctx_length - chk_hdr.byte_count;
  assign req_id_ok = (chk_hdr.req_id == func_cfg[ctx_func].req_id);

  // A late completion counts against its tag only when well formed. Its byte count is held to the
  // read's length, not to the bytes still expected, because a read's completions come in any order.
  assign late_counts = status_sc && req_id_ok && (chk_hdr.lower_addr == expect_lower) &&
                       (chk_hdr.byte_count <= ctx_length) && !too_long && has_data &&
                       (is_final || ends_aligned);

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
          cpl_touch = 1'b1;
          if (late_counts) begin
            upd_remaining = late_left;
            // A timer quarantine end in the event stage takes the quar_end port, so a tag whose
            // count runs out in that cycle stays quarantined until its own deadline. The end of
            // the count is found by compare, because a zero test of the difference put the
            // subtraction in front of every tag's quarantine bit.
            cpl_quar_end  = cur_quarantined && (remaining <= late_bytes) && !quar_end_event;
          end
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
    cpl_cw.slot     = MAX_SLOT_W'(ctx_slot);
    cpl_cw.func     = MAX_FUNC_W'(ctx_func);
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

`ifndef SYNTHESIS
  a_progress_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_ACCEPT) && !is_final) |->
      (chk_hdr.byte_count > payload))
  else $error("gfr_check_verdict: non-final completion larger than its byte count");

  a_accept_needs_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_ACCEPT)) |-> (remaining != '0))
  else $error("gfr_check_verdict: accepted completion for a read with nothing left");

  a_one_verdict_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && cpl_cw_valid) |-> ((verdict == VERDICT_ACCEPT) || (verdict == VERDICT_END)))
  else $error("gfr_check_verdict: writer item for a discarded completion");

  a_late_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_LATE)) |-> (!cpl_finish && !cpl_cw_valid))
  else $error("gfr_check_verdict: late completion changed the read");

  a_malformed_late_keeps_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_head && (verdict == VERDICT_LATE) && !late_counts) |->
      ((upd_remaining == remaining) && !cpl_quar_end))
  else $error("gfr_check_verdict: malformed late completion changed its tag's count");
`endif

endmodule
