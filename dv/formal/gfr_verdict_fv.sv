// Completion verdict proof harness

module gfr_verdict_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG    = GFR_CFG_FORMAL,
    localparam int unsigned FUNCS  = CFG.funcs,
    localparam int unsigned TAG_W  = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    input gfr_func_cfg_t [FUNCS-1:0] func_cfg,

    // Completion beat and the read it names
    input logic                            chk_head,
    input logic                            chk_valid,
    input logic                            chk_last,
    input logic                            chk_in_range,
    input logic         [       TAG_W-1:0] chk_tag,
    input gfr_cpl_hdr_t                    chk_hdr,
    input logic                            chk_fwd_write,
    input logic                            chk_fwd_past,
    input logic         [       TAG_W-1:0] ctx_slot,
    input logic         [      FUNC_W-1:0] ctx_func,
    input logic         [  READ_LEN_W-1:0] ctx_length,
    input logic         [LOWER_ADDR_W-1:0] ctx_addr_lo,
    input logic         [  READ_LEN_W-1:0] progress_rdata,

    // Tag state
    input logic cur_free,
    input logic cur_active,
    input logic cur_quarantined,
    input logic cur_fresh,
    input logic cur_received,
    input logic cur_doomed,
    input logic quar_end_event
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

  // Keep the read length in the range that the splitter cuts, and the tag state as the table
  // shows it
  always_comb begin
    assume ((ctx_length != '0) && (32'(ctx_length) <= CFG.max_mrrs));
    assume (cur_free == (!cur_active && !cur_quarantined));
    assume (!(cur_active && cur_quarantined));
  end

  gfr_check_verdict #(
      .CFG(CFG)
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
      .ctx_slot         (ctx_slot),
      .ctx_func         (ctx_func),
      .ctx_length       (ctx_length),
      .ctx_addr_lo      (ctx_addr_lo),
      .progress_rdata   (progress_rdata),
      .cur_free         (cur_free),
      .cur_active       (cur_active),
      .cur_quarantined  (cur_quarantined),
      .cur_fresh        (cur_fresh),
      .cur_received     (cur_received),
      .cur_doomed       (cur_doomed),
      .quar_end_event   (quar_end_event),
      .cpl_touch        (),
      .cpl_received_next(),
      .cpl_finish       (),
      .cpl_quar_end     (),
      .cpl_cw_valid     (),
      .cpl_cw           (),
      .cpl_evt          (),
      .miss_cause       (),
      .write_valid      (),
      .write_tag        (),
      .write_remaining  ()
  );

endmodule
