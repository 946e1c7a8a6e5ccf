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
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  func_free_valid,
    input  logic [MAX_FUNC_W-1:0] func_free_func,
    input  logic                  slot_free_valid,
    input  gfr_slot_free_t        slot_free,
    // verilator lint_on UNUSEDSIGNAL
    output logic [   STREAMS-1:0] split_stream_busy,
    output logic                  ri_cancel_valid,
    output gfr_reissue_t          ri_cancel,
    output logic                  alloc_tag
);

  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned BLOCK_SHIFT = $clog2(CFG.block_bytes);
  localparam int unsigned CUT_DEPTH = 8;
  localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1);
  localparam int unsigned ROOM_W = QUOTA_W + 2;
  localparam int unsigned TAG_INFL_W = 5;
  localparam int unsigned BLK_INFL_W = 8;
  localparam int unsigned BUSY_W = 5;
  localparam int unsigned FLUSH_PHASE_W = 6;
  localparam int unsigned RELEASE_DELAY = 2;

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

  // Progress of a stream
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOADING,
    ST_READY,
    ST_RECUT
  } stream_state_e;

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
  // The pending read of a stream is cut one read ahead, so a pick needs no arithmetic on
  // the stream's address and the block count is known for the quota check.
  stream_state_e [      STREAMS-1:0]                      st_state;
  logic          [      STREAMS-1:0][     READ_LEN_W-1:0] st_len;
  logic          [      STREAMS-1:0][     DESC_LEN_W-1:0] st_after;
  logic          [      STREAMS-1:0][  READ_BLOCKS_W-1:0] st_nblocks;
  logic          [      STREAMS-1:0]                      st_first;
  logic          [      STREAMS-1:0]                      st_last;
  logic          [      STREAMS-1:0][    MRRS_CODE_W-1:0] st_mrrs;

  // Reservations not yet seen in the pools' counts
  logic          [        FUNCS-1:0][     TAG_INFL_W-1:0] tag_infl;
  logic          [        FUNCS-1:0][     BLK_INFL_W-1:0] func_blk_infl;
  logic          [      STREAMS-1:0][     BLK_INFL_W-1:0] stream_blk_infl;
  logic          [        FUNCS-1:0][         BUSY_W-1:0] held;

  // Stage registers
  logic                                                   p1_valid;
  pick_kind_e                                             p1_kind;
  logic                                                   p1_flush;
  logic                                                   p1_pop;
  logic          [     STREAM_W-1:0]                      p1_stream;
  logic          [       FUNC_W-1:0]                      p1_func;
  logic          [READ_BLOCKS_W-1:0]                      p1_nblocks;

  // Cut stages
  logic          [              1:0]                      cut_reads;

  // Back-end status
  logic          [  CUT_COUNT_W-1:0]                      cut_count;
  logic                                                   np_ok;
  logic                                                   start_valid;
  logic                                                   cancel_valid;
  logic          [       FUNC_W-1:0]                      head_func;
  logic          [     STREAM_W-1:0]                      head_stream;
  logic          [READ_BLOCKS_W-1:0]                      head_nblocks;
  logic                                                   head_flush;
  logic                                                   fire_valid;
  logic          [       FUNC_W-1:0]                      fire_func;
  logic          [        FUNCS-1:0]                      reissue_busy;

  // Function checks
  // Headroom and settings reach the pick from registers. Headroom is registered from the next
  // reservation counts, so it is exact for the next pick. A quota, limit or MRRS changed in the
  // last cycle is not yet in them, so its function or stream waits for one cycle. A held
  // function is not picked at all, while its reads already picked go on and drain.
  logic          [        FUNCS-1:0]                      func_ok;
  logic          [        FUNCS-1:0]                      func_live_q;
  logic          [        FUNCS-1:0][    MRRS_CODE_W-1:0] mrrs_q;
  logic          [      STREAMS-1:0][         FUNC_W-1:0] st_func_q;
  logic          [      STREAMS-1:0]                      st_enable_q;
  logic          [      STREAMS-1:0]                      mrrs_ok_q;
  logic          [      STREAMS-1:0][    MRRS_CODE_W-1:0] st_mrrs_next;
  logic          [        FUNCS-1:0]                      tag_ok_q;
  logic          [        FUNCS-1:0][MAX_READ_BLOCKS-1:0] func_fit_q;
  logic          [        FUNCS-1:0][        QUOTA_W-1:0] tag_quota_q;
  logic          [        FUNCS-1:0][        QUOTA_W-1:0] blk_quota_q;
  logic          [      STREAMS-1:0][         ROOM_W-1:0] stream_room_q;
  logic          [      STREAMS-1:0][        QUOTA_W-1:0] limit_q;
  logic          [        FUNCS-1:0][      TIMEOUT_W-1:0] timeout_q;
  logic          [        FUNCS-1:0][     TAG_INFL_W-1:0] tag_infl_next;
  logic          [        FUNCS-1:0][     BLK_INFL_W-1:0] func_blk_infl_next;
  logic          [      STREAMS-1:0][     BLK_INFL_W-1:0] stream_blk_infl_next;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_ok[f] = func_live_q[f] && !func_hold[f] && !(p1_valid && (p1_func == FUNC_W'(f))) &&
          (func_cfg[f].tag_quota == tag_quota_q[f]) &&
          (func_cfg[f].blk_quota == blk_quota_q[f]) && (func_cfg[f].mrrs == mrrs_q[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ok_q      <= '0;
      func_fit_q    <= '0;
      tag_quota_q   <= '0;
      blk_quota_q   <= '0;
      stream_room_q <= '0;
      limit_q       <= '0;
      func_live_q   <= '0;
      mrrs_q        <= '0;
      st_func_q     <= '0;
      st_enable_q   <= '0;
      mrrs_ok_q     <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        logic [ROOM_W-1:0] room;
        room = ROOM_W'(func_cfg[f].blk_quota) - ROOM_W'(func_blks_used[f]) -
            ROOM_W'(func_blk_infl_next[f]);
        for (int k = 0; k < MAX_READ_BLOCKS; k++) begin
          func_fit_q[f][k] <= !room[ROOM_W-1] && (room > ROOM_W'(k));
        end
        tag_ok_q[f] <= (ROOM_W'(func_tags_used[f]) + ROOM_W'(tag_infl_next[f])) <
            ROOM_W'(func_cfg[f].tag_quota);
        tag_quota_q[f] <= func_cfg[f].tag_quota;
        blk_quota_q[f] <= func_cfg[f].blk_quota;
        mrrs_q[f] <= func_cfg[f].mrrs;
        func_live_q[f] <= func_cfg[f].enable && !func_quiesce[f];
      end
      for (int s = 0; s < STREAMS; s++) begin
        logic [FUNC_W-1:0] f;
        f = stream_cfg[s].func[FUNC_W-1:0];
        stream_room_q[s] <= ROOM_W'(stream_cfg[s].blk_limit) - ROOM_W'(stream_blks_used[s]) -
            ROOM_W'(stream_blk_infl_next[s]);
        limit_q[s] <= stream_cfg[s].blk_limit;
        st_func_q[s] <= f;
        st_enable_q[s] <= stream_cfg[s].enable;
        mrrs_ok_q[s] <= st_mrrs_next[s] == func_cfg[f].mrrs;
      end
    end
  end

  // Stamp the timeout as it was in the pick cycle, so a commit in that cycle leaves the read
  // entirely under the old settings.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        timeout_q[f] <= func_cfg[f].timeout_us;
      end
    end
  end

  // Global checks
  logic [              2:0] front_reads;
  logic                     room_ok;
  logic                     recut_free;
  logic                     recut_busy;
  logic [FLUSH_PHASE_W-1:0] flush_phase;

  assign front_reads = 3'(p1_valid && (p1_kind == PICK_READ)) + 3'(cut_reads);
  assign room_ok = (32'(cut_count) + 32'(front_reads)) < CUT_DEPTH;
  assign recut_free = !recut_busy && !(p1_valid && (p1_kind == PICK_RECUT));

  // Stream eligibility
  logic       [STREAMS-1:0] eligible;
  pick_kind_e [STREAMS-1:0] kind;
  logic       [STREAMS-1:0] pop_with;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FUNC_W-1:0] f;
      logic              enabled;
      logic              mrrs_ok;
      logic              fits;
      logic              read_ok;
      logic              flush_ok;

      f = st_func_q[s];
      enabled = all_init_done && st_enable_q[s] && func_ok[f];
      mrrs_ok = mrrs_ok_q[s];
      fits = (st_nblocks[s] != '0) &&
          func_fit_q[f][st_nblocks[s][READ_BLOCKS_W-2:0]-(READ_BLOCKS_W-1)'(1)] &&
          !stream_room_q[s][ROOM_W-1] && (stream_room_q[s] >= ROOM_W'(st_nblocks[s])) &&
          (stream_cfg[s].blk_limit == limit_q[s]);
      read_ok = !stream_halted[s] && tag_ok_q[f] && fits && np_ok;
      flush_ok = stream_halted[s] && (flush_phase == FLUSH_PHASE_W'(s));

      kind[s] = PICK_READ;
      eligible[s] = 1'b0;
      if (st_state[s] == ST_IDLE) begin
        kind[s] = PICK_POP;
        eligible[s] = enabled && q_nonempty[s];
      end else if ((st_state[s] == ST_READY) && !mrrs_ok) begin
        kind[s] = PICK_RECUT;
        eligible[s] = enabled && recut_free;
      end else if (st_state[s] == ST_READY) begin
        eligible[s] = enabled && room_ok && slot_avail && tag_avail && (read_ok || flush_ok);
      end
      pop_with[s] = (kind[s] == PICK_POP) ||
          ((kind[s] == PICK_READ) && st_last[s] && q_nonempty[s]);
    end
  end

  // Pick a stream
  logic [ STREAMS-1:0] pick_gnt;
  logic [STREAM_W-1:0] pick_idx;
  logic                pick_valid;

  gfr_rr_arb #(
      .N(STREAMS)
  ) u_pick_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .advance  (pick_valid),
      .gnt      (pick_gnt),
      .gnt_idx  (pick_idx),
      .gnt_valid(pick_valid)
  );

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
      p1_valid    <= 1'b0;
      p1_kind     <= PICK_READ;
      p1_flush    <= 1'b0;
      p1_pop      <= 1'b0;
      p1_stream   <= '0;
      p1_func     <= '0;
      p1_nblocks  <= '0;
      flush_phase <= '0;
    end else begin
      p1_valid    <= pick_valid;
      p1_kind     <= pick_kind;
      p1_flush    <= |(pick_gnt & stream_halted);
      p1_pop      <= |(pick_gnt & pop_with);
      p1_stream   <= pick_idx;
      p1_func     <= pick_func;
      p1_nblocks  <= pick_nblocks;
      flush_phase <= flush_phase + FLUSH_PHASE_W'(1);
    end
  end

  // Advance the picked stream
  // The next read starts on an MRRS boundary of the code the stream was cut with, so it is
  // the smaller of that MRRS and what is left.
  logic                     read_go;
  logic                     recut_go;
  logic [   READ_LEN_W-1:0] cur_len;
  logic [   DESC_LEN_W-1:0] cur_after;
  logic [READ_BLOCKS_W-1:0] cur_nblocks;
  logic                     cur_first;
  logic                     cur_last;
  logic [  MRRS_CODE_W-1:0] cur_mrrs;
  logic [   READ_LEN_W-1:0] cur_mrrs_bytes;
  logic                     after_full;
  logic [   READ_LEN_W-1:0] next_len;
  logic [   DESC_LEN_W-1:0] next_after;
  logic                     next_last;
  logic [READ_BLOCKS_W-1:0] next_nblocks;

  assign cur_len = st_len[p1_stream];
  assign cur_after = st_after[p1_stream];
  assign cur_nblocks = p1_nblocks;
  assign cur_first = st_first[p1_stream];
  assign cur_last = st_last[p1_stream];
  assign cur_mrrs = st_mrrs[p1_stream];
  assign cur_mrrs_bytes = mrrs_bytes(cur_mrrs);

  assign read_go = p1_valid && (p1_kind == PICK_READ);
  assign recut_go = p1_valid && (p1_kind == PICK_RECUT);
  assign after_full = cur_after >= DESC_LEN_W'(cur_mrrs_bytes);
  assign next_len = after_full ? cur_mrrs_bytes : cur_after[READ_LEN_W-1:0];
  assign next_last = cur_after <= DESC_LEN_W'(cur_mrrs_bytes);
  assign next_after = cur_after - DESC_LEN_W'(next_len);
  assign next_nblocks = blocks_of({1'b0, next_len});

  assign pop_valid = p1_valid && p1_pop;
  always_comb begin
    pop_stream = '0;
    pop_stream[STREAM_W-1:0] = p1_stream;
  end

  // Offsets, addresses and first cuts
  logic fin_valid;
  logic fin_recut;
  logic [STREAM_W-1:0] fin_stream;
  logic [READ_LEN_W-1:0] fin_len;
  logic [DESC_LEN_W-1:0] fin_after;
  logic [READ_BLOCKS_W-1:0] fin_nblocks;
  logic fin_first;
  logic fin_last;
  logic [MRRS_CODE_W-1:0] fin_mrrs;
  logic fin_drop;
  logic push_valid;
  cut_t push_read;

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
      .pick_func    (p1_func),
      .pick_flush   (p1_flush),
      .pick_len     (cur_len),
      .pick_nblocks (cur_nblocks),
      .pick_first   (cur_first),
      .pick_last    (cur_last),
      .pick_after   (cur_after),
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
      .fin_len      (fin_len),
      .fin_after    (fin_after),
      .fin_nblocks  (fin_nblocks),
      .fin_first    (fin_first),
      .fin_last     (fin_last),
      .fin_mrrs     (fin_mrrs)
  );

  assign fin_drop = func_quiesce[stream_cfg[fin_stream].func[FUNC_W-1:0]];

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      st_mrrs_next[s] = (fin_valid && (fin_stream == STREAM_W'(s))) ? fin_mrrs : st_mrrs[s];
    end
  end

  // Update stream progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state   <= {STREAMS{ST_IDLE}};
      st_len     <= '0;
      st_after   <= '0;
      st_nblocks <= '0;
      st_first   <= '0;
      st_last    <= '0;
      st_mrrs    <= '0;
      recut_busy <= 1'b0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic here_p1;
        logic here_fin;

        here_p1  = p1_valid && (p1_stream == STREAM_W'(s));
        here_fin = fin_valid && (fin_stream == STREAM_W'(s));

        if (here_p1 && (p1_kind == PICK_POP)) begin
          st_state[s] <= ST_LOADING;
        end else if (here_p1 && (p1_kind == PICK_RECUT)) begin
          st_state[s] <= ST_RECUT;
        end else if (here_p1 && cur_last) begin
          st_state[s] <= p1_pop ? ST_LOADING : ST_IDLE;
        end else if (here_p1) begin
          st_len[s]     <= next_len;
          st_after[s]   <= next_after;
          st_nblocks[s] <= next_nblocks;
          st_first[s]   <= 1'b0;
          st_last[s]    <= next_last;
        end else if (here_fin) begin
          st_state[s]   <= fin_drop ? ST_IDLE : ST_READY;
          st_len[s]     <= fin_len;
          st_after[s]   <= fin_after;
          st_nblocks[s] <= fin_nblocks;
          st_first[s]   <= fin_first;
          st_last[s]    <= fin_last;
          st_mrrs[s]    <= fin_mrrs;
        end else if ((st_state[s] == ST_READY) &&
                     func_quiesce[stream_cfg[s].func[FUNC_W-1:0]]) begin
          // Drop the rest of a descriptor when its function is reset
          st_state[s] <= ST_IDLE;
        end
      end
      if (recut_go) begin
        recut_busy <= 1'b1;
      end else if (fin_valid && fin_recut) begin
        recut_busy <= 1'b0;
      end
    end
  end

  // Reservation counts
  logic [RELEASE_DELAY-1:0]                    start_q;
  logic [RELEASE_DELAY-1:0][       FUNC_W-1:0] start_func_q;
  logic [RELEASE_DELAY-1:0][     STREAM_W-1:0] start_stream_q;
  logic [RELEASE_DELAY-1:0][READ_BLOCKS_W-1:0] start_nblocks_q;
  logic                                        charge_read;
  logic                                        release_valid;
  logic [       FUNC_W-1:0]                    release_func;
  logic [     STREAM_W-1:0]                    release_stream;
  logic [READ_BLOCKS_W-1:0]                    release_nblocks;

  assign charge_read = read_go && !p1_flush;

  // Keep a reservation here until the pools' counts, and the headroom registered from them,
  // have taken it over. The pools update their counts within two cycles of a take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q         <= '0;
      start_func_q    <= '0;
      start_stream_q  <= '0;
      start_nblocks_q <= '0;
    end else begin
      start_q[0]         <= start_valid && !head_flush;
      start_func_q[0]    <= head_func;
      start_stream_q[0]  <= head_stream;
      start_nblocks_q[0] <= head_nblocks;
      for (int i = 1; i < RELEASE_DELAY; i++) begin
        start_q[i]         <= start_q[i-1];
        start_func_q[i]    <= start_func_q[i-1];
        start_stream_q[i]  <= start_stream_q[i-1];
        start_nblocks_q[i] <= start_nblocks_q[i-1];
      end
    end
  end

  // Give back the reservation of a dropped read one cycle later, which only delays headroom
  logic                     cancel_q;
  logic [       FUNC_W-1:0] cancel_func_q;
  logic [     STREAM_W-1:0] cancel_stream_q;
  logic [READ_BLOCKS_W-1:0] cancel_nblocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q         <= 1'b0;
      cancel_func_q    <= '0;
      cancel_stream_q  <= '0;
      cancel_nblocks_q <= '0;
    end else begin
      cancel_q         <= cancel_valid && !head_flush;
      cancel_func_q    <= head_func;
      cancel_stream_q  <= head_stream;
      cancel_nblocks_q <= head_nblocks;
    end
  end

  assign release_valid = start_q[RELEASE_DELAY-1];
  assign release_func = start_func_q[RELEASE_DELAY-1];
  assign release_stream = start_stream_q[RELEASE_DELAY-1];
  assign release_nblocks = start_nblocks_q[RELEASE_DELAY-1];

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic add_here;
      logic release_here;
      logic cancel_here;

      add_here = charge_read && (p1_func == FUNC_W'(f));
      release_here = release_valid && (release_func == FUNC_W'(f));
      cancel_here = cancel_q && (cancel_func_q == FUNC_W'(f));

      tag_infl_next[f] = tag_infl[f] + TAG_INFL_W'(add_here) - TAG_INFL_W'(release_here) -
          TAG_INFL_W'(cancel_here);
      func_blk_infl_next[f] = func_blk_infl[f] + (add_here ? BLK_INFL_W'(cur_nblocks) : '0) -
          (release_here ? BLK_INFL_W'(release_nblocks) : '0) -
          (cancel_here ? BLK_INFL_W'(cancel_nblocks_q) : '0);
    end
    for (int s = 0; s < STREAMS; s++) begin
      logic add_here;
      logic release_here;
      logic cancel_here;

      add_here = charge_read && (p1_stream == STREAM_W'(s));
      release_here = release_valid && (release_stream == STREAM_W'(s));
      cancel_here = cancel_q && (cancel_stream_q == STREAM_W'(s));

      stream_blk_infl_next[s] = stream_blk_infl[s] +
          (add_here ? BLK_INFL_W'(cur_nblocks) : '0) -
          (release_here ? BLK_INFL_W'(release_nblocks) : '0) -
          (cancel_here ? BLK_INFL_W'(cancel_nblocks_q) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_infl        <= '0;
      func_blk_infl   <= '0;
      stream_blk_infl <= '0;
      held            <= '0;
    end else begin
      tag_infl        <= tag_infl_next;
      func_blk_infl   <= func_blk_infl_next;
      stream_blk_infl <= stream_blk_infl_next;
      for (int f = 0; f < FUNCS; f++) begin
        held[f] <= held[f] + BUSY_W'(read_go && (p1_func == FUNC_W'(f))) -
            BUSY_W'(fire_valid && (fire_func == FUNC_W'(f))) -
            BUSY_W'(cancel_valid && (head_func == FUNC_W'(f)));
      end
    end
  end

  // Commit and reset safe point
  // Under a hold, the reads of the function still to leave are at most the 8 of the cut queue
  // and its front stages, one collecting, 2 ready and one in the output register. With NP
  // credit, free blocks and a ready controller, each leaves at most 17 cycles after the one
  // ahead (16 blocks of a 4 KiB read one a cycle, plus its start), so busy falls within about
  // 220 cycles of the hold. A reissue sends a recorded read and uses no shadowed setting, so
  // only a function reset, which must cancel its reissues, waits for them.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_busy[f] = (p1_valid && (p1_kind == PICK_READ) && (p1_func == FUNC_W'(f))) ||
          (held[f] != '0) || (reissue_busy[f] && func_quiesce[f]);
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
      .push_valid      (push_valid),
      .push_read       (push_read),
      .cut_count       (cut_count),
      .tag_avail       (tag_avail),
      .slot_avail      (slot_avail),
      .tag_head        (tag_head),
      .slot_head       (slot_head),
      .alloc_valid     (alloc_valid),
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
      .issue_valid     (issue_valid),
      .issue           (issue),
      .start_valid     (start_valid),
      .cancel_valid    (cancel_valid),
      .head_func       (head_func),
      .head_stream     (head_stream),
      .head_nblocks    (head_nblocks),
      .head_flush      (head_flush),
      .fire_valid      (fire_valid),
      .fire_func       (fire_func),
      .reissue_busy    (reissue_busy),
      .evt             (evt),
      .evt_func        (evt_func)
  );

  // Stream abort and flush reads, not built yet
  assign split_stream_busy = '0;
  assign ri_cancel_valid   = 1'b0;
  assign ri_cancel         = '0;
  assign alloc_tag         = 1'b1;

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> q_nonempty[p1_stream])
  else $error("gfr_req_splitter: pop of empty stream %0d", p1_stream);

  a_load_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rd_valid |-> st_state[pop_rd_stream[STREAM_W-1:0]] == ST_LOADING)
  else $error("gfr_req_splitter: descriptor for stream %0d that did not pop", pop_rd_stream);

  a_no_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && fin_valid |-> p1_stream != fin_stream)
  else $error("gfr_req_splitter: pick and cut of stream %0d in one cycle", p1_stream);

  a_hold_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !func_hold[pick_func])
  else $error("gfr_req_splitter: stream %0d of held function %0d picked", pick_idx, pick_func);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(cut_count) + 32'(front_reads) <= CUT_DEPTH)
  else $error("gfr_req_splitter: more reads in flight than the cut queue holds");

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    a_counts_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(tag_infl[f]) <= CUT_DEPTH + 4) && (int'(held[f]) <= CUT_DEPTH + 8) &&
        (int'(func_blk_infl[f]) <= (CUT_DEPTH + 4) * MAX_READ_BLOCKS))
    else $error("gfr_req_splitter: reservation count of function %0d out of range", f);

    // A function held since two cycles back takes on no new read
    a_hold_no_growth :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        func_hold[f], 2
    ) |-> held[f] <= $past(
        held[f]
    ))
    else $error("gfr_req_splitter: held function %0d took on a read", f);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_stream_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(stream_blk_infl[s]) <= (CUT_DEPTH + 4) * MAX_READ_BLOCKS)
    else $error("gfr_req_splitter: block reservation of stream %0d out of range", s);
  end
`endif

endmodule
