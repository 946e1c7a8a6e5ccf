// Cover points bound into the units

import gfr_pkg::*;

// Completion verdicts
module gfr_cover_verdict #(
    parameter type cpl_hdr_t = gfr_cpl_hdr_t,
    parameter int unsigned READ_LEN = READ_LEN_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                chk_head,
    input logic                chk_in_range,
    input cpl_hdr_t            chk_hdr,
    input logic [READ_LEN-1:0] ctx_length,
    input logic                cur_free,
    input logic                cur_fresh,
    input logic                cur_quarantined,
    input logic                cpl_cw_valid,
    input logic                cpl_quar_end,
    input gfr_evt_t            cpl_evt,
    input logic [3:0]          miss_cause
);

  logic [BYTE_COUNT_W:0] need_dw;
  logic                  is_final;
  logic                  live;

  // Decode the header as the specification states it
  assign need_dw = ((BYTE_COUNT_W + 1)'(chk_hdr.byte_count) +
                    (BYTE_COUNT_W + 1)'(chk_hdr.lower_addr[1:0]) + (BYTE_COUNT_W + 1)'(3)) >> 2;
  assign is_final = ((BYTE_COUNT_W + 1)'(chk_hdr.length_dw) == need_dw);
  assign live = chk_head && chk_in_range && !cur_free && !cur_quarantined;

  // Corner cases
  c_final_before_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      live && cur_fresh && (chk_hdr.status == CPL_SC) && is_final &&
      (READ_LEN'(chk_hdr.byte_count) < ctx_length));
  c_poison_mid_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      live && cpl_cw_valid && chk_hdr.poisoned && !cur_fresh && !is_final);
  c_quar_end_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_quar_end);

  // Completion error kinds
  c_cpl_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_unexpected);
  c_cpl_wrong_req :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_wrong_req);
  c_cpl_late :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_late);
  c_cpl_ur :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_ur);
  c_cpl_ca :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_ca);
  c_cpl_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_evt.cpl_poisoned);
  c_cpl_byte_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_evt.cpl_missized && (miss_cause == CCAP_BYTE_COUNT));
  c_cpl_lower_addr :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_evt.cpl_missized && (miss_cause == CCAP_LOWER_ADDR));
  c_cpl_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_evt.cpl_missized && (miss_cause == CCAP_PAYLOAD));
  c_cpl_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_evt.cpl_missized && (miss_cause == CCAP_LENGTH));
  c_cpl_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_evt.cpl_missized && (miss_cause == CCAP_BOUNDARY));

endmodule

// Expiry, reissue, abort and quarantine in the checker
module gfr_cover_check #(
    parameter int unsigned STREAMS = 64,
    parameter int unsigned SLOTS   = 512,
    parameter int unsigned SLOT_W  = 9
) (
    input logic                              clk,
    input logic                              rst_n,
    input gfr_stream_cfg_t [STREAMS-1:0]     stream_cfg,
    input logic                              issue_valid,
    input gfr_issue_t                        issue,
    input logic                              reissue_valid,
    input logic                              abort_valid,
    input logic            [MAX_STREAM_W-1:0] abort_stream,
    input logic                              tmo_valid,
    input logic                              tmo_ready,
    input gfr_tmo_evt_t                      tmo,
    input logic                              verdict_head,
    input logic                              verdict_late,
    input logic                              verdict_finish,
    input logic            [SLOT_W-1:0]      verdict_slot
);

  logic [SLOTS-1:0] reissue_open;

  // Track slots whose reissued read has not finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_open <= '0;
    end else begin
      if (verdict_head && verdict_finish) begin
        reissue_open[verdict_slot] <= 1'b0;
      end
      if (issue_valid && issue.has_tag) begin
        reissue_open[SLOT_W'(issue.slot)] <= issue.reissue;
      end
    end
  end

  c_reissue :
  cover property (@(posedge clk) disable iff (!rst_n) reissue_valid);
  c_late_during_reissue :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_late && reissue_open[verdict_slot]);
  c_abort_policy :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && (stream_cfg[abort_stream].policy == POLICY_ABORT));
  c_abort_second_expiry :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && (stream_cfg[abort_stream].policy == POLICY_REISSUE));
  c_quar_end_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      tmo_valid && tmo_ready && (tmo.kind == TMO_QUAR_END));

endmodule

// Report queue of the writer
module gfr_cover_writer (
    input logic clk,
    input logic rst_n,
    input logic rpt_hold
);

  c_report_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_hold);

endmodule

