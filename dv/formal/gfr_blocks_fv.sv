// Block pool proof harness

module gfr_blocks_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG         = GFR_CFG_FORMAL,
    localparam int unsigned BLOCKS      = cfg_blocks(CFG),
    localparam int unsigned FUNCS       = CFG.funcs,
    localparam int unsigned STREAMS     = CFG.streams,
    localparam int unsigned BLK_W       = clog2_min1(BLOCKS),
    localparam int unsigned FUNC_W      = clog2_min1(FUNCS),
    localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG)
) (
    input logic                                clk,
    input logic                                rst_n,
    input gfr_stream_cfg_t [      STREAMS-1:0] stream_cfg,
    input logic                                blk_fetch,
    input logic                                blk_take,
    input logic            [   MAX_FUNC_W-1:0] blk_take_func,
    input logic            [  MAX_BLOCK_W-1:0] blk_take_idx,
    input logic                                charge_valid,
    input logic            [   MAX_FUNC_W-1:0] charge_func,
    input logic            [ MAX_STREAM_W-1:0] charge_stream,
    input logic            [READ_BLOCKS_W-1:0] charge_count,
    input logic                                free_valid,
    input gfr_eg_done_t                        free,
    input logic                                func_free_valid,
    input logic            [   MAX_FUNC_W-1:0] func_free_func
);

  logic                   blk_avail;
  logic [MAX_BLOCK_W-1:0] blk_head;

  // Start in reset
  logic                   first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  gfr_buf_alloc #(
      .CFG(CFG)
  ) u_buf_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (),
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
      .func_blks_used  (),
      .stream_blks_used(),
      .free_valid      (free_valid),
      .free            (free),
      .func_free_valid (func_free_valid),
      .func_free_func  (func_free_func)
  );

  // Track the blocks prefetched for no function, and those each function's reads hold
  logic [BLOCKS-1:0]             fetched;
  logic [BLOCKS-1:0]             held;
  logic [BLOCKS-1:0][FUNC_W-1:0] held_func;
  logic [BLOCKS-1:0]             row_named;
  logic                          row_ok;

  always_comb begin
    row_named = '0;
    row_ok = (32'(free.nblocks) <= READ_BLOCKS) && ((32'(free.func) >> FUNC_W) == 0);
    for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
      if (READ_BLOCKS_W'(i) < free.nblocks) begin
        if (((32'(free.row[i]) >> BLK_W) != 0) || row_named[free.row[i][BLK_W-1:0]] ||
            !held[free.row[i][BLK_W-1:0]] ||
            (held_func[free.row[i][BLK_W-1:0]] != free.func[FUNC_W-1:0])) begin
          row_ok = 1'b0;
        end
        row_named[free.row[i][BLK_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched   <= '0;
      held      <= '0;
      held_func <= '0;
    end else begin
      if (blk_fetch) begin
        fetched[blk_head[BLK_W-1:0]] <= 1'b1;
      end
      if (blk_take) begin
        fetched[blk_take_idx[BLK_W-1:0]] <= 1'b0;
      end
      for (int b = 0; b < BLOCKS; b++) begin
        if ((free_valid && row_named[b]) ||
            (func_free_valid && (held_func[b] == func_free_func[FUNC_W-1:0]))) begin
          held[b] <= 1'b0;
        end
      end
      if (blk_take) begin
        held[blk_take_idx[BLK_W-1:0]]      <= 1'b1;
        held_func[blk_take_idx[BLK_W-1:0]] <= blk_take_func[FUNC_W-1:0];
      end
    end
  end

  // Users take only queued blocks and free only the blocks their reads hold
  always_comb begin
    if (rst_n) begin
      user_fetch_queued : assume (!blk_fetch || blk_avail);
      user_take_fetched :
      assume (!blk_take || (((32'(blk_take_idx) >> BLK_W) == 0) &&
                                                fetched[blk_take_idx[BLK_W-1:0]]));
      user_take_func : assume (!blk_take || ((32'(blk_take_func) >> FUNC_W) == 0));
      user_free_held : assume (!free_valid || row_ok);
      user_func_free : assume (!func_free_valid || ((32'(func_free_func) >> FUNC_W) == 0));
      user_one_free :
      assume (!(free_valid && func_free_valid &&
                                (free.func[FUNC_W-1:0] == func_free_func[FUNC_W-1:0])));
      user_no_take_in_free :
      assume (!(blk_take && func_free_valid &&
                                       (blk_take_func[FUNC_W-1:0] == func_free_func[FUNC_W-1:0])));
    end
  end

  // Helper facts: a held block is in use under its function, a prefetched one is in use and
  // owned by none, and a block in use is one of these or on its way back from a free registered
  // in the cycle before
  logic helper_held;
  logic helper_in_use;

  always_comb begin
    helper_held   = 1'b1;
    helper_in_use = 1'b1;
    for (int b = 0; b < BLOCKS; b++) begin
      if (held[b] && (!u_buf_alloc.in_use[b] || !u_buf_alloc.owned[b] ||
                      (u_buf_alloc.owner[b] != held_func[b]) || fetched[b])) begin
        helper_held = 1'b0;
      end
      if (fetched[b] && (!u_buf_alloc.in_use[b] || u_buf_alloc.owned[b])) begin
        helper_held = 1'b0;
      end
      if (u_buf_alloc.owned[b] && !held[b] && !u_buf_alloc.release_mask[b]) begin
        helper_in_use = 1'b0;
      end
      if (u_buf_alloc.in_use[b] && !held[b] && !fetched[b] && !u_buf_alloc.release_mask[b]) begin
        helper_in_use = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      blocks_held_owned : assert (helper_held);
      blocks_in_use_held : assert (helper_in_use);
    end
  end

endmodule
