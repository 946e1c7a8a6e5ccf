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
    input logic [MAX_SLOT_W-1:0] slot_free_slot,

    // Stream and descriptor store entry that the induction follows
    input logic [STREAM_W-1:0] inv_stream,
    input logic [         1:0] inv_entry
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
  logic                                  slot_fetch;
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
      if (slot_fetch) begin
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
      .tag_fetch        (),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_func       (),
      .alloc_tag_idx    (),
      .alloc_slot_idx   (),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (),
      .realloc_func     (),
      .realloc_slot     (),
      .func_tags_used   (func_tags_used),
      .blk_avail        (blk_avail),
      .blk_head         (blk_head),
      .blk_fetch        (),
      .blk_take         (),
      .blk_take_func    (),
      .blk_take_idx     (),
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

  // Invariants of the splitter's state for the induction
`ifdef GFR_SPLIT_INDUCT
  localparam int unsigned DB_W = $clog2(CFG.data_bytes);
  localparam int unsigned BPB_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BLOCK_W = $clog2(CFG.block_bytes);
  localparam int unsigned MAX_MRRS = CFG.max_mrrs;
  localparam int unsigned MRRS_CODE_TOP = $clog2(CFG.max_mrrs) - 7;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned CUT_SLOTS = 8;
  localparam int unsigned READY_SLOTS = 2;

  typedef logic [PAGE_BITS-1:0] page_t;

  // Count the beats and blocks that a span of bytes from lane zero touches
  function automatic int unsigned beats_of(input int unsigned span);
    return (span + CFG.data_bytes - 1) >> DB_W;
  endfunction

  function automatic int unsigned blocks_of(input int unsigned span);
    return (span + CFG.block_bytes - 1) >> BLOCK_W;
  endfunction

  // A read lies inside one window of the largest MRRS and is 1 byte or longer
  function automatic logic read_bounded(input page_t start, input logic [READ_LEN_W-1:0] length);
    return (length != '0) && (32'(start[$clog2(MAX_MRRS)-1:0]) + 32'(length) <= MAX_MRRS);
  endfunction

  // A read's block count covers its bytes from the lane of its start
  function automatic logic read_blocks(input page_t start, input logic [READ_LEN_W-1:0] length,
                                       input logic [READ_BLOCKS_W-1:0] nblocks);
    return 32'(nblocks) == blocks_of(32'(start[DB_W-1:0]) + 32'(length));
  endfunction

  // A read as cut with an MRRS code: inside one window of that MRRS, ending on its edge unless it
  // is the last read of its descriptor
  function automatic logic read_cut(input page_t start, input logic [READ_LEN_W-1:0] length,
                                    input logic [MRRS_CODE_W-1:0] code, input logic last,
                                    input logic [DESC_LEN_W-1:0] after);
    page_t window;
    page_t offset;
    page_t ends;
    window = PAGE_BITS'(mrrs_bytes(code));
    offset = start & (window - PAGE_BITS'(1));
    ends = (start + PAGE_BITS'(length)) & (window - PAGE_BITS'(1));
    return (32'(code) <= MRRS_CODE_TOP) && (length != '0) &&
        (32'(offset) + 32'(length) <= 32'(window)) && (last == (after == '0)) &&
        (last || (ends == '0));
  endfunction

  // A queued or collected read, from its cut on
  function automatic logic queued_ok(input page_t start, input logic [READ_LEN_W-1:0] length,
                                     input logic [HOST_BEATS_W-1:0] host_beats,
                                     input logic [READ_BLOCKS_W-1:0] nblocks, input logic flush);
    return read_bounded(start, length) &&
        (32'(host_beats) == beats_of(32'(start[DB_W-1:0]) + 32'(length))) &&
        (flush ? (nblocks == '0) : read_blocks(start, length, nblocks));
  endfunction

  // Descriptor store word of a stream's entry
  // Where the front is proved, only the followed entry is checked, so its word is read once.
  function automatic gfr_qdesc_t stored(input logic [STREAM_W-1:0] stream,
                                        input logic [1:0] entry);
`ifdef GFR_SPLIT_PROVE_FRONT
    return gfr_qdesc_t'(u_splitter.u_cut.u_desc_ram.g_flops.words[{inv_stream, inv_entry}]);
