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
    .TAGS      (CFG.tags),
    .DATA_BYTES(DATA_BYTES)
) u_top_props (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .init_done        (init_done),
    .cpl_ready        (cpl_ready),
    .check_active     (u_cpl_check.u_tags.tag_active),
    .check_quarantined(u_cpl_check.u_tags.tag_quarantined),
    .tags_in_use      (u_tag_mgr.u_tag_pool.in_use),
    .iss_valid        (u_cpl_check.iss_valid),
    .iss_tag          (9'(u_cpl_check.iss_tag)),
    .rel_valid        (u_cpl_check.u_tags.rel_valid),
    .rel_tag          (9'(u_cpl_check.u_tags.rel_tag)),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tlast     (m_axis_tlast),
    .m_axis_tkeep     (m_axis_tkeep)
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
    .head_done      (head_done),
    .kill           (kill),
    .grant_fire     (grant_fire),
    .grant_new      (grant_new)
);
