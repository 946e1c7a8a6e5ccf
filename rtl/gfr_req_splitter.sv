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
    output logic                                  alloc_valid,
    output logic [   MAX_FUNC_W-1:0]              alloc_func,
    input  logic                                  realloc_avail,
    input  logic [MAX_TAG_IDX_W-1:0]              realloc_tag_head,
    output logic                                  realloc_valid,
    output logic [   MAX_FUNC_W-1:0]              realloc_func,
    output logic [   MAX_SLOT_W-1:0]              realloc_slot,
    input  logic [        FUNCS-1:0][QUOTA_W-1:0] func_tags_used,

    // Block pool
    input  logic                                  blk_avail,
    input  logic [  MAX_BLOCK_W-1:0]              blk_head,
    output logic                                  blk_take,
    output logic [   MAX_FUNC_W-1:0]              blk_take_func,
    output logic                                  charge_valid,
    output logic [   MAX_FUNC_W-1:0]              charge_func,
    output logic [ MAX_STREAM_W-1:0]              charge_stream,
    output logic [READ_BLOCKS_W-1:0]              charge_count,
    input  logic [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    input  logic [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used,

    // Controller
    input  logic    [NP_CREDIT_W-1:0] np_credit_limit,
    output logic                      rd_req_valid,
    input  logic                      rd_req_ready,
    output rd_req_t                   rd_req,

    // Reissue requests
    input logic         reissue_valid,
    input gfr_reissue_t reissue,

    // Issue broadcast
    output logic       issue_valid,
    output gfr_issue_t issue,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,

    // Function reset and stream abort
    input  logic                            func_free_valid,
    input  logic           [MAX_FUNC_W-1:0] func_free_func,
    input  logic                            slot_free_valid,
    // The slot, function and tag flag of a freed read are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  gfr_slot_free_t                  slot_free,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int unsigned FLUSH_LIMIT = 2;
  localparam int unsigned FLUSH_COUNT_W = 5;
  localparam int unsigned STREAM_BUSY_W = $clog2(CFG.tags + CUT_DEPTH + 16);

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

  // What a pick does
  typedef enum logic [1:0] {
    PICK_READ,
    PICK_POP,
    PICK_RECUT
  } pick_kind_e;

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
  logic       [            STREAMS-1:0][FLUSH_COUNT_W-1:0] flush_count;
  logic       [            STREAMS-1:0][STREAM_BUSY_W-1:0] stream_busy_count;

  // Stage registers
  logic                                                    p1_valid;
  pick_kind_e                                              p1_kind;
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
  logic       [              FUNCS-1:0][  CUT_COUNT_W-1:0] func_queued;
  logic                                                    ri_drop_valid;
  logic       [           STREAM_W-1:0]                    ri_drop_stream;
  logic                                                    convert_pending;
  logic       [           STREAM_W-1:0]                    convert_stream;

  // Headroom, settings and reservations
  logic                                                    read_go;
  logic                                                    recut_go;
  logic       [              FUNCS-1:0]                    func_ok;
  logic       [            STREAMS-1:0][       FUNC_W-1:0] st_func_q;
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

  gfr_split_room #(
      .CFG      (CFG),
      .CUT_DEPTH(CUT_DEPTH)
  ) u_room (
      .clk             (clk),
      .rst_n           (rst_n),
      .func_cfg        (func_cfg),
      .stream_cfg      (stream_cfg),
      .func_quiesce    (func_quiesce),
      .func_hold       (func_hold),
      .func_tags_used  (func_tags_used),
      .func_blks_used  (func_blks_used),
      .stream_blks_used(stream_blks_used),
      .st_nblocks      (st_nblocks),
      .st_mrrs_next    (st_mrrs_next),
      .p1_read         (read_go),
      .p1_charge       (read_go && !p1_flush),
      .p1_func         (p1_func),
      .p1_stream       (p1_stream),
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
      .func_queued     (func_queued),
      .func_ok         (func_ok),
      .st_func_q       (st_func_q),
      .st_enable_q     (st_enable_q),
      .mrrs_ok_q       (mrrs_ok_q),
      .read_fits       (read_fits),
      .timeout_q       (timeout_q),
      .func_busy       (func_busy),
      .func_issue_busy (func_issue_busy)
  );

  // Global checks
  logic [2:0] front_reads;
  logic       room_ok;
  logic       recut_free;
  logic       recut_busy;

  assign front_reads = 3'(p1_valid && (p1_kind == PICK_READ)) + 3'(cut_reads);
  assign room_ok = (32'(cut_count) + 32'(front_reads)) < CUT_DEPTH;
  assign recut_free = !recut_busy && !(p1_valid && (p1_kind == PICK_RECUT));

  // Flush room per stream
  // A read turned into a flush in this cycle raises the count in the next cycle, before a flush
  // read picked now is counted. Count it against the limit here, or the stream could be cut a
  // third flush read.
  logic [STREAMS-1:0] flush_room;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic converting;
      converting = convert_pending && (convert_stream == STREAM_W'(s));
      flush_room[s] = (32'(flush_count[s]) + 32'(converting)) < FLUSH_LIMIT;
    end
  end

  // Stream eligibility
  // A stream is not picked in the cycle after its own pick, while its progress is updated.
  logic       [STREAMS-1:0] eligible;
  pick_kind_e [STREAMS-1:0] kind;
  logic       [STREAMS-1:0] pop_with;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FUNC_W-1:0] f;
      logic              enabled;
      logic              mrrs_ok;
      logic              has_read;
      logic              spot_free;
      logic              read_ok;
      logic              flush_ok;

      f = st_func_q[s];
      enabled = all_init_done && st_enable_q[s] && func_ok[f] && !(p1_valid && p1_gnt[s]);
      mrrs_ok = mrrs_ok_q[s];
      has_read = st_count[s] != '0;
      spot_free = (32'(st_count[s]) + 32'(st_loading[s])) < SPOTS;
      read_ok = !stream_halted[s] && read_fits[s] && np_ok && tag_avail;
      flush_ok = stream_halted[s] && flush_room[s];

      kind[s] = PICK_READ;
      eligible[s] = 1'b0;
      if (!has_read && spot_free) begin
        kind[s] = PICK_POP;
        eligible[s] = enabled && q_nonempty[s];
      end else if (has_read && !st_recut[s] && !mrrs_ok) begin
        kind[s] = PICK_RECUT;
        eligible[s] = enabled && recut_free;
      end else if (has_read && !st_recut[s]) begin
        eligible[s] = enabled && room_ok && slot_avail && (read_ok || flush_ok);
      end
      pop_with[s] = q_nonempty[s] && ((kind[s] == PICK_POP) ||
          ((kind[s] == PICK_READ) && (spot_free || st_next[s][0].last)));
    end
  end

  // Pick a stream
  // The round-robin pointer moves past the stream in the second stage, one cycle after its
  // pick, to keep the grant off the pointer's input. That stream is not picked again in this
  // cycle, so the pick still goes round the streams in turn.
  logic [ STREAMS-1:0] pick_gnt;
  logic [STREAM_W-1:0] pick_idx;
  logic                pick_valid;
  logic [STREAM_W-1:0] pick_pointer;
  logic [ STREAMS-1:0] upper_eligible;
  logic [ STREAMS-1:0] candidates;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      upper_eligible[s] = eligible[s] && (STREAM_W'(s) >= pick_pointer);
    end
  end

  assign candidates = (|upper_eligible) ? upper_eligible : eligible;
  assign pick_gnt   = candidates & (~candidates + STREAMS'(1));
  assign pick_valid = |eligible;

  // Encode the grant
  always_comb begin
    pick_idx = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (pick_gnt[s]) begin
        pick_idx = pick_idx | STREAM_W'(s);
      end
    end
  end

  // Move past the stream picked last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_pointer <= '0;
    end else if (p1_valid) begin
      pick_pointer <= (p1_stream == STREAM_W'(STREAMS - 1)) ? '0 : p1_stream + STREAM_W'(1);
    end
  end

  // Select the picked stream's fields with the one-hot grant
  pick_kind_e                     pick_kind;
  logic       [       FUNC_W-1:0] pick_func;
  logic       [READ_BLOCKS_W-1:0] pick_nblocks;

  always_comb begin
    logic [1:0] kind_bits;
    kind_bits = '0;
    pick_func = '0;
    pick_nblocks = '0;
    for (int s = 0; s < STREAMS; s++) begin
      kind_bits = kind_bits | ({2{pick_gnt[s]}} & kind[s]);
      pick_func = pick_func | ({FUNC_W{pick_gnt[s]}} & st_func_q[s]);
      pick_nblocks = pick_nblocks | ({READ_BLOCKS_W{pick_gnt[s]}} & st_nblocks[s]);
    end
    pick_kind = pick_kind_e'(kind_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p1_kind    <= PICK_READ;
      p1_flush   <= 1'b0;
      p1_pop     <= 1'b0;
      p1_gnt     <= '0;
      p1_stream  <= '0;
      p1_func    <= '0;
      p1_nblocks <= '0;
    end else begin
      p1_valid   <= pick_valid;
      p1_kind    <= pick_kind;
      p1_flush   <= |(pick_gnt & stream_halted);
      p1_pop     <= |(pick_gnt & pop_with);
      p1_gnt     <= pick_gnt;
      p1_stream  <= pick_idx;
      p1_func    <= pick_func;
      p1_nblocks <= pick_nblocks;
    end
  end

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

  assign read_go = p1_valid && (p1_kind == PICK_READ);
  assign recut_go = p1_valid && (p1_kind == PICK_RECUT);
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
  logic  [     STREAM_W-1:0] fin_stream;
  logic  [      ENTRY_W-1:0] fin_entry;
  logic  [   READ_LEN_W-1:0] fin_len;
  logic  [   DESC_LEN_W-1:0] fin_after;
  logic  [READ_BLOCKS_W-1:0] fin_nblocks;
  logic                      fin_first;
  logic                      fin_last;
  logic  [  MRRS_CODE_W-1:0] fin_mrrs;
  logic                      fin_drop;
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
      .fin_stream   (fin_stream),
      .fin_entry    (fin_entry),
      .fin_len      (fin_len),
      .fin_after    (fin_after),
      .fin_nblocks  (fin_nblocks),
      .fin_first    (fin_first),
      .fin_last     (fin_last),
      .fin_mrrs     (fin_mrrs)
  );

  assign fin_drop = func_quiesce[stream_cfg[fin_stream].func[FUNC_W-1:0]];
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
  next_t [STREAMS-1:0][SPOTS-1:0] st_next_d;
  logic  [STREAMS-1:0][      1:0] st_count_d;
  logic  [STREAMS-1:0][      1:0] st_loading_d;
  logic  [STREAMS-1:0]            st_first_d;
  logic  [STREAMS-1:0]            st_recut_d;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FUNC_W-1:0] f;
      logic              here_p1;
      logic              here_fin;
      logic              consume;
      logic [       1:0] count;

      f = stream_cfg[s].func[FUNC_W-1:0];
      here_p1 = p1_valid && p1_gnt[s];
      here_fin = fin_valid && (fin_stream == STREAM_W'(s));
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
      if (here_fin && !fin_recut && !fin_drop) begin
        st_next_d[s][count] = fin_next;
        if (count == '0) begin
          st_first_d[s] = fin_first;
        end
        count = count + 2'd1;
      end else if (here_fin && fin_recut && st_recut[s]) begin
        st_next_d[s][0] = fin_next;
        st_first_d[s]   = fin_first;
        st_recut_d[s]   = 1'b0;
      end

      st_loading_d[s] = st_loading[s] + 2'(here_p1 && p1_pop) - 2'(here_fin && !fin_recut);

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

  // Flush reads and held reads per stream
  // A flush read counts from its pick until its slot is freed. A normal read turned into a
  // flush broadcast at the output register counts from its broadcast, because its slot is
  // freed as a flush read too. The busy count covers every read that holds or will hold a
  // tag and every queued reissue, until it is broadcast or dropped.
  logic                issue_converted;
  logic                issue_held;
  logic [STREAM_W-1:0] issue_stream;

  assign issue_stream = issue.stream[STREAM_W-1:0];
  assign issue_converted = issue_valid && issue.flush && issue.has_tag && !issue.reissue;
  assign issue_held = issue_valid && issue.has_tag;

  // Count a cancel one cycle late, to keep the queue head's function lookup off the counts. The
  // count then stays busy one cycle longer, which only delays a halt clear.
  logic                cancel_count_q;
  logic [STREAM_W-1:0] cancel_count_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_count_q        <= 1'b0;
      cancel_count_stream_q <= '0;
    end else begin
      cancel_count_q        <= cancel_valid && !head_flush;
      cancel_count_stream_q <= head_stream;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count       <= '0;
      stream_busy_count <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic add_pick;
        logic add_converted;
        logic sub_free;
        logic add_read;
        logic add_reissue;
        logic sub_issue;
        logic sub_cancel;
        logic sub_drop;
        logic freed;

        add_pick = read_go && p1_flush && p1_gnt[s];
        add_converted = issue_converted && (issue_stream == STREAM_W'(s));
        sub_free = slot_free_valid && slot_free.flush &&
            (slot_free.stream[STREAM_W-1:0] == STREAM_W'(s));
        freed = func_free_valid && (func_free_func == MAX_FUNC_W'(stream_cfg[s].func[FUNC_W-1:0]));
        if (freed) begin
          flush_count[s] <= '0;
        end else begin
          flush_count[s] <= flush_count[s] + FLUSH_COUNT_W'(add_pick) +
              FLUSH_COUNT_W'(add_converted) - FLUSH_COUNT_W'(sub_free);
        end

        add_read = read_go && !p1_flush && p1_gnt[s];
        add_reissue = reissue_valid && (reissue.stream[STREAM_W-1:0] == STREAM_W'(s));
        sub_issue = issue_held && (issue_stream == STREAM_W'(s));
        sub_cancel = cancel_count_q && (cancel_count_stream_q == STREAM_W'(s));
        sub_drop = ri_drop_valid && (ri_drop_stream == STREAM_W'(s));
        stream_busy_count[s] <= stream_busy_count[s] + STREAM_BUSY_W'(add_read) +
            STREAM_BUSY_W'(add_reissue) - STREAM_BUSY_W'(sub_issue) -
            STREAM_BUSY_W'(sub_cancel) - STREAM_BUSY_W'(sub_drop);
      end
    end
  end

  // Count held descriptors as busy so that a halt clear waits until each is flushed in full
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      split_stream_busy[s] = (stream_busy_count[s] != '0) || (st_count[s] != '0) ||
          (st_loading[s] != '0);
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
      .stream_halted   (stream_halted),
      .func_free_valid (func_free_valid),
      .func_free_func  (func_free_func),
      .push_valid      (push_valid),
      .push_read       (push_read),
      .cut_count       (cut_count),
      .tag_avail       (tag_avail),
      .slot_avail      (slot_avail),
      .tag_head        (tag_head),
      .slot_head       (slot_head),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_func      (alloc_func),
      .realloc_avail   (realloc_avail),
      .realloc_tag_head(realloc_tag_head),
      .realloc_valid   (realloc_valid),
      .realloc_func    (realloc_func),
      .realloc_slot    (realloc_slot),
      .blk_avail       (blk_avail),
      .blk_head        (blk_head),
      .blk_take        (blk_take),
      .blk_take_func   (blk_take_func),
      .charge_valid    (charge_valid),
      .charge_func     (charge_func),
      .charge_stream   (charge_stream),
      .charge_count    (charge_count),
      .np_credit_limit (np_credit_limit),
      .np_ok           (np_ok),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .reissue_valid   (reissue_valid),
      .reissue         (reissue),
      .ri_cancel_valid (ri_cancel_valid),
      .ri_cancel       (ri_cancel),
      .issue_valid     (issue_valid),
      .issue           (issue),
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
      .ri_drop_valid   (ri_drop_valid),
      .ri_drop_stream  (ri_drop_stream),
      .func_queued     (func_queued),
      .evt             (evt),
      .evt_func        (evt_func)
  );

`ifndef SYNTHESIS
  a_convert_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      convert_pending == issue_converted &&
      (!convert_pending || convert_stream == issue_stream))
  else $error("gfr_req_splitter: flush conversion flag differs from the broadcast");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> q_nonempty[p1_stream])
  else $error("gfr_req_splitter: pop of empty stream %0d", p1_stream);

  a_load_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rd_valid |-> st_loading[pop_rd_stream[STREAM_W-1:0]] != '0)
  else $error("gfr_req_splitter: descriptor for stream %0d that did not pop", pop_rd_stream);

  a_hold_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !func_hold[pick_func])
  else $error("gfr_req_splitter: stream %0d of held function %0d picked", pick_idx, pick_func);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(cut_count) + 32'(front_reads) <= CUT_DEPTH)
  else $error("gfr_req_splitter: more reads in flight than the cut queue holds");

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_gnt
  ) && ((pick_gnt & ~eligible) == '0))
  else $error("gfr_req_splitter: pick grant not one-hot or not eligible");

  a_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> !(p1_valid && |(p1_gnt & step_gnt)))
  else $error("gfr_req_splitter: stream %0d picked while its step is unfinished", p1_stream);

  a_no_repick :
  assert property (@(posedge clk) disable iff (!rst_n) !(p1_valid && |(p1_gnt & pick_gnt)))
  else $error("gfr_req_splitter: stream %0d picked in two cycles running", pick_idx);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_spots :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(st_count[s]) + 32'(st_loading[s]) <= SPOTS)
    else $error("gfr_req_splitter: stream %0d holds more than %0d descriptors", s, SPOTS);

    a_flush_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_go && p1_flush && p1_gnt[s] |-> flush_count[s] < FLUSH_COUNT_W'(FLUSH_LIMIT))
    else $error("gfr_req_splitter: stream %0d cut a third flush read", s);

    a_flush_free_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_free_valid && slot_free.flush && (slot_free.stream[STREAM_W-1:0] == STREAM_W'(s)) |->
        flush_count[s] != '0)
    else $error("gfr_req_splitter: flush slot of stream %0d freed that was never counted", s);

    a_busy_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) stream_busy_count[s] != '1)
    else $error("gfr_req_splitter: busy count of stream %0d wrapped", s);
  end
`endif

endmodule