// Cuts and quotas in the splitter
module gfr_cover_split #(
    parameter int unsigned FUNCS = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input gfr_func_cfg_t [FUNCS-1:0]             func_cfg,
    input logic          [FUNCS-1:0][QUOTA_W-1:0] func_tags_used,
    input logic          [FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    input logic                                  issue_valid,
    input gfr_issue_t                            issue
);

  logic [PAGE_BITS:0] read_end;
  logic               fresh_read;
  logic               below_mrrs;
  logic [FUNCS-1:0]   over_quota;

  assign read_end   = (PAGE_BITS + 1)'(issue.addr_lo) + (PAGE_BITS + 1)'(issue.length);
  assign fresh_read = issue_valid && issue.has_tag && !issue.reissue && !issue.flush;
  assign below_mrrs = issue.length < mrrs_bytes(func_cfg[issue.func].mrrs);

  // Compare each function's use with its quota
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      over_quota[f] = func_cfg[f].enable && ((func_tags_used[f] > func_cfg[f].tag_quota) ||
                                             (func_blks_used[f] > func_cfg[f].blk_quota));
    end
  end

  c_cut_mrrs :
  cover property (@(posedge clk) disable iff (!rst_n)
      fresh_read && !issue.desc_last && (read_end[PAGE_BITS-1:0] != '0));
  c_cut_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      fresh_read && !issue.desc_last && (read_end[PAGE_BITS-1:0] == '0) && below_mrrs);
  c_read_1byte_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      fresh_read && (issue.length == READ_LEN_W'(1)) && (issue.addr_lo == '1));
  c_quota_below_use :
  cover property (@(posedge clk) disable iff (!rst_n) over_quota != '0);

endmodule

// Non-posted credit at the request port
module gfr_cover_issue #(
    parameter int unsigned COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               np_ok,
    input logic [COUNT_W-1:0] cut_count
);

  logic np_seen;

  // Ignore the start, when no credit has been granted yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_seen <= 1'b0;
    end else if (np_ok) begin
      np_seen <= 1'b1;
    end
  end

  c_np_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) np_seen && !np_ok && (cut_count != '0));

endmodule

// Bank write queue
module gfr_cover_bank #(
    parameter int unsigned MARK    = 2,
    parameter int unsigned COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [COUNT_W-1:0] queue_count
);

  c_bank_queue_mark :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= COUNT_W'(MARK));

endmodule

// Commits and function resets
module gfr_cover_reconfig #(
    parameter int unsigned FUNCS = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic [FUNCS-1:0] commit_pending,
    input logic [FUNCS-1:0] split_func_busy
);

  c_commit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) (commit_pending & split_func_busy) != '0);

endmodule

// Guard check outcomes, with a failure in every group of eight lanes
module gfr_cover_guard #(
    parameter int unsigned GROUPS  = 16,
    parameter int unsigned GROUP_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               beat_valid,
    input logic               check,
    input logic               pi_here,
    input logic [GROUP_W-1:0] pi_group,
    input logic               marked,
    input logic               escape,
    input logic               failed
);

  logic pi_beat;
  logic [15:0] fail_group;

  assign pi_beat = beat_valid && check && pi_here;

  always_comb begin
    fail_group = '0;
    for (int g = 0; g < GROUPS; g++) begin
      fail_group[g] = failed && (pi_group == GROUP_W'(g));
    end
  end

  c_guard_escape :
  cover property (@(posedge clk) disable iff (!rst_n) pi_beat && escape && !marked);
  c_guard_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) pi_beat && marked);
  c_guard_fail_group0 :
  cover property (@(posedge clk) disable iff (!rst_n) fail_group[0]);
  c_guard_fail_group1 :
  cover property (@(posedge clk) disable iff (!rst_n) fail_group[1]);
  c_guard_fail_group2 :
  cover property (@(posedge clk) disable iff (!rst_n) fail_group[2]);
  c_guard_fail_group3 :
  cover property (@(posedge clk) disable iff (!rst_n) fail_group[3]);

  // Groups that only the large build has
  if (GROUPS > 4) begin : g_wide
    c_guard_fail_group4 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[4]);
    c_guard_fail_group5 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[5]);
    c_guard_fail_group6 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[6]);
    c_guard_fail_group7 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[7]);
    c_guard_fail_group8 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[8]);
    c_guard_fail_group9 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[9]);
    c_guard_fail_group10 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[10]);
    c_guard_fail_group11 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[11]);
    c_guard_fail_group12 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[12]);
    c_guard_fail_group13 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[13]);
    c_guard_fail_group14 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[14]);
    c_guard_fail_group15 :
    cover property (@(posedge clk) disable iff (!rst_n) fail_group[15]);
  end

endmodule