`else
    return gfr_qdesc_t'(u_splitter.u_cut.u_desc_ram.g_flops.words[{stream, entry}]);
`endif
  endfunction

  // Start of the read that an entry's fields describe, from the bytes left after it
  function automatic page_t start_of(input gfr_qdesc_t desc, input logic [DESC_LEN_W-1:0] rest);
    return desc.addr[PAGE_BITS-1:0] + PAGE_BITS'(desc.length - rest);
  endfunction

  // Follow one descriptor store entry of one stream, chosen freely and held, where the front is
  // proved, and every entry where it is assumed
  logic [STREAM_W-1:0] inv_stream_q;
  logic [         1:0] inv_entry_q;

  always_ff @(posedge clk) begin
    inv_stream_q <= inv_stream;
    inv_entry_q  <= inv_entry;
  end

  always_comb begin
    if (!first) begin
      assume ((inv_stream == inv_stream_q) && (inv_entry == inv_entry_q));
    end
  end

  function automatic logic followed(input logic [STREAM_W-1:0] stream, input logic [1:0] entry);
`ifdef GFR_SPLIT_PROVE_FRONT
    return (stream == inv_stream) && (entry == inv_entry);
`else
    return 1'b1;
`endif
  endfunction

  logic inv_steps;
  logic inv_order;
  logic inv_spots;
  logic inv_loads;
  logic inv_pick;
  logic inv_cut;
  logic inv_recut;
  logic inv_queues;
  logic inv_collect;
  logic inv_ready;
  logic inv_copy;
  logic inv_out;

  always_comb begin
    inv_steps  = 1'b1;
    inv_order  = 1'b1;
    inv_spots  = 1'b1;
    inv_loads  = 1'b1;
    inv_pick   = 1'b1;
    inv_cut    = 1'b1;
    inv_recut  = 1'b1;
    inv_queues = 1'b1;
    inv_collect = 1'b1;
    inv_ready = 1'b1;
    inv_copy = 1'b1;
    inv_out = 1'b1;

    // Step of the current descriptor, finished one cycle after its pick
    if (u_splitter.step_valid) begin
      inv_steps &= (u_splitter.step_gnt != '0) && ((u_splitter.step_gnt & (u_splitter.step_gnt - STREAMS'(1))) == '0);
      inv_steps &= !(u_splitter.p1_valid && |(u_splitter.p1_gnt & u_splitter.step_gnt));
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (u_splitter.step_valid && u_splitter.step_gnt[s]) begin
        inv_steps &= u_splitter.st_count[s] != '0;
        inv_steps &= !u_splitter.st_recut[s];
        inv_steps &= u_splitter.step_after == u_splitter.st_next[s][0].after;
        inv_steps &= u_splitter.step_mrrs_bytes == mrrs_bytes(u_splitter.st_next[s][0].mrrs);
        inv_steps &= u_splitter.step_full ==
            (u_splitter.step_after >= DESC_LEN_W'(u_splitter.step_mrrs_bytes));
      end
    end

    // Descriptors held per stream, each with its next read cut ahead
    for (int s = 0; s < STREAMS; s++) begin
      logic [1:0] base;
      logic       fin_here;
      logic       load_here;
      logic [2:0] loading;
      fin_here = u_splitter.u_cut.fin_valid && !u_splitter.u_cut.fin_recut &&
          (u_splitter.u_cut.fin_stream == STREAM_W'(s));
      load_here = u_splitter.u_cut.load_valid && (u_splitter.u_cut.load_stream == STREAM_W'(s));
      loading = 3'(fin_here) + 3'(load_here) +
          3'(pop_pipe[0] && (pop_pipe_stream[0][STREAM_W-1:0] == STREAM_W'(s))) +
          3'(pop_pipe[1] && (pop_pipe_stream[1][STREAM_W-1:0] == STREAM_W'(s)));
      inv_order &= 3'(u_splitter.st_loading[s]) == loading;
      inv_order &= u_splitter.u_cut.fin_take_sel[s] == fin_here;
      inv_order &= u_splitter.u_cut.fin_recut_sel[s] == (u_splitter.u_cut.fin_valid &&
          u_splitter.u_cut.fin_recut && (u_splitter.u_cut.fin_stream == STREAM_W'(s)));
      inv_order &= 32'(u_splitter.st_count[s]) + 32'(u_splitter.st_loading[s]) <= 3;
      base = u_splitter.u_cut.load_entry[s] - 2'(u_splitter.st_count[s]) - 2'(fin_here);
      if (fin_here) begin
        inv_order &= u_splitter.u_cut.fin_entry == base + 2'(u_splitter.st_count[s]);
      end
      for (int i = 0; i < 3; i++) begin
        if (i < 32'(u_splitter.st_count[s])) begin
          logic                  spot_ok;
          logic [DESC_LEN_W-1:0] len;
          logic [DESC_LEN_W-1:0] after;
          gfr_qdesc_t            desc;
          page_t                 start;
          inv_order &= u_splitter.st_next[s][i].entry == base + 2'(i);
          desc = stored(STREAM_W'(s), u_splitter.st_next[s][i].entry);
          len = DESC_LEN_W'(u_splitter.st_next[s][i].len);
          after = u_splitter.st_next[s][i].after;
          if ((i == 0) && u_splitter.step_valid && u_splitter.step_gnt[s]) begin
            len = DESC_LEN_W'(u_splitter.step_len);
            after = u_splitter.step_rest;
          end
          start = start_of(desc, after + len);
          spot_ok = 1'b1;
          spot_ok &= 32'(after) + 32'(len) <= 32'(desc.length);
          spot_ok &= read_cut(start, READ_LEN_W'(len), u_splitter.st_next[s][i].mrrs,
                                u_splitter.st_next[s][i].last, after);
          spot_ok &= len < DESC_LEN_W'(1 << READ_LEN_W);
          spot_ok &= read_blocks(start, READ_LEN_W'(len), u_splitter.st_next[s][i].nblocks);
          inv_spots &= spot_ok || !followed(STREAM_W'(s), u_splitter.st_next[s][i].entry);
        end
      end
    end

    // Descriptor on its way into the store, and its first cut
    if (u_splitter.u_cut.load_valid &&
        followed(u_splitter.u_cut.load_stream,
                 u_splitter.u_cut.load_entry[u_splitter.u_cut.load_stream])) begin
      inv_loads &= (u_splitter.u_cut.load_desc.length != '0) &&
          (32'(u_splitter.u_cut.load_desc.length) <= DESC_LEN_MAX);
      inv_loads &= 32'(u_splitter.u_cut.load_mrrs) <= MRRS_CODE_TOP;
    end
    if (u_splitter.u_cut.fin_valid &&
        followed(u_splitter.u_cut.fin_stream, u_splitter.u_cut.fin_entry)) begin
      gfr_qdesc_t desc;
      page_t      start;
      desc = stored(u_splitter.u_cut.fin_stream, u_splitter.u_cut.fin_entry);
      start = start_of(desc, u_splitter.u_cut.fin_rem);
      inv_loads &= u_splitter.u_cut.fin_low == start[DB_W-1:0];
      inv_loads &= u_splitter.u_cut.fin_rem >= DESC_LEN_W'(u_splitter.u_cut.fin_len);
      inv_loads &= u_splitter.u_cut.fin_rem <= desc.length;
      inv_loads &= read_cut(start, u_splitter.u_cut.fin_len, u_splitter.u_cut.fin_mrrs,
                            u_splitter.u_cut.fin_last, u_splitter.u_cut.fin_after);
    end

    // Picked stream
    if (u_splitter.p1_valid) begin
      logic [STREAM_W-1:0] s;
      s = u_splitter.p1_stream;
      inv_pick &= u_splitter.p1_gnt == (STREAMS'(1) << s);
      if (u_splitter.read_go || u_splitter.recut_go) begin
        inv_pick &= u_splitter.st_count[s] != '0;
        inv_pick &= !u_splitter.st_recut[s];
        inv_pick &= !(u_splitter.step_valid && u_splitter.step_gnt[s]);
      end
      if (u_splitter.p1_pop) begin
        inv_pick &= (32'(u_splitter.st_count[s]) + 32'(u_splitter.st_loading[s]) < 3) ||
            (u_splitter.read_go && (u_splitter.st_count[s] != '0) && u_splitter.st_next[s][0].last);
      end
    end

    // Cut stages of a read
    if (u_splitter.u_cut.p2_valid) begin
      page_t start;
      start = start_of(u_splitter.u_cut.stored_desc,
                       u_splitter.u_cut.p2_after + DESC_LEN_W'(u_splitter.u_cut.p2_len));
      inv_cut &= read_bounded(start, u_splitter.u_cut.p2_len);
      inv_cut &= read_blocks(start, u_splitter.u_cut.p2_len, u_splitter.u_cut.p2_nblocks);
    end
    if (u_splitter.u_cut.p3_valid) begin
      page_t start;
      start = u_splitter.u_cut.p3_addr[PAGE_BITS-1:0] + u_splitter.u_cut.p3_off[PAGE_BITS-1:0];
      inv_cut &= read_bounded(start, u_splitter.u_cut.p3_len);
      inv_cut &= read_blocks(start, u_splitter.u_cut.p3_len, u_splitter.u_cut.p3_nblocks);
    end
    if (u_splitter.u_cut.p4_valid) begin
      page_t start;
      start = u_splitter.u_cut.p4_addr_low[PAGE_BITS-1:0];
      inv_cut &= read_bounded(start, u_splitter.u_cut.p4_len);
      inv_cut &= read_blocks(start, u_splitter.u_cut.p4_len, u_splitter.u_cut.p4_nblocks);
    end
    inv_cut &= !(u_splitter.u_cut.p2_valid && u_splitter.u_cut.p2_recut);
    inv_cut &= !(u_splitter.u_cut.p3_valid && u_splitter.u_cut.p3_recut);

    // One cut again at a time, of a stream that waits for it, from its current descriptor
    inv_order &= 32'(u_splitter.recut_go) + 32'(u_splitter.u_cut.p2_recut) +
        32'(u_splitter.u_cut.p3_recut) + 32'(u_splitter.u_cut.recut_hold_valid) +
        32'(u_splitter.u_cut.fin_valid && u_splitter.u_cut.fin_recut) <= 1;
    inv_order &= u_splitter.recut_busy == (u_splitter.u_cut.p2_recut ||
        u_splitter.u_cut.p3_recut || u_splitter.u_cut.recut_hold_valid ||
        (u_splitter.u_cut.fin_valid && u_splitter.u_cut.fin_recut));
    for (int s = 0; s < STREAMS; s++) begin
      gfr_qdesc_t            desc;
      logic [DESC_LEN_W-1:0] rest;
      logic [1:0]            entry;
      logic                  recut_ok;
      recut_ok = 1'b1;
      entry = u_splitter.st_next[s][0].entry;
      desc = stored(STREAM_W'(s), entry);
      rest = u_splitter.st_next[s][0].after + DESC_LEN_W'(u_splitter.st_next[s][0].len);
      if (u_splitter.u_cut.p2_recut && (u_splitter.u_cut.p2_stream == STREAM_W'(s))) begin
        inv_order &= u_splitter.st_recut[s] && (u_splitter.st_count[s] != '0);
        inv_order &= !(u_splitter.step_valid && u_splitter.step_gnt[s]);
        inv_order &= u_splitter.u_cut.p2_entry == entry;
        recut_ok &= u_splitter.u_cut.p2_len == u_splitter.st_next[s][0].len;
        recut_ok &= u_splitter.u_cut.p2_after == u_splitter.st_next[s][0].after;
        recut_ok &= u_splitter.u_cut.stored_desc.addr == desc.addr;
        recut_ok &= u_splitter.u_cut.stored_desc.length == desc.length;
      end
      if (u_splitter.u_cut.p3_recut && (u_splitter.u_cut.p3_stream == STREAM_W'(s))) begin
        inv_order &= u_splitter.st_recut[s] && (u_splitter.st_count[s] != '0);
        inv_order &= !(u_splitter.step_valid && u_splitter.step_gnt[s]);
        inv_order &= u_splitter.u_cut.p3_entry == entry;
        recut_ok &= u_splitter.u_cut.p3_rem == rest;
        recut_ok &= u_splitter.u_cut.p3_addr[PAGE_BITS-1:0] + u_splitter.u_cut.p3_off[PAGE_BITS-1:0]
            == start_of(desc, rest);
      end
      if (u_splitter.u_cut.recut_hold_valid &&
          (u_splitter.u_cut.recut_hold_stream == STREAM_W'(s))) begin
        inv_order &= u_splitter.st_recut[s] && (u_splitter.st_count[s] != '0);
        inv_order &= !(u_splitter.step_valid && u_splitter.step_gnt[s]);
        inv_order &= u_splitter.u_cut.recut_hold_entry == entry;
        recut_ok &= u_splitter.u_cut.recut_hold_rem == rest;
        recut_ok &= u_splitter.u_cut.recut_hold_low == start_of(desc, rest);
        recut_ok &= 32'(u_splitter.u_cut.recut_hold_mrrs) <= MRRS_CODE_TOP;
      end
      if (u_splitter.u_cut.fin_valid && u_splitter.u_cut.fin_recut &&
          (u_splitter.u_cut.fin_stream == STREAM_W'(s))) begin
        inv_order &= u_splitter.st_recut[s] && (u_splitter.st_count[s] != '0);
        inv_order &= !(u_splitter.step_valid && u_splitter.step_gnt[s]);
        inv_order &= u_splitter.u_cut.fin_entry == entry;
        recut_ok &= u_splitter.u_cut.fin_rem == rest;
      end
      inv_recut &= recut_ok || !followed(STREAM_W'(s), entry);
    end

    // Reads queued, collecting, ready and broadcast
    inv_out &= 32'(u_splitter.u_issue.u_cut_fifo.count) <= CUT_SLOTS;
    inv_out &= u_splitter.u_issue.u_cut_fifo.write_ptr ==
        u_splitter.u_issue.u_cut_fifo.read_ptr + 3'(u_splitter.u_issue.u_cut_fifo.count);
    inv_out &= u_splitter.u_issue.tag_write_ptr == u_splitter.u_issue.u_cut_fifo.write_ptr;
    inv_out &= u_splitter.u_issue.tag_read_ptr == u_splitter.u_issue.u_cut_fifo.read_ptr;
    for (int i = 0; i < CUT_SLOTS; i++) begin
      logic [2:0] place;
      place = 3'(i) - u_splitter.u_issue.u_cut_fifo.read_ptr;
      if (32'(place) < 32'(u_splitter.u_issue.u_cut_fifo.count)) begin
        inv_out &= u_splitter.u_issue.tag_entries[i].flush ==
            u_splitter.u_issue.u_cut_fifo.entries[i].flush;
        inv_out &= u_splitter.u_issue.tag_entries[i].func_sel ==
            (FUNCS'(1) << u_splitter.u_issue.u_cut_fifo.entries[i].func[FUNC_W-1:0]);
      end
      if ((place == '0) && (u_splitter.u_issue.u_cut_fifo.count != '0)) begin
        inv_out &= u_splitter.u_issue.head_tag == u_splitter.u_issue.tag_entries[i];
      end
    end
    for (int i = 0; i < CUT_SLOTS; i++) begin
      logic [2:0] place;
      place = 3'(i) - u_splitter.u_issue.u_cut_fifo.read_ptr;
      if (32'(place) < 32'(u_splitter.u_issue.u_cut_fifo.count)) begin
        inv_queues &= queued_ok(u_splitter.u_issue.u_cut_fifo.entries[i].addr[PAGE_BITS-1:0],
                                u_splitter.u_issue.u_cut_fifo.entries[i].length,
                                u_splitter.u_issue.u_cut_fifo.entries[i].host_beats,
                                u_splitter.u_issue.u_cut_fifo.entries[i].nblocks,
                                u_splitter.u_issue.u_cut_fifo.entries[i].flush);
      end
    end
    if (u_splitter.u_issue.collect_valid) begin
      inv_collect &= u_splitter.u_issue.collect_taken <= u_splitter.u_issue.collect_read.nblocks;
      inv_collect &= queued_ok(u_splitter.u_issue.collect_read.addr[PAGE_BITS-1:0],
                              u_splitter.u_issue.collect_read.length,
                              u_splitter.u_issue.collect_read.host_beats,
                              u_splitter.u_issue.collect_read.nblocks,
                              u_splitter.u_issue.collect_read.flush);
    end
    inv_out &= 32'(u_splitter.u_issue.u_ready_fifo.count) <= READY_SLOTS;
    inv_out &= u_splitter.u_issue.u_ready_fifo.write_ptr ==
        u_splitter.u_issue.u_ready_fifo.read_ptr + 1'(u_splitter.u_issue.u_ready_fifo.count);
    for (int i = 0; i < READY_SLOTS; i++) begin
      logic place;
      place = 1'(i) - u_splitter.u_issue.u_ready_fifo.read_ptr;
      if (32'(place) < 32'(u_splitter.u_issue.u_ready_fifo.count)) begin
        // A read stopped by a reset counts only the blocks it took
        inv_ready &= queued_ok(
            u_splitter.u_issue.u_ready_fifo.entries[i].read.addr[PAGE_BITS-1:0],
            u_splitter.u_issue.u_ready_fifo.entries[i].read.length,
            u_splitter.u_issue.u_ready_fifo.entries[i].read.host_beats,
            u_splitter.u_issue.u_ready_fifo.entries[i].dead ? '0 :
            u_splitter.u_issue.u_ready_fifo.entries[i].read.nblocks,
            u_splitter.u_issue.u_ready_fifo.entries[i].read.flush ||
            u_splitter.u_issue.u_ready_fifo.entries[i].dead);
      end
    end
    inv_out &= u_splitter.u_issue.copy_valid[ISSUE_TO_CHECK] == u_splitter.u_issue.out_valid;
    if (u_splitter.u_issue.out_valid) begin
      inv_out &= u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK] == u_splitter.u_issue.out_issue;
    end
    if (u_splitter.u_issue.out_valid) begin
      inv_out &= u_splitter.u_issue.out_flush == u_splitter.u_issue.out_issue.flush;
      inv_out &= u_splitter.u_issue.out_reissue == u_splitter.u_issue.out_issue.reissue;
      inv_out &= u_splitter.u_issue.out_issue.addr_lo ==
          u_splitter.u_issue.out_req.addr[PAGE_BITS-1:0];
      inv_out &= u_splitter.u_issue.out_issue.length == u_splitter.u_issue.out_req.length;
      inv_out &= u_splitter.u_issue.out_issue.flush || u_splitter.u_issue.out_issue.has_tag;
    end
    if (u_splitter.u_issue.copy_valid[ISSUE_TO_CHECK] &&
        !u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK].reissue) begin
      gfr_issue_t held;
      held = u_splitter.u_issue.copy_issue[ISSUE_TO_CHECK];
      inv_copy &= read_bounded(held.addr_lo, held.length);
      if (!held.flush) begin
        inv_copy &= queued_ok(held.addr_lo, held.length, held.host_beats, held.nblocks, 1'b0);
        inv_copy &= 32'(held.place) + 32'(held.host_beats) <= (32'(held.nblocks) << BPB_W);
      end
    end
  end

  // Slots from their take to their free, and the request kept for a reissue
  localparam int unsigned FLIGHT = 2 + READY_SLOTS;

  typedef enum logic [2:0] {
    REISSUE_IDLE,
    REISSUE_ADDR,
    REISSUE_READ,
    REISSUE_TAG,
    REISSUE_SEND
  } reissue_step_e;

  function automatic logic [ADDR_W-1:0] record_addr(input logic [SLOT_W-1:0] slot);
    return u_splitter.u_issue.u_reissue.u_record_ram.g_flops.words[slot][ADDR_W+READ_LEN_W+
        TIMEOUT_W+MAX_STREAM_W+MAX_FUNC_W-1-:ADDR_W];
  endfunction

  function automatic logic [READ_LEN_W-1:0] record_length(input logic [SLOT_W-1:0] slot);
    return u_splitter.u_issue.u_reissue.u_record_ram.g_flops.words[slot][READ_LEN_W+TIMEOUT_W+
        MAX_STREAM_W+MAX_FUNC_W-1-:READ_LEN_W];
  endfunction

  logic                                  inv_slots;
  logic                                  inv_flight;
  logic                                  inv_reissue;
  logic                                  inv_bounds;
  logic [ FLIGHT-1:0]                    flight_valid;
  logic [ FLIGHT-1:0][    MAX_SLOT_W-1:0] flight_slot;
  logic [ FLIGHT-1:0][        ADDR_W-1:0] flight_addr;
  logic [ FLIGHT-1:0][    READ_LEN_W-1:0] flight_length;
  logic [  SLOTS-1:0]                    live;
  logic [  SLOTS-1:0][        ADDR_W-1:0] live_addr;
  logic [  SLOTS-1:0][    READ_LEN_W-1:0] live_length;
  logic [ SLOT_W-1:0]                    reissue_at;
  reissue_step_e                         reissue_step;

  assign live = u_splitter.u_split_props.slot_live;
  assign live_addr = u_splitter.u_split_props.slot_addr;
  assign live_length = u_splitter.u_split_props.slot_length;
  assign reissue_at = u_splitter.u_issue.u_reissue.reissue_slot;
  assign reissue_step = reissue_step_e'(u_splitter.u_issue.u_reissue.reissue_state);

  // Reads that hold a slot and are not yet broadcast
  always_comb begin
    flight_valid[0] = u_splitter.u_issue.collect_valid;
    flight_slot[0] = u_splitter.u_issue.collect_slot;
    flight_addr[0] = u_splitter.u_issue.collect_read.addr;
    flight_length[0] = u_splitter.u_issue.collect_read.length;
    for (int i = 0; i < READY_SLOTS; i++) begin
      logic place;
      place = 1'(i) - u_splitter.u_issue.u_ready_fifo.read_ptr;
      flight_valid[1+i] = 32'(place) < 32'(u_splitter.u_issue.u_ready_fifo.count);
      flight_slot[1+i] = u_splitter.u_issue.u_ready_fifo.entries[i].slot;
      flight_addr[1+i] = u_splitter.u_issue.u_ready_fifo.entries[i].read.addr;
      flight_length[1+i] = u_splitter.u_issue.u_ready_fifo.entries[i].read.length;
    end
    flight_valid[FLIGHT-1] = u_splitter.u_issue.out_valid && !u_splitter.u_issue.out_reissue;
    flight_slot[FLIGHT-1] = u_splitter.u_issue.out_issue.slot;
    flight_addr[FLIGHT-1] = u_splitter.u_issue.out_req.addr;
    flight_length[FLIGHT-1] = u_splitter.u_issue.out_req.length;
  end

  always_comb begin
    inv_slots   = 1'b1;
    inv_flight  = 1'b1;
    inv_reissue = 1'b1;
    inv_bounds  = 1'b1;

    // Slots issued, reissued and live, each with its request recorded
    for (int k = 0; k < SLOTS; k++) begin
      inv_slots &= live[k] == slot_issued[k];
      inv_slots &= !slot_issued[k] || slot_sent[k];
      inv_slots &= !slot_sent[k] || slot_held[k];
      inv_slots &= !slot_reissued[k] || slot_issued[k];
      inv_slots &= !slot_reissue_wait[k] || slot_reissued[k];
      if (live[k]) begin
        inv_slots &= record_addr(SLOT_W'(k)) == live_addr[k];
        inv_slots &= record_length(SLOT_W'(k)) == live_length[k];
        inv_bounds &= read_bounded(live_addr[k][PAGE_BITS-1:0], live_length[k]);
      end
    end

    // Reads on their way to the broadcast, each on a slot of its own
    for (int j = 0; j < FLIGHT; j++) begin
      if (flight_valid[j]) begin
        logic [SLOT_W-1:0] slot;
        slot = flight_slot[j][SLOT_W-1:0];
        inv_flight &= flight_slot[j] < MAX_SLOT_W'(SLOTS);
        inv_flight &= slot_held[slot] && !slot_sent[slot];
        inv_flight &= record_addr(slot) == flight_addr[j];
        inv_flight &= record_length(slot) == flight_length[j];
        inv_bounds &= read_bounded(flight_addr[j][PAGE_BITS-1:0], flight_length[j]);
        for (int m = j + 1; m < FLIGHT; m++) begin
          inv_flight &= !flight_valid[m] || (flight_slot[m] != flight_slot[j]);
        end
      end
    end

    // Slots prefetched and not yet taken, each held by no read
    for (int i = 0; i < 2; i++) begin
      if (32'(i) < 32'(u_splitter.u_issue.u_slot_prefetch.count)) begin
        logic [MAX_SLOT_W-1:0] entry;
        entry = MAX_SLOT_W'(u_splitter.u_issue.u_slot_prefetch.entry[i]);
        inv_flight &= entry < MAX_SLOT_W'(SLOTS);
        inv_flight &= slot_held[entry[SLOT_W-1:0]] && !slot_sent[entry[SLOT_W-1:0]];
        for (int j = 0; j < FLIGHT; j++) begin
          inv_flight &= !flight_valid[j] || (flight_slot[j] != entry);
        end
      end
    end
    inv_flight &= 32'(u_splitter.u_issue.u_slot_prefetch.count) <= 2;
    if (u_splitter.u_issue.u_slot_prefetch.count == 2'd2) begin
      inv_flight &= u_splitter.u_issue.u_slot_prefetch.entry[0] !=
          u_splitter.u_issue.u_slot_prefetch.entry[1];
    end

    // Reissues pending, being read, holding a tag and in the output register
    inv_reissue &= 32'(reissue_step) <= 32'(REISSUE_SEND);
    inv_reissue &= u_splitter.u_issue.u_reissue.u_reissue_pick.group_q == '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (u_splitter.u_issue.u_reissue.pending[k]) begin
        inv_reissue &= live[k] && slot_reissue_wait[k];
        inv_reissue &= (reissue_step == REISSUE_IDLE) || (reissue_at != SLOT_W'(k)) ||
            (reissue_step == REISSUE_ADDR);
      end
    end
    if (reissue_step != REISSUE_IDLE) begin
      inv_reissue &= live[reissue_at] && slot_reissue_wait[reissue_at];
    end
    if (reissue_step == REISSUE_READ) begin
      inv_reissue &= u_splitter.u_issue.u_reissue.record_rdata[ADDR_W+READ_LEN_W+TIMEOUT_W+
          MAX_STREAM_W+MAX_FUNC_W-1-:ADDR_W] == live_addr[reissue_at];
      inv_reissue &= u_splitter.u_issue.u_reissue.record_rdata[READ_LEN_W+TIMEOUT_W+
          MAX_STREAM_W+MAX_FUNC_W-1-:READ_LEN_W] == live_length[reissue_at];
    end
    if ((reissue_step == REISSUE_TAG) || (reissue_step == REISSUE_SEND)) begin
      inv_reissue &= u_splitter.u_issue.u_reissue.reissue_record.addr == live_addr[reissue_at];
      inv_reissue &= u_splitter.u_issue.u_reissue.reissue_record.length ==
          live_length[reissue_at];
    end
    if (u_splitter.u_issue.out_valid && u_splitter.u_issue.out_reissue) begin
      logic [SLOT_W-1:0] slot;
      slot = u_splitter.u_issue.out_issue.slot[SLOT_W-1:0];
      inv_reissue &= u_splitter.u_issue.out_issue.slot < MAX_SLOT_W'(SLOTS);
      inv_reissue &= live[slot] && slot_reissue_wait[slot];
      inv_reissue &= !u_splitter.u_issue.u_reissue.pending[slot];
      inv_reissue &= (reissue_step == REISSUE_IDLE) || (reissue_at != slot);
      inv_reissue &= u_splitter.u_issue.out_req.addr == live_addr[slot];
      inv_reissue &= u_splitter.u_issue.out_req.length == live_length[slot];
    end
  end

  // Shadow of the followed entry's next read, which the front group is proved from
`include "gfr_split_front_fv.svh"

  // Each group of invariants is proved in one run and assumed in the runs that depend on it. The
  // front of the splitter depends on nothing behind it, and the slots on nothing but the output
  // register, so the dependencies have no cycle.
  always_comb begin
    if (rst_n) begin
