// Property bindings

bind gfr_free_pool gfr_pool_props #(
    .ENTRIES    (ENTRIES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .IDX_W      (IDX_W),
    .COUNT_W    (COUNT_W)
) u_pool_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .release_mask(release_mask),
    .free_map    (free_map),
    .in_use      (in_use),
    .take_mask   (take_mask),
    .queue       (queue),
    .queued      (queued),
    .take0       (take0),
    .take1       (take1)
);

bind gfr_buf_alloc gfr_block_props #(
    .BLOCKS(BLOCKS),
    .FUNC_W(FUNC_W),
    .BLK_W (BLK_W)
) u_block_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .free_valid  (free_q_valid),
    .free_func   (free_func_idx),
    .free_nblocks(free_nblocks),
    .free_row    (free_row),
    .in_use      (in_use),
    .owned       (owned),
    .owner       (owner)
);

bind gfr_bank gfr_bank_props #(
    .MARK   (DEPTH - 1),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_bank_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .done       (done),
    .queue_count(queue_count),
    .fill_slot  (fill_slot)
);

bind gfr_top gfr_top_props #(
    .CFG(CFG)
) u_top_props (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .init_done      (init_done),
    .cpl_ready      (cpl_ready),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tkeep   (m_axis_tkeep),
    .blk_take       (blk_take),
    .blk_head       (blk_take_idx),
    .blk_take_func  (blk_take_func),
    .issue_valid    (issue_valid[gfr_pkg::ISSUE_TO_EGRESS]),
    .issue          (issue[gfr_pkg::ISSUE_TO_EGRESS]),
    .eg_done_valid  (eg_done_valid),
    .eg_done        (eg_done),
    .func_free_valid(func_free_valid),
    .func_free_func (func_free_func),
    .pool_release   (u_buf_alloc.release_mask)
);

bind gfr_release_seq gfr_release_props #(
    .STREAMS(STREAMS),
    .SLOTS  (SLOTS),
    .FUNCS  (FUNCS)
) u_release_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .stream_cfg     (stream_cfg),
    .func_quiesce   (func_quiesce),
    .issue_valid    (issue_valid),
    .issue          (issue),
    .early_valid    (early_valid),
    .early          (early),
    .done_valid     (done_valid),
    .done           (done),
    .credit_valid   (credit_valid),
    .credit_stream  (credit_stream),
    .credit_count   (credit_count),
    .stream_credits (stream_credits),
    .grant_valid    (grant_valid),
    .grant_ready    (grant_ready),
    .grant          (grant),
    .eg_done_valid  (eg_done_valid),
    .eg_done        (eg_done),
    .func_free_valid(func_free_valid),
    .func_free_func (func_free_func),
    .head_valid     (head_valid),
    .head_slot      (head_slot),
    .kill           (kill),
    .grant_fire     (grant_fire),
    .grant_new      (grant_new)
);

bind gfr_top gfr_tag_props #(
    .TAGS (CFG.tags),
    .FUNCS(CFG.funcs)
) u_tag_props (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .tags_in_use      (u_tag_mgr.tags_in_use),
    .pool_release     (u_tag_mgr.tag_release_mask),
    .slot_take_valid  (u_tag_mgr.alloc_valid),
    .slot_take        (u_tag_mgr.alloc_slot_at),
    .take_valid       (u_tag_mgr.take_tag),
    .take_tag         (u_tag_mgr.alloc_tag_at),
    .take_func        (u_tag_mgr.alloc_idx),
    .retake_valid     (u_tag_mgr.realloc_valid),
    .retake_tag       (u_tag_mgr.tag_head1),
    .retake_func      (u_tag_mgr.realloc_idx),
    .retake_slot      (u_tag_mgr.realloc_slot),
    .slot_free_valid  (u_tag_mgr.slot_free_valid),
    .slot_free_slot   (u_tag_mgr.free_slot),
    .slot_free_func   (u_tag_mgr.slot_free.func),
    .slot_free_tag    (u_tag_mgr.slot_free.free_tag),
    .slot_func        (u_tag_mgr.slot_func),
    .alloc_hit        (u_tag_mgr.alloc_hit),
    .alloc_func       (u_tag_mgr.alloc_idx_q),
    .mgr_release_valid(u_tag_mgr.tag_release_valid),
    .mgr_release_tag  (u_tag_mgr.tag_release_tag),
    .quar_valid       (u_tag_mgr.quar_valid),
    .quar_tag         (u_tag_mgr.quar_tag),
    .quar_end_valid   (u_tag_mgr.quar_end_valid),
    .quar_end_tag     (u_tag_mgr.quar_end_tag),
    .func_free_valid  (u_tag_mgr.func_free_valid),
    .func_free_func   (u_tag_mgr.func_free_func),
    .reset_start      (u_reconfig.reset_req & ~u_reconfig.reset_busy),
    .doom_valid       (u_cpl_check.u_tags.doom_valid),
    .doom_func        (u_cpl_check.u_tags.doom_func),
    .check_active     (u_cpl_check.u_tags.tag_active),
    .check_quarantined(u_cpl_check.u_tags.tag_quarantined),
    .check_received   (u_cpl_check.u_tags.tag_received),
    .check_doomed     (u_cpl_check.u_tags.doomed_now),
    .check_func       (u_cpl_check.u_tags.tag_func),
    .iss_valid        (u_cpl_check.u_tags.iss_valid),
    .iss_tag          (u_cpl_check.u_tags.iss_tag),
    .iss_func         (u_cpl_check.u_tags.iss_func),
    .iss_received     (u_cpl_check.u_tags.iss_received),
    .iss_doomed       (u_cpl_check.u_tags.iss_doom || u_cpl_check.u_tags.iss_reset_doom),
    .rel_valid        (u_cpl_check.u_tags.rel_valid),
    .rel_tag          (u_cpl_check.u_tags.rel_tag),
    .free_valid       (u_cpl_check.u_tags.free_valid),
    .free_func        (u_cpl_check.u_tags.free_func),
    .ev_quarantine    (u_cpl_check.u_tags.ev_quarantine),
    .ev_free          (u_cpl_check.u_tags.ev_free),
    .ev_tag           (u_cpl_check.u_tags.ev_tag),
    .cpl_received     (u_cpl_check.u_tags.cpl_touch && u_cpl_check.u_tags.cpl_received),
    .cpl_free         (u_cpl_check.u_tags.cpl_touch && u_cpl_check.u_tags.cpl_free),
    .chk_tag          (u_cpl_check.u_tags.chk_tag)
);