// Output codes, credit and resets across the units
module gfr_cover_top #(
    parameter int unsigned STREAMS = 64,
    parameter int unsigned FUNCS   = 16,
    parameter type eg_user_t = gfr_eg_user_t
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input eg_user_t                             m_axis_tuser,
    input gfr_stream_cfg_t [STREAMS-1:0]        stream_cfg,
    input logic            [STREAMS-1:0]        stream_open,
    input logic            [STREAMS-1:0]        stream_reads_left,
    input logic            [STREAMS-1:0][CREDIT_W-1:0] stream_credits,
    input logic            [FUNCS-1:0]          reset_req,
    input logic            [FUNCS-1:0]          reset_busy
);

  logic             beat;
  logic [FUNCS-1:0] func_open;
  logic [STREAMS-1:0] starved;

  assign beat = m_axis_tvalid && m_axis_tready;

  // Find functions with a stream part way through a descriptor, and starved streams
  always_comb begin
    func_open = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_open[s] && (int'(stream_cfg[s].func) < FUNCS)) begin
        func_open[stream_cfg[s].func] = 1'b1;
      end
      starved[s] = stream_reads_left[s] && (stream_credits[s] == '0);
    end
  end

  c_tuser_none :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_NONE));
  c_tuser_poison :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_POISON));
  c_tuser_ur :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_UR));
  c_tuser_ca :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_CA));
  c_tuser_abort :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_ABORT));
  c_tuser_reset :
  cover property (@(posedge clk) disable iff (!rst_n) beat && (m_axis_tuser.err == ERR_RESET));
  c_guard_set :
  cover property (@(posedge clk) disable iff (!rst_n) beat && m_axis_tuser.guard);
  c_guard_with_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser.guard && (m_axis_tuser.err != ERR_NONE));
  c_reset_mid_desc :
  cover property (@(posedge clk) disable iff (!rst_n) (reset_req & ~reset_busy & func_open) != '0);
  c_credit_starved :
  cover property (@(posedge clk) disable iff (!rst_n) starved != '0);

endmodule

// Bind into the units
bind gfr_check_verdict gfr_cover_verdict #(
    .cpl_hdr_t(cpl_hdr_t)
) u_cover_verdict (
    .clk            (clk),
    .rst_n          (rst_n),
    .chk_head       (chk_head),
    .chk_in_range   (chk_in_range),
    .chk_hdr        (chk_hdr),
    .ctx_length     (ctx_length),
    .cur_free       (cur_free),
    .cur_fresh      (cur_fresh),
    .cur_quarantined(cur_quarantined),
    .cpl_cw_valid   (cpl_cw_valid),
    .cpl_quar_end   (cpl_quar_end),
    .cpl_evt        (cpl_evt),
    .miss_cause     (miss_cause)
);

bind gfr_cpl_check gfr_cover_check #(
    .STREAMS(STREAMS),
    .SLOTS  (CFG.tags),
    .SLOT_W (SLOT_W)
) u_cover_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .stream_cfg    (stream_cfg),
    .issue_valid   (issue_valid),
    .issue         (issue),
    .reissue_valid (reissue_valid),
    .abort_valid   (abort_valid),
    .abort_stream  (abort_stream),
    .tmo_valid     (tmo_valid),
    .tmo_ready     (tmo_ready),
    .tmo           (tmo),
    .verdict_head  (u_verdict.chk_head),
    .verdict_late  (u_verdict.cpl_evt.cpl_late),
    .verdict_finish(u_verdict.cpl_finish),
    .verdict_slot  (u_verdict.ctx_slot)
);

bind gfr_buf_writer gfr_cover_writer u_cover_writer (
    .clk     (clk),
    .rst_n   (rst_n),
    .rpt_hold(rpt_hold)
);

bind gfr_req_splitter gfr_cover_split #(
    .FUNCS(FUNCS)
) u_cover_split (
    .clk           (clk),
    .rst_n         (rst_n),
    .func_cfg      (func_cfg),
    .func_tags_used(func_tags_used),
    .func_blks_used(func_blks_used),
    .issue_valid   (own_issue_valid),
    .issue         (own_issue)
);

bind gfr_split_issue gfr_cover_issue #(
    .COUNT_W($bits(cut_count))
) u_cover_issue (
    .clk      (clk),
    .rst_n    (rst_n),
    .np_ok    (np_ok),
    .cut_count(cut_count)
);

bind gfr_bank gfr_cover_bank #(
    .MARK   (DEPTH - 1),
    .COUNT_W($bits(queue_count))
) u_cover_bank (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_count(queue_count)
);

bind gfr_reconfig gfr_cover_reconfig #(
    .FUNCS(FUNCS)
) u_cover_reconfig (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_pending (commit_pending),
    .split_func_busy(split_func_busy)
);

bind gfr_eg_guard gfr_cover_guard #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_cover_guard (
    .clk       (clk),
    .rst_n     (rst_n),
    .beat_valid(beat_valid),
    .check     (beat_pi.check),
    .pi_here   (pi_here),
    .pi_group  (pi_group),
    .marked    (head_marked),
    .escape    (escape),
    .failed    (verdict.test && (verdict.syndrome != '0))
);

bind gfr_top gfr_cover_top #(
    .STREAMS  (STREAMS),
    .FUNCS    (FUNCS),
    .eg_user_t(eg_user_t)
) u_cover_top (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tuser     (m_axis_tuser),
    .stream_cfg       (stream_cfg),
    .stream_open      (stream_open),
    .stream_reads_left(stream_reads_left),
    .stream_credits   (stream_credits),
    .reset_req        (reset_req),
    .reset_busy       (reset_busy)
);