`ifdef GFR_SPLIT_PROVE_ORDER
      split_inv_order : assert (inv_out && inv_steps && inv_pick && inv_order);
`else
`ifndef GFR_SPLIT_PROVE_FRONT
      assume (inv_out);
`endif
`ifndef GFR_SPLIT_PROVE_SLOTS
      assume (inv_steps && inv_pick && inv_order);
`endif
`endif
`ifdef GFR_SPLIT_PROVE_FRONT
`ifdef GFR_SPLIT_PROVE_TRACK
      split_inv_track : assert (inv_track);
`else
      assume (inv_track);
      split_inv_front : assert (inv_spots && inv_loads && inv_recut);
      split_inv_front_lanes : assert (inv_front_lanes);
`endif
`elsif GFR_SPLIT_PROVE_ORDER
`elsif GFR_SPLIT_PROVE_SLOTS
`else
      assume (inv_spots && inv_loads && inv_recut);
      assume (inv_front_lanes);
`endif
`ifdef GFR_SPLIT_PROVE_CUT
      split_inv_cut : assert (inv_cut);
      split_inv_cut_lanes : assert (inv_cut_lanes);
`elsif GFR_SPLIT_PROVE_FRONT
`elsif GFR_SPLIT_PROVE_ORDER
`elsif GFR_SPLIT_PROVE_SLOTS
`else
      assume (inv_cut);
      assume (inv_cut_lanes);
