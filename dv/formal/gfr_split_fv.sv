// Request splitter proof harness

module gfr_split_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG      = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS  = CFG.streams,
    localparam int unsigned FUNCS    = CFG.funcs,
    localparam int unsigned SLOTS    = CFG.tags,
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W   = clog2_min1(FUNCS),
    localparam int unsigned SLOT_W   = clog2_min1(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Settings and function state
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    input logic            [  FUNCS-1:0] func_hold,
    input logic            [STREAMS-1:0] stream_halted,

    // Descriptor queues
    input logic       [STREAMS-1:0] q_nonempty,
    input gfr_qdesc_t               pop_rd_desc,

    // Pools
    input logic                                  tag_avail,
    input logic                                  slot_avail,
    input logic [MAX_TAG_IDX_W-1:0]              tag_head,
    input logic [   MAX_SLOT_W-1:0]              slot_head,
    input logic                                  realloc_avail,
    input logic [MAX_TAG_IDX_W-1:0]              realloc_tag_head,
    input logic [        FUNCS-1:0][QUOTA_W-1:0] func_tags_used,
    input logic                                  blk_avail,
    input logic [  MAX_BLOCK_W-1:0]              blk_head,
    input logic [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    input logic [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used,

    // Controller
    input logic [NP_CREDIT_W-1:0] np_credit_limit,
    input logic                   rd_req_ready,

    // Reissues and slot frees
    input logic                  reissue_valid,
    input logic [MAX_SLOT_W-1:0] reissue_slot,
    input logic                  slot_free_valid,
    input logic [MAX_SLOT_W-1:0] slot_free_slot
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

  // Splitter outputs
  logic                                  pop_valid;
  logic       [    MAX_STREAM_W-1:0]     pop_stream;
  logic                                  alloc_valid;
  logic       [    ISSUE_COPIES-1:0]     issue_copy_valid;
  gfr_issue_t [    ISSUE_COPIES-1:0]     issue_copy;
  logic                                  issue_valid;
  gfr_issue_t                            issue;
  logic                                  rd_req_valid;
  gfr_rd_req_t                           rd_req;
  gfr_reissue_t                          reissue;
  gfr_slot_free_t                        slot_free;

  // Watch the checker's copy of the issue
  assign issue_valid = issue_copy_valid[ISSUE_TO_CHECK];
  assign issue       = issue_copy[ISSUE_TO_CHECK];

  // Answer a pop two cycles later, as the intake does
  logic       [                   1:0] pop_pipe;
  logic       [1:0][MAX_STREAM_W-1:0] pop_pipe_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_pipe <= '0;
    end else begin
      pop_pipe <= {pop_pipe[0], pop_valid};
    end
  end

  always_ff @(posedge clk) begin
    pop_pipe_stream <= {pop_pipe_stream[0], pop_stream};
  end

  // Follow which slots hold a read, and whether it was reissued
  logic [SLOTS-1:0]                 slot_held;
  logic [SLOTS-1:0]                 slot_issued;
  logic [SLOTS-1:0]                 slot_sent;
  logic [SLOTS-1:0]                 slot_reissued;
  logic [SLOTS-1:0]                 slot_reissue_wait;
  logic [SLOTS-1:0][MAX_STREAM_W-1:0] slot_stream;
  logic [SLOTS-1:0][  MAX_FUNC_W-1:0] slot_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held         <= '0;
      slot_issued       <= '0;
      slot_sent         <= '0;
      slot_reissued     <= '0;
      slot_reissue_wait <= '0;
    end else begin
      if (slot_free_valid) begin
        slot_held[slot_free_slot[SLOT_W-1:0]]     <= 1'b0;
        slot_issued[slot_free_slot[SLOT_W-1:0]]   <= 1'b0;
        slot_sent[slot_free_slot[SLOT_W-1:0]]     <= 1'b0;
        slot_reissued[slot_free_slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (alloc_valid) begin
        slot_held[slot_head[SLOT_W-1:0]] <= 1'b1;
      end
      if (issue_valid && !issue.reissue) begin
        slot_sent[issue.slot[SLOT_W-1:0]] <= 1'b1;
      end
      if (issue_valid && !issue.reissue && issue.has_tag && !issue.flush) begin
        slot_issued[issue.slot[SLOT_W-1:0]] <= 1'b1;
      end
      if (issue_valid && issue.reissue) begin
        slot_reissue_wait[issue.slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (reissue_valid) begin
        slot_reissued[reissue_slot[SLOT_W-1:0]]     <= 1'b1;
        slot_reissue_wait[reissue_slot[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && !issue.reissue) begin
      slot_stream[issue.slot[SLOT_W-1:0]] <= issue.stream;
      slot_func[issue.slot[SLOT_W-1:0]]   <= issue.func;
    end
  end

  always_comb begin
    reissue       = '0;
    reissue.slot  = reissue_slot;
    reissue.stream = slot_stream[reissue_slot[SLOT_W-1:0]];
    reissue.func  = slot_func[reissue_slot[SLOT_W-1:0]];
    slot_free     = '0;
    slot_free.slot = slot_free_slot;
  end

  // Neighbour rules
  always_comb begin
    if (rst_n) begin
      // Legal descriptors and settings
      desc_length : assume ((pop_rd_desc.length != '0) &&
                            (32'(pop_rd_desc.length) <= DESC_LEN_MAX));
      desc_no_wrap : assume ({1'b0, pop_rd_desc.addr} + 65'(pop_rd_desc.length) <= {1'b1, 64'd0});
      for (int unsigned f = 0; f < FUNCS; f++) begin
        assume (32'(func_cfg[f].mrrs) <= $clog2(CFG.max_mrrs) - 7);
      end
      for (int unsigned s = 0; s < STREAMS; s++) begin
        assume (32'(stream_cfg[s].func) < FUNCS);
      end

      // Pools hand out only free slots
      if (slot_avail) begin
        slot_unheld : assume ((32'(slot_head) < SLOTS) && !slot_held[slot_head[SLOT_W-1:0]]);
      end
      if (reissue_valid) begin
        reissue_live : assume (slot_issued[reissue_slot[SLOT_W-1:0]] &&
                               !slot_reissued[reissue_slot[SLOT_W-1:0]] &&
                               (32'(reissue_slot) < SLOTS));
      end
      // A read ends, and frees its slot, only after it was issued and any reissue of it was sent
      if (slot_free_valid) begin
        free_held : assume ((32'(slot_free_slot) < SLOTS) && slot_held[slot_free_slot[SLOT_W-1:0]] &&
                            slot_sent[slot_free_slot[SLOT_W-1:0]] &&
                            !slot_reissue_wait[slot_free_slot[SLOT_W-1:0]] &&
                            !(reissue_valid && (reissue_slot == slot_free_slot)));
      end
    end
  end

  // Hold the stream to function map
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg_q;

  always_ff @(posedge clk) begin
    stream_cfg_q <= stream_cfg;
  end

  always_comb begin
    if (!first) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        assume (stream_cfg[s].func == stream_cfg_q[s].func);
      end
    end
  end

  gfr_req_splitter #(
      .CFG(CFG)
  ) u_splitter (
      .clk              (clk),
      .rst_n            (rst_n),
      .all_init_done    (1'b1),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     ('0),
      .func_hold        (func_hold),
      .stream_halted    (stream_halted),
      .func_busy        (),
      .func_issue_busy  (),
      .q_nonempty       (q_nonempty),
      .pop_valid        (pop_valid),
      .pop_stream       (pop_stream),
      .pop_rd_valid     (pop_pipe[1]),
      .pop_rd_stream    (pop_pipe_stream[1]),
      .pop_rd_desc      (pop_rd_desc),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .alloc_valid      (alloc_valid),
      .alloc_func       (),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (),
      .realloc_func     (),
      .realloc_slot     (),
      .func_tags_used   (func_tags_used),
      .blk_avail        (blk_avail),
      .blk_head         (blk_head),
      .blk_take         (),
      .blk_take_func    (),
      .charge_valid     (),
      .charge_func      (),
      .charge_stream    (),
      .charge_count     (),
      .func_blks_used   (func_blks_used),
      .stream_blks_used (stream_blks_used),
      .np_credit_limit  (np_credit_limit),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .issue_valid      (issue_copy_valid),
      .issue            (issue_copy),
      .evt              (),
      .evt_func         (),
      .func_free_valid  (1'b0),
      .func_free_func   ('0),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .split_stream_busy(),
      .ri_cancel_valid  (),
      .ri_cancel        (),
      .alloc_tag        ()
  );

  // Show how deep a descriptor of two reads is cut, as a failure of its negation
`ifdef GFR_REACH_CUT
  always_comb begin
    if (rst_n) begin
      reach_cut : assert (!(issue_valid && !issue.reissue && issue.desc_last && !issue.desc_first));
    end
  end
`endif

  // Show how deep a reissue is issued
`ifdef GFR_REACH_REISSUE
  always_comb begin
    if (rst_n) begin
      reach_reissue : assert (!(issue_valid && issue.reissue && !issue.flush));
    end
  end
`endif

endmodule
