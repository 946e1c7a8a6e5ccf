// Request splitter

module gfr_req_splitter
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type rd_req_t = gfr_rd_req_t,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs
) (
    input logic clk,
    input logic rst_n,
    input logic all_init_done,

    // Live settings and function state
    input  gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    input  logic            [  FUNCS-1:0] func_quiesce,
    input  logic            [  FUNCS-1:0] func_hold,
    input  logic            [STREAMS-1:0] stream_halted,
    output logic            [  FUNCS-1:0] func_busy,
    output logic            [  FUNCS-1:0] func_issue_busy,

    // Descriptor queues
    input  logic       [     STREAMS-1:0] q_nonempty,
    output logic                          pop_valid,
    output logic       [MAX_STREAM_W-1:0] pop_stream,
    input  logic                          pop_rd_valid,
    input  logic       [MAX_STREAM_W-1:0] pop_rd_stream,
    input  gfr_qdesc_t                    pop_rd_desc,

    // Tag and slot pools
    input  logic                                  tag_avail,
    input  logic                                  slot_avail,
    input  logic [MAX_TAG_IDX_W-1:0]              tag_head,
    input  logic [   MAX_SLOT_W-1:0]              slot_head,
    output logic                                  tag_fetch,
    output logic                                  slot_fetch,
    output logic                                  alloc_valid,
    output logic [   MAX_FUNC_W-1:0]              alloc_func,
    output logic [MAX_TAG_IDX_W-1:0]              alloc_tag_idx,
    output logic [   MAX_SLOT_W-1:0]              alloc_slot_idx,
    input  logic                                  realloc_avail,
    input  logic [MAX_TAG_IDX_W-1:0]              realloc_tag_head,
    output logic                                  realloc_valid,
    output logic [   MAX_FUNC_W-1:0]              realloc_func,
    output logic [   MAX_SLOT_W-1:0]              realloc_slot,
    input  logic [        FUNCS-1:0][QUOTA_W-1:0] func_tags_used,

    // Block pool
    input  logic                                  blk_avail,
    input  logic [  MAX_BLOCK_W-1:0]              blk_head,
    output logic                                  blk_fetch,
    output logic                                  blk_take,
    output logic [   MAX_FUNC_W-1:0]              blk_take_func,
    output logic [  MAX_BLOCK_W-1:0]              blk_take_idx,
    output logic                                  charge_valid,
    output logic [   MAX_FUNC_W-1:0]              charge_func,
    output logic [ MAX_STREAM_W-1:0]              charge_stream,
    output logic [READ_BLOCKS_W-1:0]              charge_count,
    input  logic [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    input  logic [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used,

    // Controller
    input  logic    [  NP_CREDIT_W-1:0] np_credit_limit,
    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output rd_req_t                     rd_req,
    output logic                        accept_valid,
    output logic    [MAX_TAG_IDX_W-1:0] accept_tag,
    output logic    [    TIMEOUT_W-1:0] accept_timeout,

    // Reissue requests
    input logic         reissue_valid,
    input gfr_reissue_t reissue,

    // Issue broadcast, one copy for each unit that takes it
    output logic       [ISSUE_COPIES-1:0] issue_valid,
    output gfr_issue_t [ISSUE_COPIES-1:0] issue,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,

    // Function reset and stream abort
    input  logic                            func_free_valid,
    input  logic           [MAX_FUNC_W-1:0] func_free_func,
    input  logic                            slot_free_valid,
    input  gfr_slot_free_t                  slot_free,
    output logic           [   STREAMS-1:0] split_stream_busy,
    output logic                            ri_cancel_valid,
    output gfr_reissue_t                    ri_cancel,
    output logic                            alloc_tag
);

  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned BLOCK_SHIFT = $clog2(CFG.block_bytes);
  localparam int unsigned CUT_DEPTH = 8;
  localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1);
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned SPOTS = 3;

  // Read as cut, before its tag, slot and blocks
  typedef struct packed {
    logic                     flush;
    logic [MAX_STREAM_W-1:0]  stream;
    logic [MAX_FUNC_W-1:0]    func;
    logic [ADDR_W-1:0]        addr;
    logic [READ_LEN_W-1:0]    length;
    logic [READ_BLOCKS_W-1:0] nblocks;
    logic [HOST_BEATS_W-1:0]  host_beats;
    logic [OUT_BEATS_W-1:0]   out_beats;
    logic [6:0]               desc_off;
    logic                     desc_first;
    logic                     desc_last;
    logic                     irq_on_done;
    logic [USER_W-1:0]        user;
    gfr_pi_t                  pi;
    logic [TIMEOUT_W-1:0]     timeout_us;
  } cut_t;

  // Next read of a descriptor, cut ahead
  typedef struct packed {
    logic [READ_LEN_W-1:0]    len;
    logic [DESC_LEN_W-1:0]    after;
    logic [READ_BLOCKS_W-1:0] nblocks;
    logic                     last;
    logic [MRRS_CODE_W-1:0]   mrrs;
    logic [ENTRY_W-1:0]       entry;
  } next_t;

  function automatic logic [READ_BLOCKS_W-1:0] blocks_of(input logic [READ_LEN_W:0] span);
    return READ_BLOCKS_W'(span >> BLOCK_SHIFT) + READ_BLOCKS_W'(span[BLOCK_SHIFT-1:0] != '0);
  endfunction

  // Per-stream progress
  // Each stream keeps up to three descriptors, the current one first, each with its next
  // read cut ahead, so a pick needs no arithmetic on the stream's address and a descriptor
  // of one read is followed at once by the next. Descriptors still on their way from the
  // queue count against the three.
  next_t      [            STREAMS-1:0][        SPOTS-1:0] st_next;
  logic       [            STREAMS-1:0][              1:0] st_count;
  logic       [            STREAMS-1:0][              1:0] st_loading;
  logic       [            STREAMS-1:0]                    st_first;
  logic       [            STREAMS-1:0]                    st_recut;

  // Stage registers
  logic                                                    p1_valid;
  logic                                                    p1_flush;
  logic                                                    p1_pop;
  logic       [            STREAMS-1:0]                    p1_gnt;
  logic       [           STREAM_W-1:0]                    p1_stream;
  logic       [             FUNC_W-1:0]                    p1_func;
  logic       [      READ_BLOCKS_W-1:0]                    p1_nblocks;

  // Back-end status
  logic       [$clog2(CUT_DEPTH+1)-1:0]                    cut_count;
  logic       [                    1:0]                    cut_reads;
  logic                                                    np_ok;
  logic                                                    start_valid;
  logic                                                    cancel_valid;
  logic       [             FUNC_W-1:0]                    head_func;
  logic       [           STREAM_W-1:0]                    head_stream;
  logic       [      READ_BLOCKS_W-1:0]                    head_nblocks;
  logic                                                    head_flush;
  logic                                                    fire_valid;
  logic       [             FUNC_W-1:0]                    fire_func;
  logic       [              FUNCS-1:0]                    reissue_busy;
  logic       [              FUNCS-1:0][      QUOTA_W-1:0] reissue_untagged;
  logic       [              FUNCS-1:0][  CUT_COUNT_W-1:0] func_queued;
  logic                                                    ri_drop_valid;
  logic       [           STREAM_W-1:0]                    ri_drop_stream;
  logic                                                    convert_pending;
  logic       [           STREAM_W-1:0]                    convert_stream;
  logic                                                    own_issue_valid;
  gfr_issue_t                                              own_issue;
  logic       [            STREAMS-1:0]                    flush_room;
  logic       [            STREAMS-1:0]                    reads_held;

  // Headroom, settings and reservations
  logic                                                    read_go;
  logic                                                    recut_go;
  logic       [              FUNCS-1:0]                    func_ok;
  logic       [              FUNCS-1:0]                    func_two_reads;
  logic       [            STREAMS-1:0][       FUNC_W-1:0] st_func_q;
  logic       [            STREAMS-1:0][        FUNCS-1:0] st_func_sel_q;
  logic       [            STREAMS-1:0]                    st_enable_q;
  logic       [            STREAMS-1:0]                    mrrs_ok_q;
  logic       [            STREAMS-1:0]                    read_fits;
  logic       [              FUNCS-1:0][    TIMEOUT_W-1:0] timeout_q;
  logic       [            STREAMS-1:0][READ_BLOCKS_W-1:0] st_nblocks;
  logic       [            STREAMS-1:0][  MRRS_CODE_W-1:0] st_mrrs_next;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      st_nblocks[s] = st_next[s][0].nblocks;
    end
  end

  // Register the quiesce and halt flags
  // The takes of tags, slots and blocks are gated with these copies, because the live flags
  // arrive from the reconfiguration controller too late to pass on to the pools in the same
  // cycle. A take in the first cycle of a quiesce or halt is one that could have been made a
  // cycle earlier. The live flags still gate every presentation on rd_req, so such a read is
  // broadcast as a flush, and its function stays busy from the next cycle on.
  logic [  FUNCS-1:0] func_quiesce_q;
  logic [STREAMS-1:0] stream_halted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_quiesce_q  <= '0;
      stream_halted_q <= '0;
    end else begin
      func_quiesce_q  <= func_quiesce;
      stream_halted_q <= stream_halted;
    end
  end

  gfr_split_room #(
      .CFG      (CFG),
      .CUT_DEPTH(CUT_DEPTH)
  ) u_room (
      .clk             (clk),
      .rst_n           (rst_n),
      .func_cfg        (func_cfg),
      .stream_cfg      (stream_cfg),
      .func_quiesce    (func_quiesce),
      .func_quiesce_q  (func_quiesce_q),
      .func_hold       (func_hold),
      .func_tags_used  (func_tags_used),
      .func_blks_used  (func_blks_used),
      .stream_blks_used(stream_blks_used),
      .st_nblocks      (st_nblocks),
      .st_mrrs_next    (st_mrrs_next),
      .p1_read         (read_go),
      .p1_charge       (read_go && !p1_flush),
      .p1_func         (p1_func),
      .p1_gnt          (p1_gnt),
      .p1_nblocks      (p1_nblocks),
      .start_valid     (start_valid),
      .cancel_valid    (cancel_valid),
      .head_func       (head_func),
      .head_stream     (head_stream),
      .head_nblocks    (head_nblocks),
      .head_flush      (head_flush),
      .fire_valid      (fire_valid),
      .fire_func       (fire_func),
      .reissue_busy    (reissue_busy),
      .reissue_untagged(reissue_untagged),
      .func_queued     (func_queued),
      .func_ok         (func_ok),
      .st_func_q       (st_func_q),
      .st_func_sel_q   (st_func_sel_q),
      .st_enable_q     (st_enable_q),
      .mrrs_ok_q       (mrrs_ok_q),
      .read_fits       (read_fits),
      .timeout_q       (timeout_q),
      .func_busy       (func_busy),
      .func_issue_busy (func_issue_busy),
      .func_two_reads  (func_two_reads)
  );

  // Pick a stream
  logic recut_busy;
  logic [STREAMS-1:0] st_last;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      st_last[s] = st_next[s][0].last;
    end
  end

  gfr_split_pick #(
      .CFG      (CFG),
      .CUT_DEPTH(CUT_DEPTH),
      .SPOTS    (SPOTS)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .all_init_done(all_init_done),
      .func_hold    (func_hold),
      .q_nonempty   (q_nonempty),
      .stream_halted(stream_halted),
      .st_count     (st_count),
      .st_loading   (st_loading),
      .st_recut     (st_recut),
      .st_last      (st_last),
      .st_nblocks   (st_nblocks),
      .func_ok      (func_ok),
      .st_func_q    (st_func_q),
      .st_func_sel_q(st_func_sel_q),
      .st_enable_q  (st_enable_q),
      .mrrs_ok_q    (mrrs_ok_q),
      .read_fits    (read_fits),
      .flush_room   (flush_room),
      .np_ok        (np_ok),
      .tag_avail    (tag_avail),
      .slot_avail   (slot_avail),
      .cut_count    (cut_count),
      .cut_reads    (cut_reads),
      .recut_busy   (recut_busy),
      .p1_valid     (p1_valid),
      .p1_flush     (p1_flush),
      .p1_pop       (p1_pop),
      .p1_gnt       (p1_gnt),
      .p1_stream    (p1_stream),
      .p1_func      (p1_func),
      .p1_nblocks   (p1_nblocks),
      .read_go      (read_go),
      .recut_go     (recut_go)
  );

  // Advance the picked stream
  // The next read starts on an MRRS boundary of the code the stream was cut with, so it is
  // the smaller of that MRRS and what is left. Its block count and last flag are written in
  // P1, because the pick may take the stream again in the next cycle. Its length and the
  // bytes after it are written one cycle later from registers, to keep the 64-way select of
  // the picked stream off the subtract and the fan-out to every stream.
  next_t                     cur;
  logic                      cur_first;
  logic  [   READ_LEN_W-1:0] cur_mrrs_bytes;
  logic                      after_full;
  logic                      next_last;
  logic  [READ_BLOCKS_W-1:0] mrrs_nblocks;
  logic  [READ_BLOCKS_W-1:0] tail_nblocks;
  logic  [READ_BLOCKS_W-1:0] next_nblocks;

  assign cur = st_next[p1_stream][0];
  assign cur_first = st_first[p1_stream];
  assign cur_mrrs_bytes = mrrs_bytes(cur.mrrs);

  assign after_full = cur.after >= DESC_LEN_W'(cur_mrrs_bytes);
  assign next_last = cur.after <= DESC_LEN_W'(cur_mrrs_bytes);
  assign mrrs_nblocks = blocks_of({1'b0, cur_mrrs_bytes});
  assign tail_nblocks = blocks_of({1'b0, cur.after[READ_LEN_W-1:0]});
  assign next_nblocks = after_full ? mrrs_nblocks : tail_nblocks;

  // Register the step of the current descriptor
  logic                  step_valid;
  logic [   STREAMS-1:0] step_gnt;
  logic                  step_full;
  logic [READ_LEN_W-1:0] step_mrrs_bytes;
  logic [DESC_LEN_W-1:0] step_after;
  logic [READ_LEN_W-1:0] step_len;
  logic [DESC_LEN_W-1:0] step_rest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid      <= 1'b0;
      step_gnt        <= '0;
      step_full       <= 1'b0;
      step_mrrs_bytes <= '0;
      step_after      <= '0;
    end else begin
      step_valid <= read_go && !cur.last;
      if (read_go) begin
        step_gnt        <= p1_gnt;
        step_full       <= after_full;
        step_mrrs_bytes <= cur_mrrs_bytes;
        step_after      <= cur.after;
      end
    end
  end

  assign step_len  = step_full ? step_mrrs_bytes : step_after[READ_LEN_W-1:0];
  assign step_rest = step_after - DESC_LEN_W'(step_len);

  assign pop_valid = p1_valid && p1_pop;
  always_comb begin
    pop_stream = '0;
    pop_stream[STREAM_W-1:0] = p1_stream;
  end

  // Offsets, addresses and first cuts
  logic                      fin_valid;
  logic                      fin_recut;
  logic  [      STREAMS-1:0] fin_take_sel;
  logic  [      STREAMS-1:0] fin_recut_sel;
  logic  [      ENTRY_W-1:0] fin_entry;
  logic  [   READ_LEN_W-1:0] fin_len;
  logic  [   DESC_LEN_W-1:0] fin_after;
  logic  [READ_BLOCKS_W-1:0] fin_nblocks;
  logic                      fin_first;
  logic                      fin_last;
  logic  [  MRRS_CODE_W-1:0] fin_mrrs;
  next_t                     fin_next;
  logic                      push_valid;
  cut_t                      push_read;

  gfr_split_cut #(
      .CFG  (CFG),
      .cut_t(cut_t)
  ) u_cut (
      .clk          (clk),
      .rst_n        (rst_n),
      .func_cfg     (func_cfg),
      .stream_cfg   (stream_cfg),
      .read_go      (read_go),
      .recut_go     (recut_go),
      .pick_stream  (p1_stream),
      .pick_entry   (cur.entry),
      .pick_func    (p1_func),
      .pick_flush   (p1_flush),
      .pick_len     (cur.len),
      .pick_nblocks (cur.nblocks),
      .pick_first   (cur_first),
      .pick_last    (cur.last),
      .pick_after   (cur.after),
      .pick_timeout (timeout_q[p1_func]),
      .pop_rd_valid (pop_rd_valid),
      .pop_rd_stream(pop_rd_stream[STREAM_W-1:0]),
      .pop_rd_desc  (pop_rd_desc),
      .push_valid   (push_valid),
      .push_read    (push_read),
      .cut_reads    (cut_reads),
      .fin_valid    (fin_valid),
      .fin_recut    (fin_recut),
      .fin_take_sel (fin_take_sel),
      .fin_recut_sel(fin_recut_sel),
      .fin_entry    (fin_entry),
      .fin_len      (fin_len),
      .fin_after    (fin_after),
      .fin_nblocks  (fin_nblocks),
      .fin_first    (fin_first),
      .fin_last     (fin_last),
      .fin_mrrs     (fin_mrrs)
  );

  assign fin_next.len = fin_len;
  assign fin_next.after = fin_after;
  assign fin_next.nblocks = fin_nblocks;
  assign fin_next.last = fin_last;
  assign fin_next.mrrs = fin_mrrs;
  assign fin_next.entry = fin_entry;

  // Next stream progress
  // The current descriptor's last read moves the next one up. A first cut that arrives in
  // that cycle goes straight into the freed place, so a run of one-read descriptors keeps
  // its pace. A reset drops every descriptor the stream holds, and any still on their way.
  // A first cut is written even when the stream's function quiesces in that cycle. The reset
  // below then clears the count, and a spot past the count is never read, which keeps the
  // lookup of the stream's function off the writes of the spots.
  next_t [STREAMS-1:0][SPOTS-1:0] st_next_d;
  logic  [STREAMS-1:0][      1:0] st_count_d;
  logic  [STREAMS-1:0][      1:0] st_loading_d;
  logic  [STREAMS-1:0]            st_first_d;
  logic  [STREAMS-1:0]            st_recut_d;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FUNC_W-1:0] f;
      logic              here_p1;
      logic              consume;
      logic [       1:0] count;

      f = stream_cfg[s].func[FUNC_W-1:0];
      here_p1 = p1_valid && p1_gnt[s];
      consume = here_p1 && read_go && (st_count[s] != '0) && st_next[s][0].last;
      st_next_d[s] = st_next[s];
      st_first_d[s] = st_first[s];
      st_recut_d[s] = st_recut[s];
      count = st_count[s];

      // Finish the step begun in the last cycle
      if (step_valid && step_gnt[s]) begin
        st_next_d[s][0].len   = step_len;
        st_next_d[s][0].after = step_rest;
      end

      // Step the current descriptor
      if (here_p1 && read_go && !st_next[s][0].last) begin
        st_next_d[s][0].nblocks = next_nblocks;
        st_next_d[s][0].last = next_last;
        st_first_d[s] = 1'b0;
      end
      if (here_p1 && recut_go) begin
        st_recut_d[s] = 1'b1;
      end
      if (consume) begin
        for (int i = 0; i < SPOTS - 1; i++) begin
          st_next_d[s][i] = st_next[s][i+1];
        end
        st_first_d[s] = 1'b1;
        count = count - 2'd1;
      end

      // Take a first cut
      if (fin_take_sel[s]) begin
        st_next_d[s][count] = fin_next;
        if (count == '0) begin
          st_first_d[s] = fin_first;
        end
        count = count + 2'd1;
      end else if (fin_recut_sel[s] && st_recut[s]) begin
        st_next_d[s][0] = fin_next;
        st_first_d[s]   = fin_first;
        st_recut_d[s]   = 1'b0;
      end

      st_loading_d[s] = st_loading[s] + 2'(here_p1 && p1_pop) - 2'(fin_take_sel[s]);

      // Drop everything on a reset
      if (func_quiesce[f] || (func_free_valid && (func_free_func == MAX_FUNC_W'(f)))) begin
        count = '0;
        st_recut_d[s] = 1'b0;
      end
      st_count_d[s]   = count;
      st_mrrs_next[s] = st_next_d[s][0].mrrs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        st_next[s] <= '0;
      end
      st_count   <= '0;
      st_loading <= '0;
      st_first   <= '0;
      st_recut   <= '0;
      recut_busy <= 1'b0;
    end else begin
      st_next    <= st_next_d;
      st_count   <= st_count_d;
      st_loading <= st_loading_d;
      st_first   <= st_first_d;
      st_recut   <= st_recut_d;
      if (recut_go) begin
        recut_busy <= 1'b1;
      end else if (fin_valid && fin_recut) begin
        recut_busy <= 1'b0;
      end
    end
  end

  // Reads held per stream
  gfr_split_count #(
      .CFG      (CFG),
      .CUT_DEPTH(CUT_DEPTH)
  ) u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .stream_cfg     (stream_cfg),
      .read_go        (read_go),
      .pick_flush     (p1_flush),
      .pick_gnt       (p1_gnt),
      .convert_pending(convert_pending),
      .convert_stream (convert_stream),
      .issue_valid    (own_issue_valid),
      .issue          (own_issue),
      .reissue_valid  (reissue_valid),
      .reissue        (reissue),
      .cancel_valid   (cancel_valid),
      .cancel_flush   (head_flush),
      .cancel_stream  (head_stream),
      .ri_drop_valid  (ri_drop_valid),
      .ri_drop_stream (ri_drop_stream),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func),
      .flush_room     (flush_room),
      .reads_held     (reads_held)
  );

  // Count held descriptors as busy so that a halt clear waits until each is flushed in full
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      split_stream_busy[s] = reads_held[s] || (st_count[s] != '0) || (st_loading[s] != '0);
    end
  end

  // Issue stages
  gfr_split_issue #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .cut_t    (cut_t),
      .CUT_DEPTH(CUT_DEPTH)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .func_cfg        (func_cfg),
      .func_quiesce    (func_quiesce),
      .func_quiesce_q  (func_quiesce_q),
      .stream_halted   (stream_halted),
      .stream_halted_q (stream_halted_q),
      .func_free_valid (func_free_valid),
      .func_free_func  (func_free_func),
      .push_valid      (push_valid),
      .push_read       (push_read),
      .cut_count       (cut_count),
      .tag_avail       (tag_avail),
      .slot_avail      (slot_avail),
      .tag_head        (tag_head),
      .slot_head       (slot_head),
      .tag_fetch       (tag_fetch),
      .slot_fetch      (slot_fetch),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_func      (alloc_func),
      .alloc_tag_idx   (alloc_tag_idx),
      .alloc_slot_idx  (alloc_slot_idx),
      .realloc_avail   (realloc_avail),
      .realloc_tag_head(realloc_tag_head),
      .realloc_valid   (realloc_valid),
      .realloc_func    (realloc_func),
      .realloc_slot    (realloc_slot),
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
      .np_credit_limit (np_credit_limit),
      .np_ok           (np_ok),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .accept_valid    (accept_valid),
      .accept_tag      (accept_tag),
      .accept_timeout  (accept_timeout),
      .reissue_valid   (reissue_valid),
      .reissue         (reissue),
      .ri_cancel_valid (ri_cancel_valid),
      .ri_cancel       (ri_cancel),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .own_issue_valid (own_issue_valid),
      .own_issue       (own_issue),
      .convert_pending (convert_pending),
      .convert_stream  (convert_stream),
      .start_valid     (start_valid),
      .cancel_valid    (cancel_valid),
      .head_func       (head_func),
      .head_stream     (head_stream),
      .head_nblocks    (head_nblocks),
      .head_flush      (head_flush),
      .fire_valid      (fire_valid),
      .fire_func       (fire_func),
      .reissue_busy    (reissue_busy),
      .reissue_untagged(reissue_untagged),
      .func_two_reads  (func_two_reads),
      .ri_drop_valid   (ri_drop_valid),
      .ri_drop_stream  (ri_drop_stream),
      .func_queued     (func_queued),
      .evt             (evt),
      .evt_func        (evt_func)
  );

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> q_nonempty[p1_stream])
  else $error("gfr_req_splitter: pop of empty stream %0d", p1_stream);

  a_load_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rd_valid |-> st_loading[pop_rd_stream[STREAM_W-1:0]] != '0)
  else $error("gfr_req_splitter: descriptor for stream %0d that did not pop", pop_rd_stream);

  a_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> !(p1_valid && |(p1_gnt & step_gnt)))
  else $error("gfr_req_splitter: stream %0d picked while its step is unfinished", p1_stream);

  // A take of a function in reset comes only in the first cycle of the reset, and the
  // function is busy from the next cycle on, when the reconfiguration controller first looks
  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    logic take_here;

    assign take_here = (alloc_valid && (alloc_func == MAX_FUNC_W'(f))) ||
        (realloc_valid && (realloc_func == MAX_FUNC_W'(f)));

    a_quiesce_take_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_here && func_quiesce[f] |-> !func_quiesce_q[f])
    else $error("gfr_req_splitter: take of function %0d after the first cycle of its reset", f);

    a_quiesce_take_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_here && func_quiesce[f] |=> func_issue_busy[f] && func_busy[f])
    else $error("gfr_req_splitter: function %0d not busy after a take in its reset", f);
  end

  // A reissue of a halted stream takes a tag only in the first cycle of the halt
  a_halt_take_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      realloc_valid && stream_halted[u_issue.ri_stream[STREAM_W-1:0]] |->
      !stream_halted_q[u_issue.ri_stream[STREAM_W-1:0]])
  else $error("gfr_req_splitter: reissue of a halted stream took a tag");

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_reset_drops_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        fin_take_sel[s] && func_quiesce[stream_cfg[s].func[FUNC_W-1:0]] |-> st_count_d[s] == '0)
    else $error("gfr_req_splitter: first cut kept for stream %0d of a function in reset", s);

    a_spots :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(st_count[s]) + 32'(st_loading[s]) <= SPOTS)
    else $error("gfr_req_splitter: stream %0d holds more than %0d descriptors", s, SPOTS);
  end
`endif

endmodule
