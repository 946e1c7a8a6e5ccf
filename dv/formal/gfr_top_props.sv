// Top-level ingress and output properties

module gfr_top_props
  import gfr_pkg::*;
#(
    parameter  gfr_cfg_t    CFG        = GFR_CFG_FORMAL,
    localparam int unsigned DATA_BYTES = CFG.data_bytes,
    localparam int unsigned BLOCKS     = cfg_blocks(CFG)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic cpl_ready,

    // Output beats
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast,
    input logic [DATA_BYTES-1:0] m_axis_tkeep,

    // Block takes, reads issued, their ends, function frees and the block pool's releases
    input logic                   blk_take,
    input logic [MAX_BLOCK_W-1:0] blk_head,
    input logic [ MAX_FUNC_W-1:0] blk_take_func,
    input logic                   issue_valid,
    input gfr_issue_t             issue,
    input logic                   eg_done_valid,
    input gfr_eg_done_t           eg_done,
    input logic                   func_free_valid,
    input logic [ MAX_FUNC_W-1:0] func_free_func,
    input logic [     BLOCKS-1:0] pool_release
);

  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);
  localparam int unsigned BLOCK_W = clog2_min1(BLOCKS);
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);

  // Remember that initialization ended
  logic init_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else if (init_done) begin
      init_seen <= 1'b1;
    end
  end

  logic ready_held;

  assign ready_held = !init_seen || cpl_ready;

  // Place byte k of a descriptor in lane k mod DB, so only a last beat is partial, from lane 0 up
  logic beat_framed;

  assign beat_framed = !(m_axis_tvalid && m_axis_tready) ||
      (m_axis_tlast ? ((m_axis_tkeep & (m_axis_tkeep + DATA_BYTES'(1))) == '0) :
                      (m_axis_tkeep == '1));

  // Shadow of the blocks: the function that took each one, and the read that holds it from its
  // issue, with that read's function. A read broadcast as a flush holds its blocks as well. One
  // stopped by its function's reset before it collected them counts only the blocks it took, and
  // a read takes only blocks that are taken and held by no other read, whatever its row names.
  logic [SLOTS-1:0]              live;
  logic [SLOTS-1:0][FUNC_W-1:0]  slot_func;
  logic [BLOCKS-1:0]             taken;
  logic [BLOCKS-1:0]             held;
  logic [BLOCKS-1:0][SLOT_W-1:0] holder;
  logic [BLOCKS-1:0][FUNC_W-1:0] taken_func;
  logic                          new_read;
  logic [SLOT_W-1:0]             new_slot;
  logic [SLOT_W-1:0]             done_slot;

  assign new_read  = issue_valid && !issue.reissue;
  assign new_slot  = issue.slot[SLOT_W-1:0];
  assign done_slot = eg_done.slot[SLOT_W-1:0];

  logic [READ_BLOCKS-1:0] row_free;

  always_comb begin
    for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
      row_free[i] = (READ_BLOCKS_W'(i) < issue.nblocks) && taken[issue.row[i][BLOCK_W-1:0]]
          && !held[issue.row[i][BLOCK_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live  <= '0;
      taken <= '0;
      held  <= '0;
    end else begin
      if (blk_take) begin
        taken[blk_head[BLOCK_W-1:0]] <= 1'b1;
      end
      for (int unsigned t = 0; t < SLOTS; t++) begin
        if ((eg_done_valid && (done_slot == SLOT_W'(t)))
            || (func_free_valid && (slot_func[t] == func_free_func[FUNC_W-1:0]))) begin
          live[t] <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < BLOCKS; b++) begin
        if (pool_release[b]) begin
          taken[b] <= 1'b0;
          held[b]  <= 1'b0;
        end
      end
      if (new_read) begin
        live[new_slot] <= 1'b1;
        for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
          if (row_free[i]) begin
            held[issue.row[i][BLOCK_W-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_take) begin
      taken_func[blk_head[BLOCK_W-1:0]] <= blk_take_func[FUNC_W-1:0];
    end
    if (new_read) begin
      slot_func[new_slot] <= issue.func[FUNC_W-1:0];
      for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
        if (row_free[i]) begin
          holder[issue.row[i][BLOCK_W-1:0]] <= new_slot;
        end
      end
    end
  end

  // A block may be released one cycle after the end of the live read that holds it, or after the
  // free of its function: the function of its read, or for a block not yet in a read, the
  // function that took it. The pool registers both frees, so each is compared a cycle later.
  logic [BLOCKS-1:0] release_due;
  logic [BLOCKS-1:0] release_allowed;
  logic              release_read;

  always_comb begin
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      logic read_held;
      read_held = held[b] && live[holder[b]];
      release_due[b] = (eg_done_valid && read_held && (holder[b] == done_slot))
          || (func_free_valid && (read_held ? (slot_func[holder[b]] == func_free_func[FUNC_W-1:0])
                                            : (taken_func[b] == func_free_func[FUNC_W-1:0])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_allowed <= '0;
    end else begin
      release_allowed <= release_due;
    end
  end

  assign release_read = (pool_release & ~release_allowed) == '0;

`ifndef FORMAL
  // Describe the first block released out of turn, with the frees of the cycle before
  logic                 done_q_valid;
  logic [SLOT_W-1:0]    done_q_slot;
  logic                 func_q_valid;
  logic [FUNC_W-1:0]    func_q_func;
  logic [BLOCK_W-1:0]   stray_block;

  always_ff @(posedge clk) begin
    done_q_valid <= eg_done_valid;
    done_q_slot  <= done_slot;
    func_q_valid <= func_free_valid;
    func_q_func  <= func_free_func[FUNC_W-1:0];
  end

  always_comb begin
    stray_block = '0;
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (pool_release[b] && !release_allowed[b]) begin
        stray_block = BLOCK_W'(b);
      end
    end
  end
`endif

`ifdef FORMAL
  // Proof form
  always_comb begin
    if (rst_n) begin
      p3_cpl_ready_held : assert (ready_held);
      p1_beat_framed : assert (beat_framed);
      p4_pool_release_read : assert (release_read);
    end
  end
`else
  // Simulation form
  p3_cpl_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_seen |-> cpl_ready)
  else $error("completion ready dropped after initialization");

  p1_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_framed)
  else $error("output beat with TKEEP other than full, or on a last beat from lane 0 up");

  p4_pool_release_read :
  assert property (@(posedge clk) disable iff (!rst_n) release_read)
  else
    $error(
        "block %0d freed neither at the end of its read nor at its function's free (%s %0d, %s %0d; read on slot %0d of function %0d, %s; taken by function %0d)",
        stray_block, done_q_valid ? "end of slot" : "no end, slot", done_q_slot,
        func_q_valid ? "free of function" : "no free, function", func_q_func,
        holder[stray_block], slot_func[holder[stray_block]],
        !held[stray_block] ? "not held" : (live[holder[stray_block]] ? "live" : "ended"),
        taken_func[stray_block]);
`endif

endmodule