`endif
`ifdef GFR_SPLIT_PROVE_QUEUES
      split_inv_queues : assert (inv_queues);
      split_inv_collect : assert (inv_collect);
      split_inv_ready : assert (inv_ready);
      split_inv_copy : assert (inv_copy);
      split_inv_queue_lanes : assert (inv_queue_lanes);
      split_inv_issued : assert (inv_issued);
      assume (inv_slots && inv_flight && inv_reissue);
`elsif GFR_SPLIT_PROVE_BOUNDS
      assume (inv_queues && inv_collect && inv_ready && inv_copy);
`endif
`ifdef GFR_SPLIT_PROVE_SLOTS
      split_inv_slots : assert (inv_slots);
      split_inv_flight : assert (inv_flight);
      split_inv_reissue : assert (inv_reissue);
`elsif GFR_SPLIT_PROVE_BOUNDS
      assume (inv_slots && inv_flight && inv_reissue);
`endif
`ifdef GFR_SPLIT_PROVE_BOUNDS
      split_inv_bounds : assert (inv_bounds);
`endif
    end
  end
`endif

  // Cut order invariants
`ifdef GFR_SPLIT_CUT_ORDER
  gfr_split_order_fv #(
      .CFG(CFG)
  ) u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .pop_pipe       (pop_pipe),
      .pop_pipe_stream(pop_pipe_stream),
      .followed       (inv_stream)
  );
`endif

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
