// Egress packer

module gfr_egress
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type eg_user_t = gfr_eg_user_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned DATA_BYTES = CFG.data_bytes,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned LANES = cfg_lanes(CFG),
    localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG)),
    localparam int unsigned FUNCS = CFG.funcs
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Read life cycle
    input logic             issue_valid,
    input gfr_issue_t       issue,
    input logic             early_valid,
    input gfr_early_t       early,
    input logic       [1:0] done_valid,
    input gfr_done_t  [1:0] done,

    // Grants from the release sequencer
    input  logic       grant_valid,
    output logic       grant_ready,
    input  gfr_grant_t grant,

    // Buffer reads
    output logic [BANKS-1:0]                  brd_valid,
    output logic [BANKS-1:0][BANK_ADDR_W-1:0] brd_addr,
    input  logic [BANKS-1:0]                  brd_gnt,
    input  logic [BANKS-1:0]                  brd_busy,
    input  logic [BANKS-1:0]                  brd_rvalid,
    input  logic [BANKS-1:0][  DATA_BITS-1:0] brd_data,
    input  logic [BANKS-1:0][      LANES-1:0] brd_poison,

    // Output stream
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic     [ DATA_BITS-1:0] m_axis_tdata,
    output logic     [DATA_BYTES-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic     [   TDEST_W-1:0] m_axis_tdest,
    output eg_user_t                  m_axis_tuser,

    // Completion of reads and descriptors
    output logic                           eg_done_valid,
    output gfr_eg_done_t                   eg_done,
    output logic          [     FUNCS-1:0] func_busy,
    output logic                           desc_irq_valid,
    output logic          [MAX_FUNC_W-1:0] desc_irq_func,
    output gfr_evt_t                       evt,
    output gfr_evt_func_t                  evt_func,
    output logic                           guard_evt_valid,
    output logic          [MAX_FUNC_W-1:0] guard_evt_func,
    output logic                           guard_cap_valid,
    output gfr_pi_cap_t                    guard_cap,

    // Streams part way through a descriptor on the output
    output logic [CFG.streams-1:0] stream_open
);

  localparam int unsigned DB = DATA_BYTES;
  localparam int unsigned DB_W = $clog2(DB);
  localparam int unsigned KEEP_W = DB_W + 1;
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned BANK_W = clog2_min1(BANKS);
  localparam int unsigned BPB_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BPB_W;
  localparam int unsigned PLACE_W = BPB_W;
  localparam int unsigned ROW_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned ROW_INDEX_W = clog2_min1(ROW_BLOCKS);
  localparam int unsigned HB_W = HOST_BEATS_W;
  localparam int unsigned OFF_W = READ_LEN_W + 1;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned PEND_W = $clog2(OUT_DEPTH + 2);
  localparam int unsigned BUSY_W = 4;

  // Grant with everything the sequencer needs
  typedef struct packed {
    logic [STREAM_W-1:0]                stream;
    logic [SLOT_W-1:0]                  slot;
    logic [FUNC_W-1:0]                  func;
    logic                               read_last;
    logic [HB_W-1:0]                    first_beat;
    logic [HB_W-1:0]                    end_beat;
    logic [HB_W-1:0]                    skip_beat;
    logic [HB_W-1:0]                    final_beat;
    logic [DB_W-1:0]                    start;
    logic [DB_W-1:0]                    desc_off;
    logic [KEEP_W-1:0]                  final_end;
    logic                               lag;
    logic                               lone_beat;
    logic                               read_flush;
    logic                               flush;
    logic                               close;
    logic                               desc_last;
    logic [OFF_W-1:0]                   zero_base;
    logic [ERR_W-1:0]                   err;
    logic [USER_W-1:0]                  user;
    gfr_pi_t                            pi;
    logic                               irq_on_done;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
    logic [PLACE_W-1:0]                 place;
    logic [HB_W-1:0]                    first_pos;
    logic [BEAT_ADDR_W-1:0]             first_addr;
    logic [BEAT_ADDR_W-1:0]             pair_addr;
  } job_t;

  // One sequencer step: a pair of host beats, one host beat, a flush or the end of a job
  typedef struct packed {
    logic [STREAM_W-1:0]                stream;
    logic [HB_W-1:0]                    beat;
    logic                               use_residue;
    logic                               b_from_y;
    logic                               b_zero;
    logic                               write_residue;
    logic                               emit;
    logic                               x_read;
    logic                               y_read;
    logic [BANK_W-1:0]                  x_bank;
    logic [BANK_W-1:0]                  y_bank;
    logic                               is_flush;
    logic                               close;
    logic                               final_host;
    logic                               job_end;
    logic                               read_end;
    logic [HB_W-1:0]                    final_beat;
    logic [DB_W-1:0]                    start;
    logic [DB_W-1:0]                    desc_off;
    logic [KEEP_W-1:0]                  final_end;
    logic [OFF_W-1:0]                   zero_base;
    logic [ERR_W-1:0]                   err;
    logic [USER_W-1:0]                  user;
    gfr_pi_t                            pi;
    logic                               irq_on_done;
    logic [FUNC_W-1:0]                  func;
    logic [SLOT_W-1:0]                  slot;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
  } token_t;

  // Read or job that left the sequencer
  typedef struct packed {
    logic                               read_end;
    logic [STREAM_W-1:0]                stream;
    logic [SLOT_W-1:0]                  slot;
    logic [FUNC_W-1:0]                  func;
    logic [READ_BLOCKS_W-1:0]           nblocks;
    logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row;
  } end_t;

  // Grant intake
  logic                                 lookup_valid;
  job_t                                 new_job;
  logic                                 new_lag_only;
  logic                                 new_first_single;
  logic                                 new_first_read;
  logic                                 new_first_ends;
  logic                                 new_single;
  logic                                 new_rest_single;
  logic                                 grant_take;

  // First token taken in the lookup cycle
  logic                                 early_lag;
  logic                                 early_join;
  logic                                 early_request;
  logic                                 take_early;
  logic   [BEAT_ADDR_W-1:0]             early_addr;
  logic   [     BANK_W-1:0]             early_bank;
  token_t                               early_token;
  logic                                 join_valid;
  logic   [   STREAM_W-1:0]             join_stream;
  logic                                 join_same;
  job_t                                 push_job;

  // Job queue
  job_t                                 job_queue         [JOB_DEPTH];
  logic   [  JOB_DEPTH-1:0]             job_single;
  logic                                 push_single;
  logic                                 job_push;
  logic                                 job_pop;
  job_t                                 job;
  logic                                 job_empty;
  logic   [  JOB_CNT_W-1:0]             job_count;
  logic   [  JOB_CNT_W-1:0]             job_fill;
  logic                                 job_remove;
  logic                                 remove_second;

  // Second job, taken while the head waits for a bank
  job_t                                 alt;
  logic                                 alt_valid;
  logic                                 alt_single;
  logic                                 alt_need;
  logic   [     BANK_W-1:0]             alt_bank;
  logic                                 head_blocked;
  logic                                 alt_request;
  logic                                 take_alt;

  // Sequencer
  logic                                 seq_active;
  logic   [       HB_W-1:0]             seq_beat;
  logic   [       HB_W-1:0]             seq_pos;
  logic   [       HB_W-1:0]             cur_pos;
  logic   [BEAT_ADDR_W-1:0]             seq_addr;
  logic   [BEAT_ADDR_W-1:0]             single_after_addr;
  logic   [BEAT_ADDR_W-1:0]             pair_after_addr;
  logic   [       HB_W-1:0]             cur_beat;
  logic                                 host_left;
  logic                                 lag_beat;
  logic                                 pair_try;
  logic                                 x_need;
  logic                                 y_need;
  logic   [BEAT_ADDR_W-1:0]             x_addr;
  logic   [BEAT_ADDR_W-1:0]             y_addr;
  logic   [     BANK_W-1:0]             x_bank;
  logic   [     BANK_W-1:0]             y_bank;
  logic                                 space_ok;
  logic                                 x_request;
  logic                                 y_request;
  logic                                 x_ok;
  logic                                 y_ok;
  logic                                 take_pair;
  logic                                 take_single;
  logic                                 take_flush;
  logic                                 take_close;
  logic                                 take_none;
  logic                                 token_take;
  logic   [       HB_W-1:0]             after_beat;
  logic                                 token_job_end;
  token_t                               token;
  logic   [     PEND_W-1:0]             pending_out;
  logic                                 tk_valid;
  token_t                               tk;
  logic                                 tk_last;
  logic                                 beat_sent;

  // Release tracking
  logic                                 end_valid;
  end_t                                 end_token;
  logic   [      FUNCS-1:0][BUSY_W-1:0] busy_count;

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Look up each grant and build its job
  gfr_egress_intake #(
      .CFG      (CFG),
      .job_t    (job_t),
      .JOB_DEPTH(JOB_DEPTH)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .done_valid      (done_valid),
      .done            (done),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .grant_take      (grant_take),
      .job_count       (job_count),
      .lookup_valid    (lookup_valid),
      .new_job         (new_job),
      .new_lag_only    (new_lag_only),
      .new_first_single(new_first_single),
      .new_first_read  (new_first_read),
      .new_first_ends  (new_first_ends),
      .new_single      (new_single),
      .new_rest_single (new_rest_single)
  );

  // Take the first token of a new job in its lookup cycle while the job queue is empty, in two
  // cases. A first read that holds only the descriptor's first host beat goes as its lag token,
  // and the next grant of the stream then goes with host beat 0, which emits the descriptor's
  // first beat. Through the queue, the second grant of a pair that the release sequencer sends
  // back to back would leave a cycle late. Host beat 0 of a first read sits at the start beat of
  // the read's first block, so its address comes straight from the slot info.
  assign early_lag = lookup_valid && job_empty && new_lag_only;
  assign early_join = lookup_valid && job_empty && join_valid && join_same && new_first_single &&
      space_ok;
  assign early_addr = {new_job.row[0], new_job.place};
  assign early_bank = early_addr[BANK_W-1:0];
  assign early_request = (early_lag || early_join) && new_first_read;
  assign take_early = (early_lag || early_join) && (!new_first_read || !brd_busy[early_bank]);

  // Keep the stream of a lag token taken early until the next grant is looked up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid  <= 1'b0;
      join_stream <= '0;
    end else if (lookup_valid) begin
      join_valid  <= take_early && early_lag;
      join_stream <= new_job.stream;
    end
  end

  // Compare each taken grant's stream with the join stream that its lookup will meet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_same <= 1'b0;
    end else if (grant_take) begin
      join_same <= grant.stream[STREAM_W-1:0] == (lookup_valid ? new_job.stream : join_stream);
    end
  end

  // Queue the rest of a job whose first token was taken early
  always_comb begin
    push_job = new_job;
    if (take_early) begin
      push_job.first_beat = HB_W'(1);
      push_job.first_pos  = HB_W'(new_job.place) + HB_W'(1);
      push_job.first_addr = new_job.pair_addr;
    end
  end

  assign job_push = lookup_valid && !(take_early && new_first_ends);

  // Tell from a job's fields whether it leaves in one token reading one host beat
  function automatic logic single_of(
      input logic close, input logic flush, input logic lone_beat, input logic blocks,
      input logic lag, input logic [HB_W-1:0] first_beat, input logic [HB_W-1:0] end_beat,
      input logic [HB_W-1:0] skip_beat);
    return !close && !flush && !lone_beat && blocks && (end_beat == first_beat + HB_W'(1)) &&
        !(lag && (first_beat == '0)) && (first_beat < skip_beat);
  endfunction

  // Mark such a job as it is pushed, so that the take of the second job compares nothing on its
  // late path. The intake flags the job both whole and without its first token, from registered
  // beat facts, and the early take only picks one.
  assign push_single = take_early ? new_rest_single : new_single;

  // Keep jobs in a shift queue, so that the second one can leave ahead of the head
  assign job = job_queue[0];
  assign alt = job_queue[1];
  assign job_empty = job_count == '0;
  assign alt_valid = job_count >= JOB_CNT_W'(2);
  assign job_remove = job_pop || take_alt;
  assign remove_second = take_alt;
  assign job_fill = job_count - JOB_CNT_W'(job_remove);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count <= '0;
    end else begin
      job_count <= job_fill + JOB_CNT_W'(job_push);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < JOB_DEPTH; i++) begin
      if (job_push && (job_fill == JOB_CNT_W'(i))) begin
        job_queue[i]  <= push_job;
        job_single[i] <= push_single;
      end else if (job_remove && (i >= int'(remove_second)) && (i + 1 < JOB_DEPTH)) begin
        job_queue[i]  <= job_queue[(i+1)%JOB_DEPTH];
        job_single[i] <= job_single[(i+1)%JOB_DEPTH];
      end
    end
  end

  // Widen a row to the message format
  function automatic gfr_block_row_t widen_row(input logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row);
    gfr_block_row_t widened;
    widened = '0;
    for (int unsigned k = 0; k < ROW_BLOCKS; k++) begin
      widened[k] = MAX_BLOCK_W'(row[k]);
    end
    return widened;
  endfunction

  // Locate a position of the block list. Host beat v of a read sits at position v + place.
  function automatic logic [BEAT_ADDR_W-1:0] beat_address(
      input logic [ROW_BLOCKS-1:0][BLOCK_W-1:0] row, input logic [HB_W-1:0] pos);
    logic [ROW_INDEX_W-1:0] index;
    index = ROW_INDEX_W'(pos >> BPB_W);
    return {row[index], pos[BPB_W-1:0]};
  endfunction

  assign cur_beat = seq_active ? seq_beat : job.first_beat;
  assign cur_pos = seq_active ? seq_pos : job.first_pos;
  assign host_left = cur_beat < job.end_beat;
  assign lag_beat = job.lag && (cur_beat == '0);
  assign pair_try = host_left && lag_beat && (job.end_beat >= HB_W'(2));
  assign x_need = host_left && (cur_beat < job.skip_beat);
  assign y_need = pair_try && (job.skip_beat >= HB_W'(2));
  assign x_addr = seq_active ? seq_addr : job.first_addr;
  assign y_addr = job.pair_addr;
  assign x_bank = x_addr[BANK_W-1:0];
  assign y_bank = y_addr[BANK_W-1:0];

  // Reserve output room for every beat in flight. Bank data cannot be held back once read, so a
  // token that emits a beat starts only while the output queue and register have room for it.
  assign space_ok = 32'(pending_out) < OUT_DEPTH + 1;

  // Request banks. A lag beat alone needs no output room.
  assign x_request = !job_empty && x_need && (lag_beat || space_ok);
  assign y_request = !job_empty && y_need && space_ok;

  // Address banks beyond the one read, because only the valid bits select. Every bank not read by
  // the head job has the address of host beat 0 of the job in lookup, so a read taken in the
  // lookup cycle waits only for its valid bit. The second job's read gives every bank its
  // address, which leaves the late decision to take it as the last select.
  always_comb begin
    brd_valid = '0;
    for (int b = 0; b < BANKS; b++) begin
      brd_addr[b] = early_addr[BEAT_ADDR_W-1:BANK_W];
    end
    if (early_request) begin
      brd_valid[early_bank] = 1'b1;
    end
    if (alt_request) begin
      brd_valid[alt_bank] = 1'b1;
    end else if (x_request) begin
      brd_valid[x_bank] = 1'b1;
    end
    if (y_request && !alt_request) begin
      brd_valid[y_bank] = 1'b1;
    end
    if (x_request) begin
      brd_addr[x_bank] = x_addr[BEAT_ADDR_W-1:BANK_W];
    end
    if (y_request) begin
      brd_addr[y_bank] = y_addr[BEAT_ADDR_W-1:BANK_W];
    end
    if (alt_request) begin
      for (int b = 0; b < BANKS; b++) begin
        brd_addr[b] = alt.first_addr[BEAT_ADDR_W-1:BANK_W];
      end
    end
  end

  // Let the second job go first while a write holds the bank of the head's next host beat. Only
  // a job of another stream that leaves in one token qualifies, so the order within a stream is
  // kept and the head's sequencer state is left alone. A lone beat waits its turn, because its
  // token fields would hang more loads on the late bank request.
  assign head_blocked = x_request && brd_busy[x_bank];
  assign alt_need = alt.first_beat < alt.skip_beat;
  assign alt_bank = alt.first_addr[BANK_W-1:0];
  assign alt_single = alt_valid && job_single[1] && (alt.stream != job.stream);
  assign alt_request = head_blocked && alt_single && space_ok && !brd_busy[alt_bank];

  // Take the second job on the busy flags alone. A bank grants every read while it is not busy,
  // and leaving the grant out keeps it off the enables of the job queue.
  assign take_alt = alt_request;

  // Take a token when its banks are not busy. A bank grants every read while it is not busy, so
  // the busy flags, which leave the banks' registers, stand in for the grants that follow the
  // request. The grants are only checked against them.
  assign x_ok = !x_need || (x_request && !brd_busy[x_bank]);
  assign y_ok = !y_need || (y_request && !brd_busy[y_bank]);
  assign take_pair = !job_empty && pair_try && x_ok && y_ok && space_ok;
  assign take_single = !job_empty && host_left && !take_pair && x_ok && (lag_beat || space_ok);
  assign take_flush = !job_empty && !host_left && job.flush && space_ok;
  assign take_close = !job_empty && job.close && space_ok;
  assign take_none = !job_empty && !host_left && !job.flush && !job.close;
  assign token_take = take_pair || take_single || take_flush || take_close || take_none;
  assign after_beat = cur_beat + (take_pair ? HB_W'(2) : HB_W'(1));

  // Address the next host beat ahead of the bank grant, which arrives late in the cycle
  assign single_after_addr = beat_address(job.row, cur_pos + HB_W'(1));
  assign pair_after_addr = beat_address(job.row, HB_W'(job.place) + HB_W'(2));
  assign token_job_end = take_flush || take_close || take_none ||
      ((take_pair || take_single) && (after_beat == job.end_beat) && !job.flush);
  assign job_pop = token_take && token_job_end;

  always_comb begin
    logic residue_used;
    residue_used = job.desc_off != '0;
    token.stream = job.stream;
    token.beat = cur_beat;
    token.use_residue = (take_single && residue_used && !lag_beat && !job.lone_beat) || take_flush;
    token.b_from_y = take_pair;
    token.b_zero = take_flush || take_close || job.lone_beat;
    token.write_residue = ((take_pair || take_single) && residue_used) || take_close;
    token.emit = take_pair || (take_single && !lag_beat) || take_flush || take_close;
    token.x_read = (take_pair || take_single) && x_need;
    token.y_read = take_pair && y_need;
    token.x_bank = x_bank;
    token.y_bank = y_bank;
    token.is_flush = take_flush || job.lone_beat;
    token.close = take_close;
    token.final_host = job.desc_last && !job.read_flush &&
        ((take_pair ? HB_W'(1) : cur_beat) == job.final_beat);
    token.job_end = token_job_end;
    token.read_end = token_job_end && job.read_last;
    token.final_beat = job.final_beat;
    token.start = job.start;
    token.desc_off = job.desc_off;
    token.final_end = job.final_end;
    token.zero_base = job.zero_base;
    token.err = job.err;
    token.user = job.user;
    token.pi = job.pi;
    token.irq_on_done = job.irq_on_done;
    token.func = job.func;
    token.slot = job.slot;
    token.nblocks = job.nblocks;
    token.row = job.row;

    // Build the second job's single token
    if (take_alt) begin
      token = '{
          stream: alt.stream,
          beat: alt.first_beat,
          use_residue: alt.desc_off != '0,
          b_from_y: 1'b0,
          b_zero: 1'b0,
          write_residue: alt.desc_off != '0,
          emit: 1'b1,
          x_read: alt_need,
          y_read: 1'b0,
          x_bank: alt_bank,
          y_bank: '0,
          is_flush: 1'b0,
          close: 1'b0,
          final_host: alt.desc_last && !alt.read_flush && (alt.first_beat == alt.final_beat),
          job_end: 1'b1,
          read_end: alt.read_last,
          final_beat: alt.final_beat,
          start: alt.start,
          desc_off: alt.desc_off,
          final_end: alt.final_end,
          zero_base: alt.zero_base,
          err: alt.err,
          user: alt.user,
          pi: alt.pi,
          irq_on_done: alt.irq_on_done,
          func: alt.func,
          slot: alt.slot,
          nblocks: alt.nblocks,
          row: alt.row
      };
    end
    if (take_early) begin
      token = early_token;
    end
  end

  // Build the single token of host beat 0 of the job in lookup
  assign early_token = '{
          stream: new_job.stream,
          beat: '0,
          use_residue: !new_job.lag && (new_job.desc_off != '0),
          b_from_y: 1'b0,
          b_zero: 1'b0,
          write_residue: new_job.desc_off != '0,
          emit: !new_job.lag,
          x_read: new_first_read,
          y_read: 1'b0,
          x_bank: early_bank,
          y_bank: '0,
          is_flush: 1'b0,
          close: 1'b0,
          final_host: new_job.desc_last && !new_job.read_flush && (new_job.final_beat == '0),
          job_end: new_first_ends,
          read_end: new_first_ends && new_job.read_last,
          final_beat: new_job.final_beat,
          start: new_job.start,
          desc_off: new_job.desc_off,
          final_end: new_job.final_end,
          zero_base: new_job.zero_base,
          err: new_job.err,
          user: new_job.user,
          pi: new_job.pi,
          irq_on_done: new_job.irq_on_done,
          func: new_job.func,
          slot: new_job.slot,
          nblocks: new_job.nblocks,
          row: new_job.row
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active  <= 1'b0;
      seq_beat    <= '0;
      seq_pos     <= '0;
      seq_addr    <= '0;
      pending_out <= '0;
      tk_valid    <= 1'b0;
      tk          <= '0;
    end else begin
      if (token_take) begin
        seq_active <= !token_job_end;
        seq_beat   <= after_beat;
        seq_pos    <= cur_pos + (take_pair ? HB_W'(2) : HB_W'(1));
        seq_addr   <= take_pair ? pair_after_addr : single_after_addr;
      end
      pending_out <= pending_out + PEND_W'((token_take || take_alt || take_early) && token.emit)
          - PEND_W'(beat_sent);
      tk_valid <= token_take || take_alt || take_early;
      if (token_take || take_alt || take_early) begin
        tk <= token;
      end
    end
  end

  // Mask, mix, rotate and send
  logic [FUNC_W-1:0] beat_func;
  logic              beat_close;

  gfr_egress_pack #(
      .CFG      (CFG),
      .eg_user_t(eg_user_t)
  ) u_pack (
      .clk                (clk),
      .rst_n              (rst_n),
      .token_valid        (tk_valid),
      .token_stream       (tk.stream),
      .token_beat         (tk.beat),
      .token_use_residue  (tk.use_residue),
      .token_b_from_y     (tk.b_from_y),
      .token_b_zero       (tk.b_zero),
      .token_write_residue(tk.write_residue),
      .token_emit         (tk.emit),
      .token_x_read       (tk.x_read),
      .token_y_read       (tk.y_read),
      .token_x_bank       (tk.x_bank),
      .token_y_bank       (tk.y_bank),
      .token_is_flush     (tk.is_flush),
      .token_close        (tk.close),
      .token_final_host   (tk.final_host),
      .token_final_beat   (tk.final_beat),
      .token_start        (tk.start),
      .token_desc_off     (tk.desc_off),
      .token_final_end    (tk.final_end),
      .token_zero_base    (tk.zero_base),
      .token_err          (tk.err),
      .token_user         (tk.user),
      .token_pi           (tk.pi),
      .token_irq_on_done  (tk.irq_on_done),
      .token_func         (tk.func),
      .brd_rvalid         (brd_rvalid),
      .brd_data           (brd_data),
      .brd_poison         (brd_poison),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tdest       (m_axis_tdest),
      .m_axis_tuser       (m_axis_tuser),
      .beat_sent          (beat_sent),
      .beat_func          (beat_func),
      .beat_close         (beat_close),
      .desc_irq_valid     (desc_irq_valid),
      .desc_irq_func      (desc_irq_func),
      .evt                (evt),
      .evt_func           (evt_func),
      .guard_evt_valid    (guard_evt_valid),
      .guard_evt_func     (guard_evt_func),
      .guard_cap_valid    (guard_cap_valid),
      .guard_cap          (guard_cap)
  );

  // Release the read once its last host beat is out of the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid     <= 1'b0;
      end_token     <= '0;
      eg_done_valid <= 1'b0;
      eg_done       <= '0;
    end else begin
      end_valid <= tk_valid && tk.job_end && !tk.close;
      if (tk_valid && tk.job_end) begin
        end_token <= '{
            read_end: tk.read_end,
            stream: tk.stream,
            slot: tk.slot,
            func: tk.func,
            nblocks: tk.nblocks,
            row: tk.row
        };
      end
      eg_done_valid <= end_valid && end_token.read_end;
      if (end_valid && end_token.read_end) begin
        eg_done.slot    <= MAX_SLOT_W'(end_token.slot);
        eg_done.stream  <= MAX_STREAM_W'(end_token.stream);
        eg_done.func    <= MAX_FUNC_W'(end_token.func);
        eg_done.nblocks <= end_token.nblocks;
        eg_done.row     <= widen_row(end_token.row);
      end
    end
  end

  // Count grants of each function inside the egress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        logic add;
        logic sub;
        add = grant_take && !grant.close && (grant.func[FUNC_W-1:0] == FUNC_W'(f));
        sub = end_valid && (end_token.func == FUNC_W'(f));
        busy_count[f] <= busy_count[f] + BUSY_W'(add) - BUSY_W'(sub);
      end
    end
  end

  // Count beats of each function between the sequencer and the port
  // A job ends in the sequencer while its last beats can still wait behind a low m_axis_tready,
  // so the function stays busy until they leave. Null beats are left out, because the reset
  // that they close does not wait for them.
  logic [FUNCS-1:0][PEND_W-1:0] beats_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        logic add;
        logic sub;
        add = (token_take || take_alt || take_early) && token.emit && !token.close &&
            (token.func == FUNC_W'(f));
        sub = beat_sent && !beat_close && (beat_func == FUNC_W'(f));
        beats_left[f] <= beats_left[f] + PEND_W'(add) - PEND_W'(sub);
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      func_busy[f] = (busy_count[f] != '0) || (beats_left[f] != '0);
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{early_valid, early};

  // Fields of the second job that a one-token job leaves alone
  logic unused_alt;
  assign unused_alt = ^alt;

  // Track streams part way through a descriptor. A beat is counted when its token enters the
  // datapath rather than when it leaves, so the flag is already exact when the function's grants
  // have finished, even while beats wait in the output queue behind a low m_axis_tready.
  assign tk_last = tk.close || tk.is_flush || tk.final_host;

  // Close a stream as soon as its null beat is taken. The reset that follows a taken close must
  // not find the stream open while the null beat waits for output room.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open <= '0;
    end else begin
      if (tk_valid && tk.emit) begin
        stream_open[tk.stream] <= !tk_last;
      end
      if (grant_take && grant.close) begin
        stream_open[grant.stream[STREAM_W-1:0]] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Reads without blocks and null beats never read the buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_empty && (job.close || (job.nblocks == '0)) |-> !x_request && !y_request);

  // A null beat makes no eg_done
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_valid && tk.close |-> tk.emit && tk.job_end && !tk.read_end);

  // Queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> int'(job_fill) < JOB_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) int'(job_count) <= JOB_DEPTH);

  // The second job leaves alone, one token of another stream, while the head's bank is held
  assert property (@(posedge clk) disable iff (!rst_n) take_alt |-> !token_take);
  assert property (@(posedge clk) disable iff (!rst_n)
      take_alt |-> head_blocked && alt_valid && (alt.stream != job.stream));

  // A bank that is not busy grants every read asked of it
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        brd_valid[b] |-> (brd_gnt[b] == !brd_busy[b]));
  end
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_out) <= OUT_DEPTH + 1);

  // A lone beat is the whole read, taken in one token that emits the flush
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_empty && job.lone_beat |->
      (job.first_beat == '0) && (job.end_beat == HB_W'(1)) && job.read_last && job.read_flush &&
      !job.lag && !job.flush && !job.close);
  assert property (@(posedge clk) disable iff (!rst_n)
      token_take && job.lone_beat |-> take_single && token_job_end && token.emit);

  // A token taken in the lookup cycle is the only token of its cycle. The grant that joins an
  // early lag token is the next read of its descriptor, and its job never reaches the queue
  // with host beat 0 left.
  assert property (@(posedge clk) disable iff (!rst_n) take_early |-> !token_take && !take_alt);
  assert property (@(posedge clk) disable iff (!rst_n)
      early_join |-> (new_job.desc_off != '0) && !new_job.lag && !new_job.lone_beat);
  assert property (@(posedge clk) disable iff (!rst_n)
      take_early && job_push |-> !early_lag && (push_job.first_beat <= push_job.end_beat) &&
      ((push_job.first_beat < push_job.end_beat) || push_job.flush));

  // A pushed job's single flag is its own, and the stream compare made at the grant holds in lookup
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> push_single == single_of(
      push_job.close,
      push_job.flush,
      push_job.lone_beat,
      push_job.nblocks != '0,
      push_job.lag,
      push_job.first_beat,
      push_job.end_beat,
      push_job.skip_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> join_same == (new_job.stream == join_stream));

  // Every queued job's single flag is its own
  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_single_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(job_count) > j |-> job_single[j] == single_of(
        job_queue[j].close,
        job_queue[j].flush,
        job_queue[j].lone_beat,
        job_queue[j].nblocks != '0,
        job_queue[j].lag,
        job_queue[j].first_beat,
        job_queue[j].end_beat,
        job_queue[j].skip_beat
    ));
  end

  // No job is left with nothing to send
  assert property (@(posedge clk) disable iff (!rst_n) token_take |-> !take_none);

  // Every bank read sits at its host beat's position, each position in its own block
  logic [HB_W-1:0] x_check_pos;
  logic [HB_W-1:0] y_check_pos;

  assign x_check_pos = cur_beat + HB_W'(job.place);
  assign y_check_pos = HB_W'(1) + HB_W'(job.place);

  assert property (@(posedge clk) disable iff (!rst_n)
      !job_empty && host_left |->
      (x_addr == {job.row[ROW_INDEX_W'(x_check_pos >> BPB_W)], x_check_pos[BPB_W-1:0]}));
  assert property (@(posedge clk) disable iff (!rst_n)
      y_request |->
      (y_addr == {job.row[ROW_INDEX_W'(y_check_pos >> BPB_W)], y_check_pos[BPB_W-1:0]}));

  assert property (@(posedge clk) disable iff (!rst_n)
      early_request |-> (early_addr == new_job.first_addr));

  assert property (@(posedge clk) disable iff (!rst_n)
      alt_request |-> (alt.first_addr ==
      {alt.row[ROW_INDEX_W'(alt.first_pos >> BPB_W)], alt.first_pos[BPB_W-1:0]}));

  // Two host beats of a pair sit in different banks
  assert property (@(posedge clk) disable iff (!rst_n) x_request && y_request |-> x_bank != y_bank);

  // Function grant counters never wrap
  for (genvar f = 0; f < FUNCS; f++) begin : g_busy_checks
    assert property (@(posedge clk) disable iff (!rst_n) busy_count[f] != '1);
    assert property (@(posedge clk) disable iff (!rst_n) 32'(beats_left[f]) <= OUT_DEPTH + 1);

    // A data beat at the port keeps its function busy
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && (m_axis_tkeep != '0) && (beat_func == FUNC_W'(f)) |-> func_busy[f]);
  end
`endif

endmodule
