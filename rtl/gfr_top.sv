// Guardafui-ROB top level

module gfr_top
  import gfr_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_LARGE,
    parameter gfr_cfg_t CFG = build_cfg(BUILD),
    parameter type desc_t = gfr_desc_t,
    parameter type rd_req_t = gfr_rd_req_t,
    parameter type cpl_hdr_t = gfr_cpl_hdr_t,
    parameter type eg_user_t = gfr_eg_user_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned DATA_BYTES = CFG.data_bytes,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned AXIL_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Descriptors
    input  logic                s_desc_tvalid,
    output logic                s_desc_tready,
    input  desc_t               s_desc_tdata,
    output logic                desc_ret_valid,
    output logic  [TDEST_W-1:0] desc_ret_stream,

    // Read requests
    output logic                      rd_req_valid,
    input  logic                      rd_req_ready,
    output rd_req_t                   rd_req,
    input  logic    [NP_CREDIT_W-1:0] np_credit_limit,

    // Completions
    input  logic                     cpl_valid,
    output logic                     cpl_ready,
    input  cpl_hdr_t                 cpl_hdr,
    input  logic     [DATA_BITS-1:0] cpl_data,
    input  logic                     cpl_last,

    // Output streams
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic     [ DATA_BITS-1:0] m_axis_tdata,
    output logic     [DATA_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic     [   TDEST_W-1:0] m_axis_tdest,
    output eg_user_t                  m_axis_tuser,

    // Consumer credits
    input logic                    credit_valid,
    input logic [     TDEST_W-1:0] credit_stream,
    input logic [CREDIT_RET_W-1:0] credit_count,

    // Control
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Interrupts
    output logic [FUNCS-1:0] irq_func,
    output logic             irq_global
);

  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = cfg_lanes(CFG);
  localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG));
  localparam int unsigned BANK_W = $clog2(BANKS);

  // Reset
  logic rst_sync_n;

  gfr_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Initialization
  logic intake_init_done;
  logic tag_init_done;
  logic alloc_init_done;
  logic check_init_done;
  logic sb_init_done;
  logic rel_init_done;
  logic eg_init_done;
  logic tmo_init_done;
  logic init_done;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= intake_init_done & tag_init_done & alloc_init_done & check_init_done &
                   sb_init_done & rel_init_done & eg_init_done & tmo_init_done;
    end
  end

  // Ignore credit returns until initialization ends
  logic credit_take;

  assign credit_take = credit_valid && init_done;

  // Live and shadow settings
  gfr_func_cfg_t   [        FUNCS-1:0]                  func_cfg;
  gfr_stream_cfg_t [      STREAMS-1:0]                  stream_cfg;
  gfr_func_cfg_t   [        FUNCS-1:0]                  sh_func_cfg;
  gfr_stream_cfg_t [      STREAMS-1:0]                  sh_stream_cfg;
  logic            [             15:0]                  tick_cycles;
  logic            [    TIMEOUT_W-1:0]                  quar_time_us;

  // Function reset and abort control
  logic            [        FUNCS-1:0]                  commit_req;
  logic            [        FUNCS-1:0]                  commit_pending;
  logic            [        FUNCS-1:0]                  reset_req;
  logic            [        FUNCS-1:0]                  reset_busy;
  logic            [        FUNCS-1:0]                  reset_done;
  logic            [        FUNCS-1:0]                  func_quiesce;
  logic            [        FUNCS-1:0]                  func_hold;
  logic            [        FUNCS-1:0]                  split_func_busy;
  logic            [        FUNCS-1:0]                  issue_func_busy;
  logic            [        FUNCS-1:0]                  eg_func_busy;
  logic            [        FUNCS-1:0]                  grant_func_queued;
  logic            [        FUNCS-1:0]                  out_func_busy;
  logic            [      STREAMS-1:0]                  halt_clear;
  logic            [      STREAMS-1:0]                  stream_halted;
  logic            [      STREAMS-1:0]                  stream_in_reset;
  logic                                                 reset_evt_valid;
  logic            [   MAX_FUNC_W-1:0]                  reset_evt_func;
  logic                                                 fence_done_valid;
  logic            [   MAX_FUNC_W-1:0]                  fence_done_func;
  logic                                                 func_free_valid;
  logic            [   MAX_FUNC_W-1:0]                  func_free_func;
  logic                                                 abort_valid;
  logic            [ MAX_STREAM_W-1:0]                  abort_stream;
  logic            [        FUNCS-1:0]                  sweep_busy;
  logic            [      STREAMS-1:0]                  stream_reads_left;
  logic            [      STREAMS-1:0]                  stream_closing;
  logic            [      STREAMS-1:0]                  stream_open;
  logic            [      STREAMS-1:0]                  split_stream_busy;
  logic                                                 ri_cancel_valid;
  gfr_reissue_t                                         ri_cancel;
  logic                                                 alloc_tag;
  logic                                                 rpt_hold;
  logic                                                 rpt_low;

  // Intake to splitter
  logic            [      STREAMS-1:0]                  q_nonempty;
  logic                                                 pop_valid;
  logic            [ MAX_STREAM_W-1:0]                  pop_stream;
  logic                                                 pop_rd_valid;
  logic            [ MAX_STREAM_W-1:0]                  pop_rd_stream;
  gfr_qdesc_t                                           pop_rd_desc;

  // Tag manager
  logic                                                 tag_avail;
  logic                                                 slot_avail;
  logic            [MAX_TAG_IDX_W-1:0]                  tag_head;
  logic            [   MAX_SLOT_W-1:0]                  slot_head;
  logic                                                 alloc_valid;
  logic            [   MAX_FUNC_W-1:0]                  alloc_func;
  logic                                                 realloc_avail;
  logic            [MAX_TAG_IDX_W-1:0]                  realloc_tag_head;
  logic                                                 realloc_valid;
  logic            [   MAX_FUNC_W-1:0]                  realloc_func;
  logic            [   MAX_SLOT_W-1:0]                  realloc_slot;
  logic                                                 tag_fetch;
  logic                                                 slot_fetch;
  logic            [MAX_TAG_IDX_W-1:0]                  alloc_tag_idx;
  logic            [   MAX_SLOT_W-1:0]                  alloc_slot_idx;
  logic                                                 blk_fetch;
  logic            [  MAX_BLOCK_W-1:0]                  blk_take_idx;
  logic                                                 accept_valid;
  logic            [MAX_TAG_IDX_W-1:0]                  accept_tag;
  logic            [    TIMEOUT_W-1:0]                  accept_timeout;
  logic            [        FUNCS-1:0][    QUOTA_W-1:0] func_tags_used;
  logic                                                 slot_free_valid;
  gfr_slot_free_t                                       slot_free;
  logic                                                 quar_valid;
  logic            [MAX_TAG_IDX_W-1:0]                  quar_tag;
  logic            [   MAX_FUNC_W-1:0]                  quar_func;
  logic                                                 quar_end_valid;
  logic            [MAX_TAG_IDX_W-1:0]                  quar_end_tag;
  logic                                                 tag_release_valid;
  logic            [MAX_TAG_IDX_W-1:0]                  tag_release_tag;

  // Block allocator
  logic                                                 blk_avail;
  logic            [  MAX_BLOCK_W-1:0]                  blk_head;
  logic                                                 blk_take;
  logic            [   MAX_FUNC_W-1:0]                  blk_take_func;
  logic                                                 charge_valid;
  logic            [   MAX_FUNC_W-1:0]                  charge_func;
  logic            [ MAX_STREAM_W-1:0]                  charge_stream;
  logic            [READ_BLOCKS_W-1:0]                  charge_count;
  logic            [        FUNCS-1:0][    QUOTA_W-1:0] func_blks_used;
  logic            [      STREAMS-1:0][    QUOTA_W-1:0] stream_blks_used;

  // Issue broadcast, one copy for each unit that takes it
  logic            [ ISSUE_COPIES-1:0]                  issue_valid;
  gfr_issue_t      [ ISSUE_COPIES-1:0]                  issue;

  // Reissue and timer wheel
  logic                                                 reissue_valid;
  gfr_reissue_t                                         reissue;
  logic                                                 tmo_valid;
  logic                                                 tmo_ready;
  gfr_tmo_evt_t                                         tmo;
  logic                                                 arm_valid;
  gfr_arm_t                                             arm;

  // Checker to writer
  logic                                                 cw_valid;
  gfr_cw_t                                              cw;
  logic            [    DATA_BITS-1:0]                  cw_data;
  logic                                                 cwe_valid;
  gfr_cw_t                                              cwe;
  logic                                                 early_valid;
  gfr_early_t                                           early;

  // Writer to buffer
  logic            [              1:0]                  bwr_valid;
  gfr_bank_wr_t    [              1:0]                  bwr;
  logic            [              1:0][  DATA_BITS-1:0] bwr_data;
  logic            [        BANKS-1:0]                  bwr_done;
  logic            [              1:0]                  bwr_next_valid;
  logic            [              1:0][     BANK_W-1:0] bwr_next_bank;

  // Egress to buffer
  logic            [        BANKS-1:0]                  brd_valid;
  logic            [        BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic            [        BANKS-1:0]                  brd_gnt;
  logic            [        BANKS-1:0]                  brd_busy;
  logic            [        BANKS-1:0]                  brd_rvalid;
  logic            [        BANKS-1:0][  DATA_BITS-1:0] brd_data;
  logic            [        BANKS-1:0][      LANES-1:0] brd_poison;

  // Scoreboard
  logic            [            1:0]                      rpt_valid;
  gfr_sb_rpt_t     [            1:0]                      rpt;
  logic            [            1:0]                      done_valid;
  gfr_done_t       [            1:0]                      done;

  // Release and egress
  logic                                                 grant_valid;
  logic                                                 grant_ready;
  gfr_grant_t                                           grant;
  logic                                                 eg_done_valid;
  gfr_eg_done_t                                         eg_done;
  logic            [      STREAMS-1:0][   CREDIT_W-1:0] stream_credits;

  // Events, captures and interrupt sources
  gfr_evt_t                                             intake_evt;
  gfr_evt_func_t                                        intake_evt_func;
  gfr_evt_t                                             split_evt;
  gfr_evt_func_t                                        split_evt_func;
  gfr_evt_t                                             check_evt;
  gfr_evt_func_t                                        check_evt_func;
  gfr_evt_t                                             rel_evt;
  gfr_evt_func_t                                        rel_evt_func;
  gfr_evt_t                                             eg_evt;
  gfr_evt_func_t                                        eg_evt_func;
  logic                                                 desc_cap_valid;
  gfr_capture_t                                         desc_cap;
  logic                                                 cpl_cap_valid;
  gfr_capture_t                                         cpl_cap;
  logic                                                 desc_irq_valid;
  logic            [   MAX_FUNC_W-1:0]                  desc_irq_func;
  logic                                                 req_id_reject_valid;
  logic            [   MAX_FUNC_W-1:0]                  req_id_reject_func;
  logic                                                 cnt_rd_req;
  logic            [  CNT_INDEX_W-1:0]                  cnt_rd_index;
  logic                                                 cnt_rd_ack;
  logic            [             31:0]                  cnt_rd_data;
  logic            [        FUNCS-1:0][      IRQ_W-1:0] irq_func_status;
  logic            [        FUNCS-1:0][      IRQ_W-1:0] irq_func_enable;
  logic            [        IRQ_W-1:0]                  irq_glb_status;
  logic            [        IRQ_W-1:0]                  irq_glb_enable;
  logic                                                 irq_func_w1c_valid;
  logic            [   MAX_FUNC_W-1:0]                  irq_func_w1c_func;
  logic            [        IRQ_W-1:0]                  irq_func_w1c_mask;
  logic                                                 irq_glb_w1c_valid;
  logic            [        IRQ_W-1:0]                  irq_glb_w1c_mask;
  logic                                                 guard_evt_valid;
  logic            [   MAX_FUNC_W-1:0]                  guard_evt_func;
  logic                                                 guard_cap_valid;
  gfr_pi_cap_t                                          guard_cap;

  // Descriptor intake
  gfr_desc_intake #(
      .CFG   (CFG),
      .desc_t(desc_t)
  ) u_desc_intake (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (intake_init_done),
      .all_init_done  (init_done),
      .s_desc_tvalid  (s_desc_tvalid),
      .s_desc_tready  (s_desc_tready),
      .s_desc_tdata   (s_desc_tdata),
      .func_cfg       (func_cfg),
      .stream_cfg     (stream_cfg),
      .stream_in_reset(stream_in_reset),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func),
      .q_nonempty     (q_nonempty),
      .pop_valid      (pop_valid),
      .pop_stream     (pop_stream),
      .pop_rd_valid   (pop_rd_valid),
      .pop_rd_stream  (pop_rd_stream),
      .pop_rd_desc    (pop_rd_desc),
      .desc_ret_valid (desc_ret_valid),
      .desc_ret_stream(desc_ret_stream),
      .evt            (intake_evt),
      .evt_func       (intake_evt_func),
      .cap_valid      (desc_cap_valid),
      .cap            (desc_cap)
  );

  // Request splitter
  gfr_req_splitter #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t)
  ) u_req_splitter (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .all_init_done    (init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .func_hold        (func_hold),
      .stream_halted    (stream_halted),
      .func_busy        (split_func_busy),
      .func_issue_busy  (issue_func_busy),
      .q_nonempty       (q_nonempty),
      .pop_valid        (pop_valid),
      .pop_stream       (pop_stream),
      .pop_rd_valid     (pop_rd_valid),
      .pop_rd_stream    (pop_rd_stream),
      .pop_rd_desc      (pop_rd_desc),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .tag_fetch        (tag_fetch),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_func       (alloc_func),
      .alloc_tag_idx    (alloc_tag_idx),
      .alloc_slot_idx   (alloc_slot_idx),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (realloc_valid),
      .realloc_func     (realloc_func),
      .realloc_slot     (realloc_slot),
      .func_tags_used   (func_tags_used),
      .blk_avail        (blk_avail),
      .blk_head         (blk_head),
      .blk_fetch        (blk_fetch),
      .blk_take         (blk_take),
      .blk_take_func    (blk_take_func),
      .blk_take_idx     (blk_take_idx),
      .charge_valid     (charge_valid),
      .charge_func      (charge_func),
      .charge_stream    (charge_stream),
      .charge_count     (charge_count),
      .func_blks_used   (func_blks_used),
      .stream_blks_used (stream_blks_used),
      .np_credit_limit  (np_credit_limit),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .accept_valid     (accept_valid),
      .accept_tag       (accept_tag),
      .accept_timeout   (accept_timeout),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .evt              (split_evt),
      .evt_func         (split_evt_func),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .split_stream_busy(split_stream_busy),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .alloc_tag        (alloc_tag)
  );

  // Tag and request-slot pools
  gfr_tag_mgr #(
      .CFG(CFG)
  ) u_tag_mgr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (tag_init_done),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .tag_fetch        (tag_fetch),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_func       (alloc_func),
      .alloc_tag_idx    (alloc_tag_idx),
      .alloc_slot_idx   (alloc_slot_idx),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (realloc_valid),
      .realloc_func     (realloc_func),
      .realloc_slot     (realloc_slot),
      .func_tags_used   (func_tags_used),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_func        (quar_func),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .alloc_tag        (alloc_tag)
  );

  // Block pool
  gfr_buf_alloc #(
      .CFG(CFG)
  ) u_buf_alloc (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done       (alloc_init_done),
      .stream_cfg      (stream_cfg),
      .blk_avail       (blk_avail),
      .blk_head        (blk_head),
      .blk_fetch       (blk_fetch),
      .blk_take        (blk_take),
      .blk_take_func   (blk_take_func),
      .blk_take_idx    (blk_take_idx),
      .charge_valid    (charge_valid),
      .charge_func     (charge_func),
      .charge_stream   (charge_stream),
      .charge_count    (charge_count),
      .func_blks_used  (func_blks_used),
      .stream_blks_used(stream_blks_used),
      .free_valid      (eg_done_valid),
      .free            (eg_done),
      .func_free_valid (func_free_valid),
      .func_free_func  (func_free_func)
  );

  // Completion checker
  gfr_cpl_check #(
      .CFG      (CFG),
      .cpl_hdr_t(cpl_hdr_t)
  ) u_cpl_check (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (check_init_done),
      .all_init_done    (init_done),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_data         (cpl_data),
      .cpl_last         (cpl_last),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .issue_valid      (issue_valid[ISSUE_TO_CHECK]),
      .issue            (issue[ISSUE_TO_CHECK]),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .tmo_valid        (tmo_valid),
      .tmo_ready        (tmo_ready),
      .tmo              (tmo),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .cw_valid         (cw_valid),
      .cw               (cw),
      .cw_data          (cw_data),
      .cwe_valid        (cwe_valid),
      .cwe              (cwe),
      .early_valid      (early_valid),
      .early            (early),
      .arm_valid        (arm_valid),
      .arm              (arm),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_func        (quar_func),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .abort_valid      (abort_valid),
      .abort_stream     (abort_stream),
      .evt              (check_evt),
      .evt_func         (check_evt_func),
      .cap_valid        (cpl_cap_valid),
      .cap              (cpl_cap),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .rpt_hold         (rpt_hold),
      .rpt_low          (rpt_low),
      .stream_halted    (stream_halted),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .sweep_busy       (sweep_busy)
  );

  // Buffer writer
  gfr_buf_writer #(
      .CFG(CFG)
  ) u_buf_writer (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .issue_valid     (issue_valid[ISSUE_TO_WRITER]),
      .issue           (issue[ISSUE_TO_WRITER]),
      .cw_valid        (cw_valid),
      .cw              (cw),
      .cw_data         (cw_data),
      .cwe_valid       (cwe_valid),
      .cwe             (cwe),
      .bwr_valid       (bwr_valid),
      .bwr             (bwr),
      .bwr_data        (bwr_data),
      .bwr_done        (bwr_done),
      .bwr_next_valid  (bwr_next_valid),
      .bwr_next_bank   (bwr_next_bank),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .fence_done_valid(fence_done_valid),
      .fence_done_func (fence_done_func),
      .rpt_hold        (rpt_hold),
      .rpt_low         (rpt_low)
  );

  // Banked buffer
  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .bwr_valid     (bwr_valid),
      .bwr           (bwr),
      .bwr_data      (bwr_data),
      .bwr_done      (bwr_done),
      .bwr_next_valid(bwr_next_valid),
      .bwr_next_bank (bwr_next_bank),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (brd_gnt),
      .brd_busy      (brd_busy),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison)
  );

  // Combining scoreboard
  gfr_scoreboard #(
      .CFG(CFG)
  ) u_scoreboard (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (sb_init_done),
      .issue_valid    (issue_valid[ISSUE_TO_SCOREBOARD]),
      .issue          (issue[ISSUE_TO_SCOREBOARD]),
      .rpt_valid      (rpt_valid),
      .rpt            (rpt),
      .done_valid     (done_valid),
      .done           (done),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func)
  );

  // Release sequencer
  gfr_release_seq #(
      .CFG(CFG)
  ) u_release_seq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_done        (rel_init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    (stream_halted),
      .issue_valid      (issue_valid[ISSUE_TO_RELEASE]),
      .issue            (issue[ISSUE_TO_RELEASE]),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       (done_valid),
      .done             (done),
      .credit_valid     (credit_take),
      .credit_stream    (credit_stream),
      .credit_count     (credit_count),
      .stream_credits   (stream_credits),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .grant_func_queued(grant_func_queued),
      .evt              (rel_evt),
      .evt_func         (rel_evt_func),
      .stream_open      (stream_open),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing)
  );

  // Egress packer
  gfr_egress #(
      .CFG      (CFG),
      .eg_user_t(eg_user_t)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (eg_init_done),
      .issue_valid    (issue_valid[ISSUE_TO_EGRESS]),
      .issue          (issue[ISSUE_TO_EGRESS]),
      .early_valid    (early_valid),
      .early          (early),
      .done_valid     (done_valid),
      .done           (done),
      .grant_valid    (grant_valid),
      .grant_ready    (grant_ready),
      .grant          (grant),
      .brd_valid      (brd_valid),
      .brd_addr       (brd_addr),
      .brd_gnt        (brd_gnt),
      .brd_busy       (brd_busy),
      .brd_rvalid     (brd_rvalid),
      .brd_data       (brd_data),
      .brd_poison     (brd_poison),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser),
      .eg_done_valid  (eg_done_valid),
      .eg_done        (eg_done),
      .func_busy      (eg_func_busy),
      .desc_irq_valid (desc_irq_valid),
      .desc_irq_func  (desc_irq_func),
      .evt            (eg_evt),
      .evt_func       (eg_evt_func),
      .guard_evt_valid(guard_evt_valid),
      .guard_evt_func (guard_evt_func),
      .guard_cap_valid(guard_cap_valid),
      .guard_cap      (guard_cap),
      .stream_open    (stream_open)
  );

  // Timer wheel
  gfr_timeout #(
      .CFG(CFG)
  ) u_timeout (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .init_done   (tmo_init_done),
      .tick_cycles (tick_cycles),
      .quar_time_us(quar_time_us),
      .issue_valid (issue_valid[ISSUE_TO_TIMEOUT]),
      .issue       (issue[ISSUE_TO_TIMEOUT]),
      .accept_valid  (accept_valid),
      .accept_tag    (accept_tag),
      .accept_timeout(accept_timeout),
      .arm_valid   (arm_valid),
      .arm         (arm),
      .tmo_valid   (tmo_valid),
      .tmo_ready   (tmo_ready),
      .tmo         (tmo)
  );

  // Count grants still queued for the egress as egress work of their function
  assign out_func_busy = eg_func_busy | grant_func_queued;

  // Live configuration and function reset
  gfr_reconfig #(
      .CFG(CFG)
  ) u_reconfig (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sh_func_cfg      (sh_func_cfg),
      .sh_stream_cfg    (sh_stream_cfg),
      .commit_req       (commit_req),
      .commit_pending   (commit_pending),
      .func_hold        (func_hold),
      .split_func_busy  (split_func_busy),
      .issue_func_busy  (issue_func_busy),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .reset_req        (reset_req),
      .reset_busy       (reset_busy),
      .reset_done       (reset_done),
      .func_quiesce     (func_quiesce),
      .stream_in_reset  (stream_in_reset),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .fence_done_valid (fence_done_valid),
      .fence_done_func  (fence_done_func),
      .eg_func_busy     (out_func_busy),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .abort_valid      (abort_valid),
      .abort_stream     (abort_stream),
      .halt_clear       (halt_clear),
      .stream_halted    (stream_halted),
      .sweep_busy       (sweep_busy),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing),
      .split_stream_busy(split_stream_busy),
      .stream_queued    (q_nonempty)
  );

  // Register file
  gfr_regs #(
      .CFG(CFG),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .init_done          (init_done),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .sh_func_cfg        (sh_func_cfg),
      .sh_stream_cfg      (sh_stream_cfg),
      .tick_cycles        (tick_cycles),
      .quar_time_us       (quar_time_us),
      .commit_req         (commit_req),
      .reset_req          (reset_req),
      .halt_clear         (halt_clear),
      .func_cfg           (func_cfg),
      .stream_cfg         (stream_cfg),
      .commit_pending     (commit_pending),
      .reset_busy         (reset_busy),
      .stream_halted      (stream_halted),
      .func_tags_used     (func_tags_used),
      .func_blks_used     (func_blks_used),
      .stream_blks_used   (stream_blks_used),
      .stream_credits     (stream_credits),
      .desc_cap_valid     (desc_cap_valid),
      .desc_cap           (desc_cap),
      .cpl_cap_valid      (cpl_cap_valid),
      .cpl_cap            (cpl_cap),
      .guard_cap_valid    (guard_cap_valid),
      .guard_cap          (guard_cap),
      .req_id_reject_valid(req_id_reject_valid),
      .req_id_reject_func (req_id_reject_func),
      .cnt_rd_req         (cnt_rd_req),
      .cnt_rd_index       (cnt_rd_index),
      .cnt_rd_ack         (cnt_rd_ack),
      .cnt_rd_data        (cnt_rd_data),
      .irq_func_status    (irq_func_status),
      .irq_func_enable    (irq_func_enable),
      .irq_glb_status     (irq_glb_status),
      .irq_glb_enable     (irq_glb_enable),
      .irq_func_w1c_valid (irq_func_w1c_valid),
      .irq_func_w1c_func  (irq_func_w1c_func),
      .irq_func_w1c_mask  (irq_func_w1c_mask),
      .irq_glb_w1c_valid  (irq_glb_w1c_valid),
      .irq_glb_w1c_mask   (irq_glb_w1c_mask)
  );

  // Statistics counters
  gfr_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .intake_evt     (intake_evt),
      .intake_evt_func(intake_evt_func),
      .split_evt      (split_evt),
      .split_evt_func (split_evt_func),
      .check_evt      (check_evt),
      .check_evt_func (check_evt_func),
      .rel_evt        (rel_evt),
      .rel_evt_func   (rel_evt_func),
      .eg_evt         (eg_evt),
      .eg_evt_func    (eg_evt_func),
      .guard_evt_valid(guard_evt_valid),
      .guard_evt_func (guard_evt_func),
      .cnt_rd_req     (cnt_rd_req),
      .cnt_rd_index   (cnt_rd_index),
      .cnt_rd_ack     (cnt_rd_ack),
      .cnt_rd_data    (cnt_rd_data)
  );

  // Interrupts
  gfr_irq #(
      .CFG(CFG)
  ) u_irq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .intake_evt         (intake_evt),
      .intake_evt_func    (intake_evt_func),
      .check_evt          (check_evt),
      .check_evt_func     (check_evt_func),
      .desc_irq_valid     (desc_irq_valid),
      .desc_irq_func      (desc_irq_func),
      .reset_done         (reset_done),
      .abort_valid        (abort_valid),
      .abort_stream       (abort_stream),
      .stream_cfg         (stream_cfg),
      .req_id_reject_valid(req_id_reject_valid),
      .req_id_reject_func (req_id_reject_func),
      .guard_evt_valid    (guard_evt_valid),
      .guard_evt_func     (guard_evt_func),
      .irq_func_status    (irq_func_status),
      .irq_func_enable    (irq_func_enable),
      .irq_glb_status     (irq_glb_status),
      .irq_glb_enable     (irq_glb_enable),
      .irq_func_w1c_valid (irq_func_w1c_valid),
      .irq_func_w1c_func  (irq_func_w1c_func),
      .irq_func_w1c_mask  (irq_func_w1c_mask),
      .irq_glb_w1c_valid  (irq_glb_w1c_valid),
      .irq_glb_w1c_mask   (irq_glb_w1c_mask),
      .irq_func           (irq_func),
      .irq_global         (irq_global)
  );

endmodule
