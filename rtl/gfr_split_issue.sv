// Splitter issue stages

module gfr_split_issue
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type rd_req_t = gfr_rd_req_t,
    parameter type cut_t = gfr_rd_req_t,
    parameter int unsigned CUT_DEPTH = 8,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams),
    localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Live settings
    input gfr_func_cfg_t [  FUNCS-1:0] func_cfg,
    input logic          [  FUNCS-1:0] func_quiesce,
    input logic          [  FUNCS-1:0] func_quiesce_q,
    input logic          [STREAMS-1:0] stream_halted,
    input logic          [STREAMS-1:0] stream_halted_q,

    // Function free
    input logic                  func_free_valid,
    input logic [MAX_FUNC_W-1:0] func_free_func,

    // Cut reads from the front
    input  logic                   push_valid,
    input  cut_t                   push_read,
    output logic [CUT_COUNT_W-1:0] cut_count,

    // Tag and slot pools
    input  logic                     tag_avail,
    input  logic                     slot_avail,
    input  logic [MAX_TAG_IDX_W-1:0] tag_head,
    input  logic [   MAX_SLOT_W-1:0] slot_head,
    output logic                     tag_fetch,
    output logic                     slot_fetch,
    output logic                     alloc_valid,
    output logic                     alloc_tag,
    output logic [   MAX_FUNC_W-1:0] alloc_func,
    output logic [MAX_TAG_IDX_W-1:0] alloc_tag_idx,
    output logic [   MAX_SLOT_W-1:0] alloc_slot_idx,
    input  logic                     realloc_avail,
    input  logic [MAX_TAG_IDX_W-1:0] realloc_tag_head,
    output logic                     realloc_valid,
    output logic [   MAX_FUNC_W-1:0] realloc_func,
    output logic [   MAX_SLOT_W-1:0] realloc_slot,

    // Block pool
    input  logic                     blk_avail,
    input  logic [  MAX_BLOCK_W-1:0] blk_head,
    output logic                     blk_fetch,
    output logic                     blk_take,
    output logic [   MAX_FUNC_W-1:0] blk_take_func,
    output logic [  MAX_BLOCK_W-1:0] blk_take_idx,
    output logic                     charge_valid,
    output logic [   MAX_FUNC_W-1:0] charge_func,
    output logic [ MAX_STREAM_W-1:0] charge_stream,
    output logic [READ_BLOCKS_W-1:0] charge_count,

    // Controller
    input  logic    [  NP_CREDIT_W-1:0] np_credit_limit,
    output logic                        np_ok,
    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output rd_req_t                     rd_req,
    output logic                        accept_valid,
    output logic    [MAX_TAG_IDX_W-1:0] accept_tag,
    output logic    [    TIMEOUT_W-1:0] accept_timeout,

    // Reissue requests and cancels
    input  logic         reissue_valid,
    input  gfr_reissue_t reissue,
    output logic         ri_cancel_valid,
    output gfr_reissue_t ri_cancel,

    // Issue broadcast, a copy for each unit and one for the splitter
    output logic       [ISSUE_COPIES-1:0] issue_valid,
    output gfr_issue_t [ISSUE_COPIES-1:0] issue,
    output logic                          own_issue_valid,
    output gfr_issue_t                    own_issue,
    output logic                          convert_pending,
    output logic       [    STREAM_W-1:0] convert_stream,

    // Accounting back to the front
    output logic                                  start_valid,
    output logic                                  cancel_valid,
    output logic [       FUNC_W-1:0]              head_func,
    output logic [     STREAM_W-1:0]              head_stream,
    output logic [READ_BLOCKS_W-1:0]              head_nblocks,
    output logic                                  head_flush,
    output logic                                  fire_valid,
    output logic [       FUNC_W-1:0]              fire_func,
    output logic [        FUNCS-1:0]              reissue_busy,
    output logic [        FUNCS-1:0][QUOTA_W-1:0] reissue_untagged,
    input  logic [        FUNCS-1:0]              func_two_reads,
    output logic                                  ri_drop_valid,
    output logic [     STREAM_W-1:0]              ri_drop_stream,

    // Reads of each function in the cut queue
    output logic [FUNCS-1:0][CUT_COUNT_W-1:0] func_queued,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(TAGS);
  localparam int unsigned READY_DEPTH = 2;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned NP_WINDOW = 128;
  localparam int PAGE_BYTES = 1 << PAGE_BITS;

  // Read with everything reserved
  typedef struct packed {
    cut_t                     read;
    logic [MAX_TAG_IDX_W-1:0] tag;
    logic [MAX_SLOT_W-1:0]    slot;
    gfr_block_row_t           row;
    logic                     dead;
  } ready_t;

  // Cut queue
  cut_t head_read;
  logic cut_empty;
  logic cut_full;
  logic head_valid;
  logic head_pop;

  gfr_fifo #(
      .T    (cut_t),
      .DEPTH(CUT_DEPTH)
  ) u_cut_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_valid),
      .din  (push_read),
      .pop  (head_pop),
      .dout (head_read),
      .empty(cut_empty),
      .full (cut_full),
      .count(cut_count)
  );

  assign head_valid = !cut_empty;
  assign head_func = head_read.func[FUNC_W-1:0];
  assign head_stream = head_read.stream[STREAM_W-1:0];
  assign head_nblocks = head_read.nblocks;

  // Keep the head's function and flush flag in a register
  // The start and cancel decisions, and every pool and count behind them, read the head's
  // function one-hot and its flush flag from here, because the queue's read pointer select
  // ahead of them missed the clock. A copy of both is kept for each entry, and the next head is
  // picked from it with only the pop left to select.
  typedef struct packed {
    logic             flush;
    logic [FUNCS-1:0] func_sel;
  } head_tag_t;

  localparam int unsigned CUT_PTR_W = clog2_min1(CUT_DEPTH);

  head_tag_t [CUT_DEPTH-1:0] tag_entries;
  logic      [CUT_PTR_W-1:0] tag_write_ptr;
  logic      [CUT_PTR_W-1:0] tag_read_ptr;
  head_tag_t                 push_tag;
  head_tag_t                 head_tag;
  head_tag_t                 head_tag_next;

  function automatic logic [CUT_PTR_W-1:0] next_cut_ptr(input logic [CUT_PTR_W-1:0] ptr);
    return (ptr == CUT_PTR_W'(CUT_DEPTH - 1)) ? '0 : ptr + CUT_PTR_W'(1);
  endfunction

  assign push_tag.flush = push_read.flush;
  assign push_tag.func_sel = FUNCS'(1) << push_read.func[FUNC_W-1:0];

  always_comb begin
    if (head_pop) begin
      head_tag_next = (32'(cut_count) > 1) ? tag_entries[next_cut_ptr(tag_read_ptr)] : push_tag;
    end else begin
      head_tag_next = (cut_count != '0) ? head_tag : push_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_ptr <= '0;
      tag_read_ptr  <= '0;
      head_tag      <= '0;
    end else begin
      if (push_valid && !cut_full) begin
        tag_write_ptr <= next_cut_ptr(tag_write_ptr);
      end
      if (head_pop && !cut_empty) begin
        tag_read_ptr <= next_cut_ptr(tag_read_ptr);
      end
      head_tag <= head_tag_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && !cut_full) begin
      tag_entries[tag_write_ptr] <= push_tag;
    end
  end

  assign head_flush = head_tag.flush;

  // Count each function's reads in the cut queue
  // A function reset does not wait for these reads, because they hold no tag, slot or block
  // yet. The ones still queued at its free step are dropped when they reach the head, which
  // can be after the reset has ended.
  logic [FUNCS-1:0][CUT_COUNT_W-1:0] drop_left;
  logic [FUNCS-1:0]                  func_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_queued <= '0;
      drop_left   <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        logic [CUT_COUNT_W-1:0] queued_next;
        logic                   popped;
        popped = head_pop && head_tag.func_sel[f];
        queued_next = func_queued[f] +
            CUT_COUNT_W'(push_valid && (push_read.func[FUNC_W-1:0] == FUNC_W'(f))) -
            CUT_COUNT_W'(popped);
        func_queued[f] <= queued_next;
        if (func_free_valid && (func_free_func == MAX_FUNC_W'(f))) begin
          drop_left[f] <= queued_next;
        end else if (popped && (drop_left[f] != '0)) begin
          drop_left[f] <= drop_left[f] - CUT_COUNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_drop[f] = func_quiesce_q[f] || (drop_left[f] != '0);
    end
  end

  // Prefetch tags, slots and blocks
  // Each queue takes from its pool on registered room alone, and the entries it holds belong to
  // no function until a read takes them, so the start and collect decisions below read only
  // registers of the splitter.
  logic                     tag_ready;
  logic                     slot_ready;
  logic                     blk_ready;
  logic [MAX_TAG_IDX_W-1:0] tag_next;
  logic [   MAX_SLOT_W-1:0] slot_next;
  logic [  MAX_BLOCK_W-1:0] blk_next;
  logic                     tag_take;

  gfr_split_prefetch #(
      .WIDTH(MAX_TAG_IDX_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_tag_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (tag_avail),
      .pool_head(tag_head),
      .fetch    (tag_fetch),
      .take     (tag_take),
      .ready    (tag_ready),
      .head     (tag_next)
  );

  gfr_split_prefetch #(
      .WIDTH(MAX_SLOT_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_slot_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (slot_avail),
      .pool_head(slot_head),
      .fetch    (slot_fetch),
      .take     (alloc_valid),
      .ready    (slot_ready),
      .head     (slot_next)
  );

  gfr_split_prefetch #(
      .WIDTH(MAX_BLOCK_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_blk_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (blk_avail),
      .pool_head(blk_head),
      .fetch    (blk_fetch),
      .take     (blk_take),
      .ready    (blk_ready),
      .head     (blk_next)
  );

  // Reserve slot, tag and blocks
  // A read of a function being reset, or queued at its last free step, is dropped here unless
  // it already holds its tag. A flush read takes a slot only.
  logic collect_valid;
  cut_t collect_read;
  logic [MAX_TAG_IDX_W-1:0] collect_tag;
  logic [MAX_SLOT_W-1:0] collect_slot;
  logic [READ_BLOCKS_W-1:0] collect_taken;
  gfr_block_row_t collect_row;
  logic collect_free;
  logic collect_leave;
  logic ready_full;
  logic ready_empty;

  assign cancel_valid = head_valid && |(head_tag.func_sel & func_drop);
  assign start_valid = head_valid && !cancel_valid && collect_free && slot_ready &&
      (tag_ready || head_tag.flush);
  assign head_pop = cancel_valid || start_valid;

  assign alloc_valid = start_valid;
  assign alloc_tag = !head_tag.flush;
  assign alloc_func = head_read.func;
  assign alloc_tag_idx = tag_next;
  assign alloc_slot_idx = slot_next;
  assign tag_take = start_valid && !head_tag.flush;
  assign charge_valid = start_valid && !head_tag.flush;
  assign charge_func = head_read.func;
  assign charge_stream = head_read.stream;
  assign charge_count = head_read.nblocks;

  // Collect blocks, one a cycle
  // The last block is taken only when the ready queue has room, so the read leaves in the
  // same cycle and the next read starts collecting at once.
  logic           need_block;
  logic           last_block;
  logic           take_block;
  logic           collect_dead;
  gfr_block_row_t row_next;

  assign need_block = collect_taken != collect_read.nblocks;
  assign last_block = need_block && (collect_taken + READ_BLOCKS_W'(1) == collect_read.nblocks);
  assign take_block = collect_valid && need_block && !collect_dead && blk_ready &&
      (!last_block || !ready_full);
  assign collect_leave = collect_valid &&
      (((!need_block || collect_dead) && !ready_full) || (take_block && last_block));
  assign collect_free = !collect_valid || collect_leave;

  // Stop collecting for a function in reset
  // Its read leaves with the blocks it already holds and is converted at the ready head. The
  // reset waits for this read, and the blocks it still lacks can be held by the function
  // itself, which frees them only at the end of the reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_dead <= 1'b0;
    end else begin
      collect_dead <= !collect_free && func_quiesce[collect_read.func[FUNC_W-1:0]];
    end
  end

  assign blk_take = take_block;
  assign blk_take_func = collect_read.func;
  assign blk_take_idx = blk_next;

  always_comb begin
    row_next = collect_row;
    if (take_block) begin
      row_next[collect_taken[READ_BLOCKS_W-2:0]] = blk_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid <= 1'b0;
      collect_taken <= '0;
    end else begin
      if (start_valid) begin
        collect_valid <= 1'b1;
        collect_taken <= '0;
      end else if (collect_leave) begin
        collect_valid <= 1'b0;
      end else if (take_block) begin
        collect_taken <= collect_taken + READ_BLOCKS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      collect_read <= head_read;
      collect_tag  <= tag_next;
      collect_slot <= slot_next;
      collect_row  <= '0;
    end else if (take_block) begin
      collect_row <= row_next;
    end
  end

  // Ready queue
  ready_t ready_in;
  ready_t ready_head;
  logic ready_pop;
  logic [$clog2(READY_DEPTH + 1)-1:0] ready_count;

  // Count only the blocks a stopped read holds
  // Its row names block 0 past them, and every free of the read goes by this count, so those
  // entries never reach the pool.
  always_comb begin
    ready_in.read = collect_read;
    ready_in.tag  = collect_tag;
    ready_in.slot = collect_slot;
    ready_in.row  = row_next;
    ready_in.dead = collect_dead && need_block;
    if (ready_in.dead) begin
      ready_in.read.nblocks = collect_taken;
    end
  end

  gfr_fifo #(
      .T    (ready_t),
      .DEPTH(READY_DEPTH)
  ) u_ready_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (collect_leave),
      .din  (ready_in),
      .pop  (ready_pop),
      .dout (ready_head),
      .empty(ready_empty),
      .full (ready_full),
      .count(ready_count)
  );

  // Start beat of the ready head
  // Mix a free-running LFSR into the block bits, because the free-block queue is refilled in
  // egress order and the block number alone repeats with the stream pattern.
  localparam int unsigned BPB_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned BANK_W = $clog2(CFG.banks);
  localparam int unsigned SPREAD_SHIFT = (BANK_W > BPB_W) ? BANK_W - BPB_W : 0;
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

  logic [      LFSR_W-1:0] lfsr;
  logic [HOST_BEATS_W-1:0] ready_room;
  logic [       BPB_W-1:0] ready_slack;
  logic [       BPB_W-1:0] ready_spread;
  logic [ MAX_PLACE_W-1:0] ready_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= LFSR_W'(1);
    end else begin
      lfsr <= (lfsr >> 1) ^ (lfsr[0] ? LFSR_TAPS : '0);
    end
  end

  assign ready_room = (HOST_BEATS_W'(ready_head.read.nblocks) << BPB_W)
      - ready_head.read.host_beats;
  assign ready_slack = ready_room[BPB_W-1:0];
  assign ready_spread = BPB_W'(ready_head.row[0] >> SPREAD_SHIFT) ^ lfsr[BPB_W-1:0];
  assign ready_place = (ready_head.read.flush || ready_head.dead) ? '0 : place_start(
      MAX_PLACE_W'(ready_slack), MAX_PLACE_W'(ready_spread)
  );

  // Reissues
  logic                     ri_send_valid;
  logic                     reissue_load;
  logic [MAX_TAG_IDX_W-1:0] ri_tag;
  logic [   MAX_SLOT_W-1:0] ri_slot;
  logic [       ADDR_W-1:0] ri_addr;
  logic [   READ_LEN_W-1:0] ri_length;
  logic [    TIMEOUT_W-1:0] ri_timeout;
  logic [ MAX_STREAM_W-1:0] ri_stream;
  logic [   MAX_FUNC_W-1:0] ri_func;
  logic [       FUNC_W-1:0] record_func;
  logic                     fire;
  logic                     out_reissue;
  logic [       FUNC_W-1:0] out_func;
  logic                     ri_room;
  logic                     ri_claim;

  assign record_func = ri_func[FUNC_W-1:0];

  gfr_split_reissue #(
      .CFG(CFG)
  ) u_reissue (
      .clk             (clk),
      .rst_n           (rst_n),
      .func_quiesce    (func_quiesce),
      .stream_halted   (stream_halted),
      .reissue_valid   (reissue_valid),
      .reissue         (reissue),
      .record_we       (start_valid),
      .record_slot     (slot_next[SLOT_W-1:0]),
      .record_addr     (head_read.addr),
      .record_length   (head_read.length),
      .record_timeout  (head_read.timeout_us),
      .record_stream   (head_read.stream),
      .record_func     (head_read.func),
      .send_room       (ri_room),
      .send_claim      (ri_claim),
      .realloc_avail   (realloc_avail),
      .realloc_tag_head(realloc_tag_head),
      .realloc_valid   (realloc_valid),
      .realloc_func    (realloc_func),
      .realloc_slot    (realloc_slot),
      .send_valid      (ri_send_valid),
      .send_take       (reissue_load),
      .send_tag        (ri_tag),
      .send_slot       (ri_slot),
      .send_addr       (ri_addr),
      .send_length     (ri_length),
      .send_timeout    (ri_timeout),
      .send_stream     (ri_stream),
      .send_func       (ri_func),
      .sent_valid      (fire && out_reissue),
      .sent_func       (out_func),
      .drop_valid      (ri_drop_valid),
      .drop_stream     (ri_drop_stream),
      .ri_cancel_valid (ri_cancel_valid),
      .ri_cancel       (ri_cancel),
      .reissue_busy    (reissue_busy),
      .reissue_untagged(reissue_untagged)
  );

  // Non-posted credit
  // The credit check of the pick leaves a register, because every stream's eligibility waits
  // for it. It is worked out from the arriving limit and the consumed count with and without
  // the read sent in this cycle, which only selects one of the two.
  logic [NP_CREDIT_W-1:0] np_limit_q;
  logic [NP_CREDIT_W-1:0] np_consumed;
  logic [NP_CREDIT_W-1:0] np_room;
  logic [NP_CREDIT_W-1:0] np_room_kept;
  logic [NP_CREDIT_W-1:0] np_room_spent;
  logic                   np_ok_q;

  function automatic logic credit_ok(input logic [NP_CREDIT_W-1:0] room);
    return (room != '0) && (int'(room) <= NP_WINDOW);
  endfunction

  assign np_room       = np_limit_q - np_consumed;
  assign np_room_kept  = np_credit_limit - np_consumed;
  assign np_room_spent = np_credit_limit - np_consumed - NP_CREDIT_W'(1);
  assign np_ok         = np_ok_q;

  // Output register
  // A read or reissue that has not entered the request skid is broadcast as a flush when its
  // function is reset, and a read also when its stream halts. It keeps its tag and blocks,
  // which the reset or its release frees, so neither waits for NP credit or skid room.
  logic                          out_valid;
  logic                          out_flush;
  logic       [    STREAM_W-1:0] out_stream;
  gfr_issue_t                    out_issue;
  rd_req_t                       out_req;
  logic                          out_load;
  logic                          out_kill;
  logic       [      FUNC_W-1:0] ready_func;
  logic       [    STREAM_W-1:0] ready_stream;
  logic                          ready_halted;
  logic                          ready_dead;
  logic                          send_ok;
  logic       [SKID_COUNT_W-1:0] skid_count;
  logic                          out_pace;
  logic                          pace_load;

  // Send into the skid on registered credit and room only, so the controller's ready stays
  // off the broadcast
  assign send_ok = np_ok && (skid_count < SKID_COUNT_W'(SKID_DEPTH)) && !out_pace;
  assign fire = out_valid && (out_flush || send_ok);
  assign out_load = !out_valid || fire;
  assign reissue_load = out_load && ri_send_valid;
  assign ready_pop = out_load && !reissue_load && !ri_claim && !ready_empty;
  assign ready_func = ready_head.read.func[FUNC_W-1:0];
  assign ready_stream = ready_head.read.stream[STREAM_W-1:0];
  assign ready_halted = stream_halted[ready_stream];
  assign ready_dead = ready_head.read.flush || ready_halted || func_quiesce[ready_func];
  assign out_kill = out_valid && !out_flush && !send_ok &&
      (func_quiesce[out_func] || (!out_reissue && stream_halted[out_stream]));

  // Keep credit and skid room for a reissue about to take its tag
  // A reissue that takes its tag in cycle t is loaded in t+1 and enters the skid in t+2. No new
  // read is loaded from one cycle before the take on, so only the read now in the output
  // register can enter the skid ahead of it. Room for both is judged now, ignoring pops and
  // credit returns, which only add room.
  logic out_sends;
  logic ri_room_next;

  assign out_sends = out_valid && !out_flush;
  assign ri_room_next = ri_claim && (int'(np_room) <= NP_WINDOW) &&
      (out_sends ? ((np_room > NP_CREDIT_W'(1)) && (skid_count == '0)) :
                   ((np_room != '0) && (skid_count < SKID_COUNT_W'(SKID_DEPTH))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ri_room <= 1'b0;
    end else begin
      ri_room <= ri_room_next;
    end
  end

  // Space reads of a function near its quotas
  // The pick spaces them, but the cut queue, the block collect and the ready queue can close
  // the gap again. A read loaded behind one of its function entering the skid now waits one
  // cycle unless the function has room for two of its largest reads. Reissues take no new
  // quota and are not held.
  assign pace_load = ready_pop && fire && !out_flush && !out_reissue &&
      (out_func == ready_func) && !func_two_reads[ready_func];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_flush   <= 1'b0;
      out_reissue <= 1'b0;
      out_func    <= '0;
      out_stream  <= '0;
      out_pace    <= 1'b0;
      np_limit_q  <= '0;
      np_consumed <= '0;
      np_ok_q     <= 1'b0;
    end else begin
      np_limit_q <= np_credit_limit;
      out_pace   <= pace_load;
      if (fire && !out_flush) begin
        np_consumed <= np_consumed + NP_CREDIT_W'(1);
      end
      np_ok_q <= (fire && !out_flush) ? credit_ok(np_room_spent) : credit_ok(np_room_kept);
      if (reissue_load) begin
        out_valid   <= 1'b1;
        out_flush   <= func_quiesce[record_func];
        out_reissue <= 1'b1;
        out_func    <= record_func;
        out_stream  <= ri_stream[STREAM_W-1:0];
      end else if (ready_pop) begin
        out_valid   <= 1'b1;
        out_flush   <= ready_dead;
        out_reissue <= 1'b0;
        out_func    <= ready_func;
        out_stream  <= ready_stream;
      end else if (fire) begin
        out_valid <= 1'b0;
      end else if (out_kill) begin
        out_flush <= 1'b1;
      end
    end
  end

  // Next broadcast and request
  gfr_issue_t issue_next;
  rd_req_t    req_next;
  logic       issue_load;

  assign issue_load = reissue_load || ready_pop;

  always_comb begin
    issue_next = '0;
    req_next   = '0;
    if (reissue_load) begin
      issue_next.reissue    = 1'b1;
      issue_next.flush      = func_quiesce[record_func];
      issue_next.has_tag    = 1'b1;
      issue_next.tag        = ri_tag;
      issue_next.slot       = ri_slot;
      issue_next.stream     = ri_stream;
      issue_next.func       = ri_func;
      issue_next.addr_lo    = ri_addr[PAGE_BITS-1:0];
      issue_next.length     = ri_length;
      issue_next.timeout_us = ri_timeout;
      req_next.tag          = WIRE_TAG_W'(TAG_BASE) + WIRE_TAG_W'(ri_tag);
      req_next.addr         = ri_addr;
      req_next.length       = ri_length;
      req_next.req_id       = func_cfg[record_func].req_id;
      req_next.func         = ri_func;
    end else if (ready_pop) begin
      issue_next.flush       = ready_dead;
      issue_next.has_tag     = !ready_head.read.flush;
      issue_next.tag         = ready_head.tag;
      issue_next.slot        = ready_head.slot;
      issue_next.stream      = ready_head.read.stream;
      issue_next.func        = ready_head.read.func;
      issue_next.addr_lo     = ready_head.read.addr[PAGE_BITS-1:0];
      issue_next.length      = ready_head.read.length;
      issue_next.host_beats  = ready_head.read.host_beats;
      issue_next.out_beats   = ready_head.read.out_beats;
      issue_next.nblocks     = ready_head.read.nblocks;
      issue_next.place       = ready_place;
      issue_next.desc_off    = ready_head.read.desc_off;
      issue_next.desc_first  = ready_head.read.desc_first;
      issue_next.desc_last   = ready_head.read.desc_last;
      issue_next.irq_on_done = ready_head.read.irq_on_done;
      issue_next.user        = ready_head.read.user;
      issue_next.pi          = ready_head.read.pi;
      issue_next.timeout_us  = ready_head.read.timeout_us;
      issue_next.row         = ready_head.row;
      req_next.tag           = WIRE_TAG_W'(TAG_BASE) + WIRE_TAG_W'(ready_head.tag);
      req_next.addr          = ready_head.read.addr;
      req_next.length        = ready_head.read.length;
      req_next.req_id        = func_cfg[ready_func].req_id;
      req_next.func          = ready_head.read.func;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      out_issue <= issue_next;
      out_req   <= req_next;
    end else if (!fire && out_kill) begin
      out_issue.flush <= 1'b1;
    end
  end

  // Copies of the broadcast
  // Each unit that takes the issue gets a register of its own, loaded in the same cycle from the
  // same logic as out_issue, because one register would drive a net of thousands of loads across
  // the die (the slot field alone feeds per-slot decodes in several units). Keep stops synthesis
  // from merging the copies back into one.
  (* keep *)logic       copy_valid[ISSUE_COPIES];
  (* keep *)gfr_issue_t copy_issue[ISSUE_COPIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < ISSUE_COPIES; c++) begin
        copy_valid[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < ISSUE_COPIES; c++) begin
        if (issue_load) begin
          copy_valid[c] <= 1'b1;
        end else if (fire) begin
          copy_valid[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < ISSUE_COPIES; c++) begin
      if (issue_load) begin
        copy_issue[c] <= issue_next;
      end else if (!fire && out_kill) begin
        copy_issue[c].flush <= 1'b1;
      end
    end
  end

  // Fire each copy as the output register fires
  always_comb begin
    for (int c = 0; c < ISSUE_COPIES; c++) begin
      issue_valid[c] = copy_valid[c] && (copy_issue[c].flush || send_ok);
      issue[c] = copy_issue[c];
    end
  end

  // Request skid
  typedef struct packed {
    rd_req_t                  req;
    logic [MAX_TAG_IDX_W-1:0] tag;
    logic [TIMEOUT_W-1:0]     timeout_us;
  } skid_t;

  skid_t [  SKID_DEPTH-1:0] skid;
  skid_t                    skid_in;
  logic                     skid_push;
  logic                     skid_pop;
  logic  [SKID_COUNT_W-1:0] skid_kept;

  assign skid_push = fire && !out_flush;
  assign skid_pop = rd_req_valid && rd_req_ready;
  assign skid_kept = skid_count - SKID_COUNT_W'(skid_pop);
  assign skid_in.req = out_req;
  assign skid_in.tag = out_issue.tag;
  assign skid_in.timeout_us = out_issue.timeout_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count <= '0;
    end else begin
      skid_count <= skid_kept + SKID_COUNT_W'(skid_push);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      skid[0] <= skid[1];
    end
    if (skid_push) begin
      skid[skid_kept[0]] <= skid_in;
    end
  end

  assign rd_req_valid = skid_count != '0;
  assign rd_req = skid[0].req;

  // Report each acceptance a cycle later, for the deadline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_valid   <= 1'b0;
      accept_tag     <= '0;
      accept_timeout <= '0;
    end else begin
      accept_valid <= skid_pop;
      if (skid_pop) begin
        accept_tag     <= skid[0].tag;
        accept_timeout <= skid[0].timeout_us;
      end
    end
  end

  assign own_issue_valid = fire;
  assign own_issue = out_issue;
  assign fire_valid = fire && !out_reissue;
  assign fire_func = out_func;

  // Flag a read that is broadcast as a flush in this cycle, from registers only
  assign convert_pending = out_valid && out_flush && out_issue.has_tag && !out_issue.reissue;
  assign convert_stream = out_stream;

  // Events
  logic [MAX_FUNC_W-1:0] out_func_full;

  always_comb begin
    out_func_full = '0;
    out_func_full[FUNC_W-1:0] = out_func;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt      <= '0;
      evt_func <= '0;
    end else begin
      evt                         <= '0;
      evt_func                    <= '0;
      evt.read_issued             <= fire && !out_flush && !out_reissue;
      evt.read_reissued           <= fire && !out_flush && out_reissue;
      evt_func[EVT_READ_ISSUED]   <= out_func_full;
      evt_func[EVT_READ_REISSUED] <= out_func_full;
    end
  end

`ifndef SYNTHESIS
  // Function and room of the last new read to enter the skid
  logic              entered_read_q;
  logic [FUNC_W-1:0] entered_func_q;
  logic              entered_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_read_q <= 1'b0;
      entered_func_q <= '0;
      entered_room_q <= 1'b0;
    end else begin
      entered_read_q <= skid_push && !out_reissue;
      entered_func_q <= out_func;
      entered_room_q <= func_two_reads[out_func];
    end
  end

  a_pace :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_push && !out_reissue && entered_read_q && (entered_func_q == out_func) |->
      entered_room_q)
  else
    $error(
        "gfr_split_issue: function %0d entered the skid twice in a row near its quotas", out_func
    );

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("gfr_split_issue: read request changed while stalled");

  a_cut_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !cut_full)
  else $error("gfr_split_issue: cut queue overflow");

  a_np_window :
  assert property (@(posedge clk) disable iff (!rst_n) int'(np_room) <= NP_WINDOW)
  else
    $error(
        "gfr_split_issue: credit limit %0d more than %0d ahead of %0d sent",
        np_limit_q,
        NP_WINDOW,
        np_consumed
    );

  a_head_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_empty |-> (head_tag.flush == head_read.flush) &&
      (head_tag.func_sel == (FUNCS'(1) << head_read.func[FUNC_W-1:0])))
  else $error("gfr_split_issue: registered head of the cut queue disagrees with its entry");

  a_np_ok :
  assert property (@(posedge clk) disable iff (!rst_n) np_ok == credit_ok(np_room))
  else $error("gfr_split_issue: registered credit check disagrees with %0d credits", np_room);

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> slot_ready && (tag_ready || !alloc_tag))
  else $error("gfr_split_issue: allocation without a prefetched tag and slot");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) blk_take |-> blk_ready)
  else $error("gfr_split_issue: block taken from an empty prefetch queue");

  a_fetch_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tag_fetch || tag_avail) && (!slot_fetch || slot_avail) && (!blk_fetch || blk_avail))
  else $error("gfr_split_issue: fetch from a pool with nothing to give");

  a_take_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_take |-> collect_valid && !collect_read.flush && (collect_taken < collect_read.nblocks))
  else $error("gfr_split_issue: block taken beyond the charged count");

  a_flush_slot_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_issue_valid && own_issue.flush && !own_issue.has_tag |->
      !own_issue.reissue && (own_issue.nblocks == '0) && !skid_push)
  else
    $error(
        "gfr_split_issue: tagless flush read of stream %0d holds more than a slot", own_issue.stream
    );

  // A read enters the skid only if its function was not in reset in the cycle before, and,
  // unless it is a reissue, its stream was not halted
  a_enter_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_push |-> !func_quiesce_q[out_func] && (out_reissue || !stream_halted_q[out_stream]))
  else $error("gfr_split_issue: read of a function in reset or a halted stream sent");

  // A reissue holds its new tag for two cycles only, and never waits for room with it
  a_reissue_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ri_send_valid |-> reissue_load) and (out_valid && out_reissue |-> fire))
  else $error("gfr_split_issue: reissue of slot %0d waits while holding its tag", ri_slot);

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_push |-> (skid_count < SKID_COUNT_W'(SKID_DEPTH)) && np_ok)
  else $error("gfr_split_issue: read sent without skid room or NP credit");

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= SKID_COUNT_W'(SKID_DEPTH))
  else $error("gfr_split_issue: request skid past its depth");

  a_skid_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req.tag == WIRE_TAG_W'(TAG_BASE) + WIRE_TAG_W'(skid[0].tag))
  else $error("gfr_split_issue: skid entry's tag differs from its request");

  a_skid_tags_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_count == SKID_COUNT_W'(2)) |-> skid[0].tag != skid[1].tag)
  else $error("gfr_split_issue: one tag twice in the request skid");

  a_issue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_issue_valid |-> (own_issue.length != '0) &&
      (int'(own_issue.addr_lo) + int'(own_issue.length) <= PAGE_BYTES))
  else
    $error(
        "gfr_split_issue: read of %0d bytes at %h crosses a page",
        own_issue.length,
        own_issue.addr_lo
    );

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    a_drop_queued :
    assert property (@(posedge clk) disable iff (!rst_n) drop_left[f] <= func_queued[f])
    else $error("gfr_split_issue: function %0d drops more reads than it has queued", f);
  end

  a_dead_collect_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_valid && collect_dead |-> func_quiesce[collect_read.func[FUNC_W-1:0]])
  else $error("gfr_split_issue: collection stopped for a function not in reset");

  a_dead_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_leave && ready_in.dead |-> ready_in.read.nblocks < collect_read.nblocks)
  else $error("gfr_split_issue: stopped read counts blocks it never took");

  a_dead_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ready_pop && ready_head.dead |-> ready_dead)
  else $error("gfr_split_issue: read stopped short of its blocks broadcast as a normal read");

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_leave |-> int'(ready_count) < READY_DEPTH || ready_pop)
  else $error("gfr_split_issue: read left collection with the ready queue full");

  a_place_in_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_issue_valid && !own_issue.reissue && !own_issue.flush && (own_issue.nblocks != '0) |->
      (int'(own_issue.host_beats) + int'(own_issue.place)) <= (int'(own_issue.nblocks) << BPB_W))
  else $error("gfr_split_issue: start beat %0d runs past the read's blocks", own_issue.place);

  a_slack_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ready_empty && !ready_head.read.flush && !ready_head.dead |->
      int'(ready_room) < (1 << BPB_W))
  else
    $error(
        "gfr_split_issue: read of %0d host beats with %0d blocks has a spare block",
        ready_head.read.host_beats,
        ready_head.read.nblocks
    );

  a_issue_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_issue_valid && !own_issue.reissue && own_issue.has_tag && !own_issue.flush |->
      (own_issue.nblocks != '0) && (int'(own_issue.nblocks) <= cfg_read_blocks(
      CFG
  )))
  else $error("gfr_split_issue: read issued with %0d blocks", own_issue.nblocks);

  // Every copy fires and carries what the splitter's own register does
  for (genvar c = 0; c < ISSUE_COPIES; c++) begin : g_copy_check
    a_copy_agrees :
    assert property (@(posedge clk) disable iff (!rst_n)
        (issue_valid[c] == own_issue_valid) && (copy_valid[c] == out_valid) &&
        (!out_valid || (issue[c] == own_issue)))
    else $error("gfr_split_issue: broadcast copy %0d differs from the splitter's own", c);
  end
`endif

endmodule