bind gfr_check_verdict gfr_space_props #(
    .DATA_BYTES(CFG.data_bytes)
) u_space_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .chk_head       (chk_head),
    .cur_active     (cur_active),
    .cur_fresh      (cur_fresh),
    .ctx_length     (ctx_length),
    .ctx_addr_lo    (ctx_addr_lo),
    .prior_remaining(prior_remaining),
    .remaining      (remaining),
    .cpl_touch      (cpl_touch),
    .upd_remaining  (upd_remaining),
    .cpl_cw_valid   (cpl_cw_valid),
    .cpl_cw         (cpl_cw)
);

// The top-level proof leaves the splitter's properties out, to keep within its time
`ifndef GFR_SPLIT_UNBOUND
bind gfr_req_splitter gfr_split_props #(
    .STREAMS    (STREAMS),
    .FUNCS      (FUNCS),
    .SLOTS      (CFG.tags),
    .DATA_BYTES (CFG.data_bytes),
    .BLOCK_BYTES(CFG.block_bytes),
    .MAX_MRRS   (CFG.max_mrrs)
) u_split_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .stream_cfg     (stream_cfg),
    .func_quiesce   (func_quiesce),
    .func_free_valid(func_free_valid),
    .func_free_func (func_free_func),
    .pop_rd_valid   (pop_rd_valid),
    .pop_rd_stream  (pop_rd_stream),
    .pop_rd_desc    (pop_rd_desc),
    .issue_valid    (issue_valid[gfr_pkg::ISSUE_TO_CHECK]),
    .issue          (issue[gfr_pkg::ISSUE_TO_CHECK]),
    .rd_req_addr    (u_issue.out_req.addr),
    .rd_req_length  (u_issue.out_req.length),
    .slot_free_valid(slot_free_valid),
    .slot_free_slot (slot_free.slot),
    .collect_valid  (u_issue.collect_valid),
    .collect_leave  (u_issue.collect_leave),
    .collect_dead   (u_issue.collect_dead),
    .collect_flush  (u_issue.collect_read.flush),
    .collect_taken  (u_issue.collect_taken),
    .collect_nblocks(u_issue.collect_read.nblocks),
    .collect_slot   (u_issue.collect_slot),
    .blk_take       (blk_take)
);
`endif

// Only the egress proof reads the egress properties, which keeps them out of the other proofs
`ifdef FORMAL
`ifdef GFR_EGRESS_UNIT
`define GFR_BIND_EGRESS
`endif
`else
`define GFR_BIND_EGRESS
`endif

`ifdef GFR_BIND_EGRESS
bind gfr_egress gfr_egress_props #(
    .CFG(CFG)
) u_egress_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue_valid),
    .issue        (issue),
    .done_valid   (done_valid),
    .done         (done),
    .grant_valid  (grant_valid),
    .grant_ready  (grant_ready),
    .grant        (grant),
    .brd_valid    (brd_valid),
    .brd_addr     (brd_addr),
    .brd_gnt      (brd_gnt),
    .brd_data     (brd_data),
    .brd_poison   (brd_poison),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tdest (m_axis_tdest),
    .m_axis_tuser (gfr_pkg::TUSER_W'(m_axis_tuser)),
    .eg_done_valid(eg_done_valid),
    .eg_done      (eg_done)
);
`endif

// The writer's byte properties read the banks' memory ports, and are proved on their own harness.
// The top-level proof binds them only for the writer's free rules.
`ifdef FORMAL
`ifdef GFR_WRITER_TOP
`define GFR_BIND_WRITER
`endif
`else
`define GFR_BIND_WRITER
`endif

`ifdef GFR_BIND_WRITER
bind gfr_top gfr_writer_props #(
    .CFG(CFG)
) u_writer_props (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .pick          (1'b1),
    .pick_seed     ('0),
    .issue_valid   (issue_valid[gfr_pkg::ISSUE_TO_WRITER]),
    .issue         (issue[gfr_pkg::ISSUE_TO_WRITER]),
    .cw_valid      (cw_valid),
    .cw            (cw),
    .cw_data       (cw_data),
    .cwe_valid     (cwe_valid),
    .cwe           (cwe),
    .bwr_valid     (bwr_valid),
    .bwr           (bwr),
    .bwr_data      (bwr_data),
    .end_valid     (eg_done_valid),
    .end_slot      (eg_done.slot[gfr_pkg::clog2_min1(CFG.tags)-1:0]),
    .func_end_valid(func_free_valid),
    .func_end_func (func_free_func[gfr_pkg::clog2_min1(CFG.funcs)-1:0])
);
`endif
