// Guardafui-ROB sources, read with -F
gfr_pkg.sv
gfr_regs_pkg.sv
lib/gfr_fifo.sv
lib/gfr_rr_arb.sv
lib/gfr_rst_sync.sv
lib/gfr_ram_sp.sv
lib/gfr_ram_1r1w.sv
lib/gfr_ram_2r2w.sv
gfr_free_pool.sv
gfr_pick_tree.sv
gfr_bank.sv
gfr_split_prefetch.sv
gfr_split_reissue.sv
gfr_split_issue.sv
gfr_check_tags.sv
gfr_desc_intake.sv
gfr_split_cut.sv
gfr_split_room.sv
gfr_split_pick.sv
gfr_split_count.sv
gfr_req_splitter.sv
gfr_tag_mgr.sv
gfr_buf_alloc.sv
gfr_timeout.sv
gfr_check_events.sv
gfr_check_verdict.sv
gfr_cpl_check.sv
gfr_scoreboard.sv
gfr_buf_writer.sv
gfr_buffer.sv
gfr_release_list.sv
gfr_release_credits.sv
gfr_release_pick.sv
gfr_release_seq.sv
gfr_eg_guard.sv
gfr_egress_pack.sv
gfr_egress_intake.sv
gfr_egress.sv
gfr_regs_read.sv
gfr_regs.sv
gfr_stats.sv
gfr_irq.sv
gfr_reconfig.sv
gfr_top.sv
