// Splitter issue stages

module gfr_split_issue
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type rd_req_t = gfr_rd_req_t,
    parameter type cut_t = gfr_rd_req_t,
    parameter int unsigned CUT_DEPTH = 8,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams),
    localparam int unsigned CUT_COUNT_W = $clog2(CUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Live settings
    input gfr_func_cfg_t [FUNCS-1:0] func_cfg,
    input logic          [FUNCS-1:0] func_quiesce,

    // Cut reads from the front
    input  logic                   push_valid,
    input  cut_t                   push_read,
    output logic [CUT_COUNT_W-1:0] cut_count,

    // Tag and slot pools
    input  logic                     tag_avail,
    input  logic                     slot_avail,
    input  logic [MAX_TAG_IDX_W-1:0] tag_head,
    input  logic [   MAX_SLOT_W-1:0] slot_head,
    output logic                     alloc_valid,
    output logic [   MAX_FUNC_W-1:0] alloc_func,
    input  logic                     realloc_avail,
    input  logic [MAX_TAG_IDX_W-1:0] realloc_tag_head,
    output logic                     realloc_valid,
    output logic [   MAX_FUNC_W-1:0] realloc_func,
    output logic [   MAX_SLOT_W-1:0] realloc_slot,

    // Block pool
    input  logic                     blk_avail,
    input  logic [  MAX_BLOCK_W-1:0] blk_head,
    output logic                     blk_take,
    output logic [   MAX_FUNC_W-1:0] blk_take_func,
    output logic                     charge_valid,
    output logic [   MAX_FUNC_W-1:0] charge_func,
    output logic [ MAX_STREAM_W-1:0] charge_stream,
    output logic [READ_BLOCKS_W-1:0] charge_count,

    // Controller
    input  logic    [NP_CREDIT_W-1:0] np_credit_limit,
    output logic                      np_ok,
    output logic                      rd_req_valid,
    input  logic                      rd_req_ready,
    output rd_req_t                   rd_req,

    // Reissue requests
    // The stream of a reissue is taken from the slot's record.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         reissue_valid,
    input gfr_reissue_t reissue,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue broadcast
    output logic       issue_valid,
    output gfr_issue_t issue,

    // Accounting back to the front
    output logic                     start_valid,
    output logic                     cancel_valid,
    output logic [       FUNC_W-1:0] head_func,
    output logic [     STREAM_W-1:0] head_stream,
    output logic [READ_BLOCKS_W-1:0] head_nblocks,
    output logic                     head_flush,
    output logic                     fire_valid,
    output logic [       FUNC_W-1:0] fire_func,
    output logic [        FUNCS-1:0] reissue_busy,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(TAGS);
  localparam int unsigned READY_DEPTH = 2;
  localparam int unsigned REISSUE_GROUP = (TAGS < 8) ? TAGS : 8;
  localparam int unsigned PENDING_W = $clog2(TAGS + 1);
  localparam int unsigned NP_WINDOW = 128;
  localparam int PAGE_BYTES = 1 << PAGE_BITS;

  // Request record kept per slot for a reissue
  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic [READ_LEN_W-1:0]   length;
    logic [TIMEOUT_W-1:0]    timeout_us;
    logic [MAX_STREAM_W-1:0] stream;
    logic [MAX_FUNC_W-1:0]   func;
  } record_t;

  // Read with everything reserved
  typedef struct packed {
    cut_t                     read;
    logic [MAX_TAG_IDX_W-1:0] tag;
    logic [MAX_SLOT_W-1:0]    slot;
    gfr_block_row_t           row;
  } ready_t;

  typedef enum logic [2:0] {
    RI_IDLE,
    RI_ADDR,
    RI_READ,
    RI_TAG,
    RI_SEND
  } reissue_state_e;

  localparam int unsigned RECORD_W = $bits(record_t);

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
  assign head_flush = head_read.flush;

  // Reserve slot, tag and blocks
  // A read of a function being reset is dropped here unless it already holds its tag.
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

  assign cancel_valid = head_valid && func_quiesce[head_func];
  assign start_valid = head_valid && !cancel_valid && collect_free && slot_avail && tag_avail;
  assign head_pop = cancel_valid || start_valid;

  assign alloc_valid = start_valid;
  assign alloc_func = head_read.func;
  assign charge_valid = start_valid && !head_read.flush;
  assign charge_func = head_read.func;
  assign charge_stream = head_read.stream;
  assign charge_count = head_read.nblocks;

  // Collect blocks, one a cycle
  // The last block is taken only when the ready queue has room, so the read leaves in the
  // same cycle and the next read starts collecting at once.
  logic           need_block;
  logic           last_block;
  logic           take_block;
  gfr_block_row_t row_next;

  assign need_block = collect_taken != collect_read.nblocks;
  assign last_block = need_block && (collect_taken + READ_BLOCKS_W'(1) == collect_read.nblocks);
  assign take_block = collect_valid && need_block && blk_avail && (!last_block || !ready_full);
  assign collect_leave = collect_valid &&
      ((!need_block && !ready_full) || (take_block && last_block));
  assign collect_free = !collect_valid || collect_leave;

  assign blk_take = take_block;
  assign blk_take_func = collect_read.func;

  always_comb begin
    row_next = collect_row;
    if (take_block) begin
      row_next[collect_taken[READ_BLOCKS_W-2:0]] = blk_head;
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
      collect_tag  <= tag_head;
      collect_slot <= slot_head;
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

  assign ready_in.read = collect_read;
  assign ready_in.tag  = collect_tag;
  assign ready_in.slot = collect_slot;
  assign ready_in.row  = row_next;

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

  // Request records
  record_t                record_in;
  logic                   record_re;
  logic    [  SLOT_W-1:0] record_raddr;
  logic    [RECORD_W-1:0] record_rdata;

  assign record_in.addr = head_read.addr;
  assign record_in.length = head_read.length;
  assign record_in.timeout_us = head_read.timeout_us;
  assign record_in.stream = head_read.stream;
  assign record_in.func = head_read.func;

  gfr_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(TAGS)
  ) u_record_ram (
      .clk  (clk),
      .we   (start_valid),
      .waddr(slot_head[SLOT_W-1:0]),
      .wdata(record_in),
      .re   (record_re),
      .raddr(record_raddr),
      .rdata(record_rdata)
  );

  // Pending reissues
  logic           [         TAGS-1:0] pending;
  logic                               pending_pick_valid;
  logic           [       SLOT_W-1:0] pending_pick;
  reissue_state_e                     reissue_state;
  logic           [       SLOT_W-1:0] reissue_slot;
  record_t                            reissue_record;
  logic           [MAX_TAG_IDX_W-1:0] reissue_tag;
  logic                               reissue_take;
  logic                               reissue_drop;
  logic                               reissue_load;
  logic           [       FUNC_W-1:0] record_func;

  gfr_pick_tree #(
      .N    (TAGS),
      .GROUP(REISSUE_GROUP)
  ) u_reissue_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pending),
      .take (reissue_take),
      .valid(pending_pick_valid),
      .index(pending_pick)
  );

  assign reissue_take = (reissue_state == RI_IDLE) && pending_pick_valid;
  assign record_re = reissue_state == RI_ADDR;
  assign record_raddr = reissue_slot;
  assign record_func = reissue_record.func[FUNC_W-1:0];
  assign reissue_drop = (reissue_state == RI_TAG) && func_quiesce[record_func];
  assign realloc_valid = (reissue_state == RI_TAG) && !func_quiesce[record_func] && realloc_avail;
  assign realloc_func = reissue_record.func;
  always_comb begin
    realloc_slot = '0;
    realloc_slot[SLOT_W-1:0] = reissue_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      reissue_state <= RI_IDLE;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (reissue_valid && (reissue.slot[SLOT_W-1:0] == SLOT_W'(i))) begin
          pending[i] <= 1'b1;
        end else if ((reissue_state == RI_ADDR) && (reissue_slot == SLOT_W'(i))) begin
          pending[i] <= 1'b0;
        end
      end
      case (reissue_state)
        RI_IDLE: begin
          if (reissue_take) begin
            reissue_state <= RI_ADDR;
          end
        end
        RI_ADDR: reissue_state <= RI_READ;
        RI_READ: reissue_state <= RI_TAG;
        RI_TAG: begin
          if (reissue_drop) begin
            reissue_state <= RI_IDLE;
          end else if (realloc_valid) begin
            reissue_state <= RI_SEND;
          end
        end
        default: begin
          if (reissue_load) begin
            reissue_state <= RI_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reissue_take) begin
      reissue_slot <= pending_pick;
    end
    if (reissue_state == RI_READ) begin
      reissue_record <= record_t'(record_rdata);
    end
    if (realloc_valid) begin
      reissue_tag <= realloc_tag_head;
    end
  end

  // Non-posted credit
  logic [NP_CREDIT_W-1:0] np_limit_q;
  logic [NP_CREDIT_W-1:0] np_consumed;
  logic [NP_CREDIT_W-1:0] np_room;

  assign np_room = np_limit_q - np_consumed;
  assign np_ok   = (np_room != '0) && (int'(np_room) <= NP_WINDOW);

  // Output register
  logic                    out_valid;
  logic                    out_flush;
  logic                    out_reissue;
  logic       [FUNC_W-1:0] out_func;
  gfr_issue_t              out_issue;
  rd_req_t                 out_req;
  logic                    fire;
  logic                    out_load;
  logic       [FUNC_W-1:0] ready_func;

  assign rd_req_valid = out_valid && !out_flush && np_ok;
  assign fire = out_valid && (out_flush || (np_ok && rd_req_ready));
  assign out_load = !out_valid || fire;
  assign reissue_load = out_load && (reissue_state == RI_SEND);
  assign ready_pop = out_load && !reissue_load && !ready_empty;
  assign ready_func = ready_head.read.func[FUNC_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_flush   <= 1'b0;
      out_reissue <= 1'b0;
      out_func    <= '0;
      np_limit_q  <= '0;
      np_consumed <= '0;
    end else begin
      np_limit_q <= np_credit_limit;
      if (fire && !out_flush) begin
        np_consumed <= np_consumed + NP_CREDIT_W'(1);
      end
      if (reissue_load) begin
        out_valid   <= 1'b1;
        out_flush   <= 1'b0;
        out_reissue <= 1'b1;
        out_func    <= record_func;
      end else if (ready_pop) begin
        out_valid   <= 1'b1;
        out_flush   <= ready_head.read.flush;
        out_reissue <= 1'b0;
        out_func    <= ready_func;
      end else if (fire) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reissue_load) begin
      out_issue            <= '0;
      out_issue.reissue    <= 1'b1;
      out_issue.has_tag    <= 1'b1;
      out_issue.tag        <= reissue_tag;
      out_issue.slot       <= realloc_slot;
      out_issue.stream     <= reissue_record.stream;
      out_issue.func       <= reissue_record.func;
      out_issue.addr_lo    <= reissue_record.addr[PAGE_BITS-1:0];
      out_issue.length     <= reissue_record.length;
      out_issue.timeout_us <= reissue_record.timeout_us;
      out_req.tag          <= WIRE_TAG_W'(TAG_BASE) + WIRE_TAG_W'(reissue_tag);
      out_req.addr         <= reissue_record.addr;
      out_req.length       <= reissue_record.length;
      out_req.req_id       <= func_cfg[record_func].req_id;
      out_req.func         <= reissue_record.func;
    end else if (ready_pop) begin
      out_issue.reissue     <= 1'b0;
      out_issue.flush       <= ready_head.read.flush;
      out_issue.has_tag     <= 1'b1;
      out_issue.tag         <= ready_head.tag;
      out_issue.slot        <= ready_head.slot;
      out_issue.stream      <= ready_head.read.stream;
      out_issue.func        <= ready_head.read.func;
      out_issue.addr_lo     <= ready_head.read.addr[PAGE_BITS-1:0];
      out_issue.length      <= ready_head.read.length;
      out_issue.host_beats  <= ready_head.read.host_beats;
      out_issue.out_beats   <= ready_head.read.out_beats;
      out_issue.nblocks     <= ready_head.read.nblocks;
      out_issue.desc_off    <= ready_head.read.desc_off;
      out_issue.desc_first  <= ready_head.read.desc_first;
      out_issue.desc_last   <= ready_head.read.desc_last;
      out_issue.irq_on_done <= ready_head.read.irq_on_done;
      out_issue.user        <= ready_head.read.user;
      out_issue.timeout_us  <= ready_head.read.timeout_us;
      out_issue.row         <= ready_head.row;
      out_req.tag           <= WIRE_TAG_W'(TAG_BASE) + WIRE_TAG_W'(ready_head.tag);
      out_req.addr          <= ready_head.read.addr;
      out_req.length        <= ready_head.read.length;
      out_req.req_id        <= func_cfg[ready_func].req_id;
      out_req.func          <= ready_head.read.func;
    end
  end

  assign rd_req = out_req;
  assign issue_valid = fire;
  assign issue = out_issue;
  assign fire_valid = fire && !out_reissue;
  assign fire_func = out_func;

  // Reissues held per function
  logic [FUNCS-1:0][PENDING_W-1:0] reissue_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_count <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        reissue_count[f] <= reissue_count[f] +
            PENDING_W'(reissue_valid && (reissue.func[FUNC_W-1:0] == FUNC_W'(f))) -
            PENDING_W'(reissue_drop && (record_func == FUNC_W'(f))) -
            PENDING_W'(fire && out_reissue && (out_func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      reissue_busy[f] = reissue_count[f] != '0;
    end
  end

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
      evt.read_reissued           <= fire && out_reissue;
      evt_func[EVT_READ_ISSUED]   <= out_func_full;
      evt_func[EVT_READ_REISSUED] <= out_func_full;
    end
  end

