// Buffer block pool

module gfr_buf_alloc
  import gfr_pkg::*;
#(
    parameter  gfr_cfg_t    CFG     = GFR_CFG_LARGE,
    localparam int unsigned FUNCS   = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Only the function of each stream is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Prefetch into the splitter, and take from there
    output logic                   blk_avail,
    output logic [MAX_BLOCK_W-1:0] blk_head,
    input  logic                   blk_fetch,
    input  logic                   blk_take,
    input  logic [ MAX_FUNC_W-1:0] blk_take_func,
    input  logic [MAX_BLOCK_W-1:0] blk_take_idx,

    // Charge
    input  logic                                  charge_valid,
    input  logic [   MAX_FUNC_W-1:0]              charge_func,
    input  logic [ MAX_STREAM_W-1:0]              charge_stream,
    input  logic [READ_BLOCKS_W-1:0]              charge_count,
    output logic [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used,
    output logic [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used,

    // Free after egress, the slot is not needed here
    input logic         free_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input gfr_eg_done_t free,
    /* verilator lint_on UNUSEDSIGNAL */

    // Function reset
    input logic                  func_free_valid,
    input logic [MAX_FUNC_W-1:0] func_free_func
);

  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned BLK_W = clog2_min1(BLOCKS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Pool
  logic           [       BLOCKS-1:0]              release_mask;
  logic           [       BLOCKS-1:0]              row_mask;
  logic           [       BLOCKS-1:0]              owned_mask;
  logic           [        BLK_W-1:0]              head;
  logic           [      COUNT_W-1:0]              queued;
  logic           [      COUNT_W-1:0]              queued_next;
  logic           [       BLOCKS-1:0]              in_use;
  logic           [       BLOCKS-1:0][ FUNC_W-1:0] owner;
  logic           [       BLOCKS-1:0]              owned;
  logic           [        BLK_W-1:0]              take_at;

  // Registered requests
  logic                                            free_q_valid;
  logic           [       FUNC_W-1:0]              free_func_idx;
  logic           [     STREAM_W-1:0]              free_stream_idx;
  logic           [READ_BLOCKS_W-1:0]              free_nblocks;
  gfr_block_row_t                                  free_row;
  logic           [        FUNCS-1:0]              free_func_hit;
  logic           [      STREAMS-1:0]              free_stream_hit;
  logic                                            clear_valid;
  logic           [       FUNC_W-1:0]              clear_idx;
  logic           [        FUNCS-1:0]              func_clear;
  logic           [      STREAMS-1:0]              stream_clear;
  logic           [        FUNCS-1:0]              charge_func_hit;
  logic           [      STREAMS-1:0]              charge_stream_hit;
  logic           [READ_BLOCKS_W-1:0]              charge_q_count;

  // Counts
  logic           [       FUNC_W-1:0]              take_idx;
  logic           [       FUNC_W-1:0]              charge_idx;
  logic           [     STREAM_W-1:0]              charge_stream_idx;
  logic           [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used_d;
  logic           [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used_d;

  assign take_idx          = blk_take_func[FUNC_W-1:0];
  assign take_at           = blk_take_idx[BLK_W-1:0];
  assign charge_idx        = charge_func[FUNC_W-1:0];
  assign charge_stream_idx = charge_stream[STREAM_W-1:0];

  // Register charges and both kinds of free, which arrive late in the cycle and fan out widely,
  // with the counts they touch already decoded. They keep their order, since all take the same
  // delay, and a charge still lands no later than the take that follows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q_valid      <= 1'b0;
      free_func_idx     <= '0;
      free_stream_idx   <= '0;
      free_nblocks      <= '0;
      free_row          <= '0;
      free_func_hit     <= '0;
      free_stream_hit   <= '0;
      clear_valid       <= 1'b0;
      clear_idx         <= '0;
      func_clear        <= '0;
      stream_clear      <= '0;
      charge_func_hit   <= '0;
      charge_stream_hit <= '0;
      charge_q_count    <= '0;
    end else begin
      free_q_valid <= free_valid;
      if (free_valid) begin
        free_func_idx   <= free.func[FUNC_W-1:0];
        free_stream_idx <= free.stream[STREAM_W-1:0];
        free_nblocks    <= free.nblocks;
        free_row        <= free.row;
      end
      for (int f = 0; f < FUNCS; f++) begin
        free_func_hit[f]   <= free_valid && (free.func[FUNC_W-1:0] == FUNC_W'(f));
        func_clear[f]      <= func_free_valid && (func_free_func[FUNC_W-1:0] == FUNC_W'(f));
        charge_func_hit[f] <= charge_valid && (charge_idx == FUNC_W'(f));
      end
      for (int s = 0; s < STREAMS; s++) begin
        free_stream_hit[s] <= free_valid && (free.stream[STREAM_W-1:0] == STREAM_W'(s));
        stream_clear[s] <= func_free_valid &&
            (stream_cfg[s].func[FUNC_W-1:0] == func_free_func[FUNC_W-1:0]);
        charge_stream_hit[s] <= charge_valid && (charge_stream_idx == STREAM_W'(s));
      end
      clear_valid <= func_free_valid;
      clear_idx   <= func_free_func[FUNC_W-1:0];
      if (charge_valid) begin
        charge_q_count <= charge_count;
      end
    end
  end

  // Blocks of a finished read
  always_comb begin
    row_mask = '0;
    if (free_q_valid) begin
      for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
        if (READ_BLOCKS_W'(i) < free_nblocks) begin
          row_mask[free_row[i][BLK_W-1:0]] = 1'b1;
        end
      end
    end
  end

  // Blocks of a function under reset, leaving out those prefetched by the splitter
  always_comb begin
    owned_mask = '0;
    if (clear_valid) begin
      for (int b = 0; b < BLOCKS; b++) begin
        owned_mask[b] = owned[b] && (owner[b] == clear_idx);
      end
    end
  end

  assign release_mask = row_mask | owned_mask;

  // Free-block queue, one take a cycle so the second head is left open
  /* verilator lint_off PINCONNECTEMPTY */
  gfr_free_pool #(
      .ENTRIES    (BLOCKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_mask(release_mask),
      .take0       (blk_fetch),
      .take1       (1'b0),
      .head0       (head),
      .head1       (),
      .queued      (queued),
      .queued_next (queued_next),
      .in_use      (in_use)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Offer a block from a register, so the splitter's fetch starts early in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_avail <= 1'b0;
    end else begin
      blk_avail <= queued_next != '0;
    end
  end

  assign blk_head  = MAX_BLOCK_W'(head);

  // Record the owner of each taken block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner <= '0;
      owned <= '0;
    end else begin
      owned <= owned & ~release_mask;
      if (blk_take) begin
        owner[take_at] <= take_idx;
        owned[take_at] <= 1'b1;
      end
    end
  end

  // Raise init_done once the queue has filled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (queued == COUNT_W'(QUEUE_DEPTH)) begin
      init_done <= 1'b1;
    end
  end

  // Update counts, a reset clears before the same cycle's charge
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic [QUOTA_W-1:0] kept;
      kept = func_blks_used[f];
      if (func_clear[f]) begin
        kept = '0;
      end else if (free_func_hit[f]) begin
        kept = kept - QUOTA_W'(free_nblocks);
      end
      if (charge_func_hit[f]) begin
        kept = kept + QUOTA_W'(charge_q_count);
      end
      func_blks_used_d[f] = kept;
    end
    for (int s = 0; s < STREAMS; s++) begin
      logic [QUOTA_W-1:0] kept;
      kept = stream_blks_used[s];
      if (stream_clear[s]) begin
        kept = '0;
      end else if (free_stream_hit[s]) begin
        kept = kept - QUOTA_W'(free_nblocks);
      end
      if (charge_stream_hit[s]) begin
        kept = kept + QUOTA_W'(charge_q_count);
      end
      stream_blks_used_d[s] = kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_blks_used   <= '0;
      stream_blks_used <= '0;
    end else begin
      func_blks_used   <= func_blks_used_d;
      stream_blks_used <= stream_blks_used_d;
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned COUNT_LIMIT = 1 << QUOTA_W;

  logic index_in_range;

  logic counts_overflow;
  logic row_ok;
  logic owned_within_counts;

  // Check a charge never carries a count past its width
  always_comb begin
    counts_overflow = 1'b0;
    for (int f = 0; f < FUNCS; f++) begin
      int total;
      total = int'(func_blks_used[f]) + (charge_func_hit[f] ? int'(charge_q_count) : 0);
      if (!func_clear[f] && (total >= COUNT_LIMIT)) begin
        counts_overflow = 1'b1;
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      int total;
      total = int'(stream_blks_used[s]) + (charge_stream_hit[s] ? int'(charge_q_count) : 0);
      if (!stream_clear[s] && (total >= COUNT_LIMIT)) begin
        counts_overflow = 1'b1;
      end
    end
  end

  // Check each freed block is in use, owned by the freeing function and named once
  always_comb begin
    logic [BLK_W-1:0] block;
    row_ok = 1'b1;
    for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
      block = free_row[i][BLK_W-1:0];
      if (READ_BLOCKS_W'(i) < free_nblocks) begin
        if (((32'(free_row[i]) >> BLK_W) != 0) || !in_use[block] || !owned[block]) begin
          row_ok = 1'b0;
        end
        if (owner[block] != free_func_idx) begin
          row_ok = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (free_row[j] == free_row[i]) begin
            row_ok = 1'b0;
          end
        end
      end
    end
  end

  // Check no function owns more blocks than it is charged for
  always_comb begin
    int held[FUNCS];
    for (int f = 0; f < FUNCS; f++) begin
      held[f] = 0;
    end
    for (int b = 0; b < BLOCKS; b++) begin
      if (owned[b]) begin
        held[owner[b]]++;
      end
    end
    owned_within_counts = 1'b1;
    for (int f = 0; f < FUNCS; f++) begin
      if (held[f] > int'(func_blks_used[f])) begin
        owned_within_counts = 1'b0;
      end
    end
  end

  // Check index bits above the build's range are zero
  always_comb begin
    index_in_range = 1'b1;
    if (blk_take && ((32'(blk_take_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (charge_valid && ((32'(charge_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (charge_valid && ((32'(charge_stream) >> STREAM_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (free_valid && ((32'(free.func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (free_valid && ((32'(free.stream) >> STREAM_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (func_free_valid && ((32'(func_free_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
  end

  a_fetch_avail :
  assert property (@(posedge clk) disable iff (!rst_n) blk_fetch |-> blk_avail)
  else $error("gfr_buf_alloc: fetch with no block queued");

  a_fetched_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) blk_fetch |-> !in_use[head])
  else $error("gfr_buf_alloc: block %0d fetched while in use", head);

  // A read takes only a block prefetched by the splitter, one that no function owns yet
  a_take_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_take |-> in_use[take_at] && !owned[take_at] && ((32'(blk_take_idx) >> BLK_W) == 0))
  else $error("gfr_buf_alloc: block %0d taken that was not prefetched", take_at);

  a_owned_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (owned & ~in_use) == '0)
  else $error("gfr_buf_alloc: block owned while free");

  a_free_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_q_valid |-> (int'(free_nblocks) <= READ_BLOCKS) && row_ok)
  else $error("gfr_buf_alloc: free of a block that is free, repeated or another function's");

  a_func_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_q_valid && !func_clear[free_func_idx]) |->
      (func_blks_used[free_func_idx] >= QUOTA_W'(free_nblocks)))
  else $error("gfr_buf_alloc: function %0d block count underflow", free_func_idx);

  a_stream_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_q_valid && !stream_clear[free_stream_idx]) |->
      (stream_blks_used[free_stream_idx] >= QUOTA_W'(free_nblocks)))
  else $error("gfr_buf_alloc: stream %0d block count underflow", free_stream_idx);

  a_charge_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_overflow)
  else $error("gfr_buf_alloc: a charge overflows a block count");

  a_owned_within_counts :
  assert property (@(posedge clk) disable iff (!rst_n) owned_within_counts)
  else $error("gfr_buf_alloc: a function owns more blocks than it is charged for");

  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) index_in_range)
  else $error("gfr_buf_alloc: index above the build's range");
`endif

endmodule