`ifndef SYNTHESIS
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

  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> tag_avail && slot_avail)
  else $error("gfr_split_issue: allocation without a free tag and slot");

  a_realloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) realloc_valid |-> realloc_avail)
  else $error("gfr_split_issue: reissue tag taken from an empty pool");

  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) blk_take |-> blk_avail)
  else $error("gfr_split_issue: block taken from an empty queue");

  a_take_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_take |-> collect_valid && !collect_read.flush && (collect_taken < collect_read.nblocks))
  else $error("gfr_split_issue: block taken beyond the charged count");

  a_reissue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reissue_valid |-> !pending[reissue.slot[SLOT_W-1:0]] &&
      !((reissue_state != RI_IDLE) && (reissue_slot == reissue.slot[SLOT_W-1:0])))
  else
    $error("gfr_split_issue: second reissue for slot %0d before the first was sent", reissue.slot);

  a_issue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> (issue.length != '0) &&
      (int'(issue.addr_lo) + int'(issue.length) <= PAGE_BYTES))
  else
    $error("gfr_split_issue: read of %0d bytes at %h crosses a page", issue.length, issue.addr_lo);

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_leave |-> int'(ready_count) < READY_DEPTH || ready_pop)
  else $error("gfr_split_issue: read left collection with the ready queue full");

  a_issue_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue.reissue && !issue.flush |->
      (issue.nblocks != '0) && (int'(issue.nblocks) <= cfg_read_blocks(
      CFG
  )))
  else $error("gfr_split_issue: read issued with %0d blocks", issue.nblocks);
`endif

endmodule
