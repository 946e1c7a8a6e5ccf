// Splitter cut and reservation properties

module gfr_split_props
  import gfr_pkg::*;
#(
    parameter int unsigned STREAMS     = 2,
    parameter int unsigned FUNCS       = 2,
    parameter int unsigned SLOTS       = 8,
    parameter int unsigned DATA_BYTES  = 32,
    parameter int unsigned BLOCK_BYTES = 256,
    parameter int unsigned MAX_MRRS    = 512,
    parameter int unsigned DEPTH       = 16
) (
    input logic clk,
    input logic rst_n,

    // Settings and function resets
    input gfr_stream_cfg_t [   STREAMS-1:0] stream_cfg,
    input logic            [     FUNCS-1:0] func_quiesce,
    input logic                             func_free_valid,
    input logic            [MAX_FUNC_W-1:0] func_free_func,

    // Descriptors from the queues
    input logic                          pop_rd_valid,
    input logic       [MAX_STREAM_W-1:0] pop_rd_stream,
    input gfr_qdesc_t                    pop_rd_desc,

    // Issue broadcast and request
    input logic                  issue_valid,
    input gfr_issue_t            issue,
    input logic [    ADDR_W-1:0] rd_req_addr,
    input logic [READ_LEN_W-1:0] rd_req_length,

    // Slot frees
    input logic                  slot_free_valid,
    input logic [MAX_SLOT_W-1:0] slot_free_slot,

    // Block collection of the read being reserved
    input logic                     collect_valid,
    input logic                     collect_leave,
    input logic                     collect_dead,
    input logic                     collect_flush,
    input logic [READ_BLOCKS_W-1:0] collect_taken,
    input logic [READ_BLOCKS_W-1:0] collect_nblocks,
    input logic [   MAX_SLOT_W-1:0] collect_slot,
    input logic                     blk_take
);

  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned DB_W = $clog2(DATA_BYTES);
  localparam int unsigned BPB_W = $clog2(BLOCK_BYTES / DATA_BYTES);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_BITS;

  // Descriptors of each stream whose last read has not been issued, oldest first
  logic [STREAMS-1:0][DEPTH-1:0][    ADDR_W-1:0] desc_addr;
  logic [STREAMS-1:0][DEPTH-1:0][DESC_LEN_W-1:0] desc_length;
  logic [STREAMS-1:0][  DEPTH_W-1:0]             head;
  logic [STREAMS-1:0][    DEPTH_W:0]             count;
  logic [STREAMS-1:0][ DESC_LEN_W-1:0]           sent;
  logic [STREAMS-1:0]                            lost;

  // Read of each slot as first issued
  logic [  SLOTS-1:0]                            slot_live;
  logic [  SLOTS-1:0][    ADDR_W-1:0]            slot_addr;
  logic [  SLOTS-1:0][READ_LEN_W-1:0]            slot_length;

  // Decode this cycle's events
  logic [STREAMS-1:0]                            dropping;
  logic                                          cut_issue;
  logic [ STREAM_W-1:0]                          cut_stream;
  logic [ SLOT_W-1:0]                            cut_slot;
  logic [    ADDR_W-1:0]                         expect_addr;
  logic [DESC_LEN_W-1:0]                         expect_left;
  logic                                          expect_first;
  logic                                          ends_desc;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [FUNC_W-1:0] f;
      f = stream_cfg[s].func[FUNC_W-1:0];
      dropping[s] = func_quiesce[f] || (func_free_valid && (func_free_func == MAX_FUNC_W'(f)));
    end
    cut_stream = issue.stream[STREAM_W-1:0];
    cut_slot = issue.slot[SLOT_W-1:0];
    cut_issue = issue_valid && !issue.reissue && !lost[cut_stream] && !dropping[cut_stream];
    expect_addr = desc_addr[cut_stream][head[cut_stream]] + ADDR_W'(sent[cut_stream]);
    expect_left = desc_length[cut_stream][head[cut_stream]] - sent[cut_stream];
    expect_first = sent[cut_stream] == '0;
    ends_desc = DESC_LEN_W'(issue.length) >= expect_left;
  end

  // Follow descriptors and their reads
  // A function reset drops what its streams hold, and reads already cut may still be issued
  // or turned into flush reads, so a stream is followed again only from its next descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      count <= '0;
      sent  <= '0;
      lost  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic                 push;
        logic                 pop;
        logic [DEPTH_W-1:0] tail;
        push = pop_rd_valid && (pop_rd_stream == MAX_STREAM_W'(s)) && !dropping[s];
        pop = cut_issue && (cut_stream == STREAM_W'(s)) && ends_desc && (count[s] != '0);
        tail = head[s] + DEPTH_W'(count[s]);
        if (dropping[s]) begin
          count[s] <= '0;
          sent[s]  <= '0;
          lost[s]  <= 1'b1;
        end else begin
          if (push) begin
            desc_addr[s][tail]   <= pop_rd_desc.addr;
            desc_length[s][tail] <= pop_rd_desc.length;
            lost[s]              <= 1'b0;
          end
          if (pop) begin
            head[s] <= head[s] + DEPTH_W'(1);
            sent[s] <= '0;
          end else if (cut_issue && (cut_stream == STREAM_W'(s))) begin
            sent[s] <= sent[s] + DESC_LEN_W'(issue.length);
          end
          count[s] <= count[s] + (DEPTH_W + 1)'(push) - (DEPTH_W + 1)'(pop);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live <= '0;
    end else begin
      if (slot_free_valid) begin
        slot_live[slot_free_slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (issue_valid && !issue.reissue && !issue.flush) begin
        slot_live[cut_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && !issue.reissue && !issue.flush) begin
      slot_addr[cut_slot]   <= rd_req_addr;
      slot_length[cut_slot] <= issue.length;
    end
  end

  // Cuts of a descriptor, in order, each byte once
  logic cut_owned;
  logic cut_in_order;
  logic cut_address;
  logic cut_framed;
  logic cut_bounds;
  logic cut_queue_fit;

  assign cut_owned = !cut_issue || (count[cut_stream] != '0);
  assign cut_in_order = !cut_issue || (count[cut_stream] == '0) ||
      (issue.addr_lo == expect_addr[PAGE_BITS-1:0]);
  assign cut_address = !cut_issue || (count[cut_stream] == '0) || issue.flush ||
      (rd_req_addr == expect_addr);
  assign cut_framed = !cut_issue || (count[cut_stream] == '0) ||
      ((issue.length != '0) && (DESC_LEN_W'(issue.length) <= expect_left) &&
       (issue.desc_first == expect_first) && (issue.desc_last == ends_desc));
  assign cut_bounds = !issue_valid ||
      (((32'(issue.addr_lo) + 32'(issue.length)) <= PAGE_BYTES) &&
       ((32'(issue.addr_lo) % MAX_MRRS) + 32'(issue.length) <= MAX_MRRS));
  assign cut_queue_fit = !pop_rd_valid || (32'(count[pop_rd_stream[STREAM_W-1:0]]) < DEPTH);

  // Blocks reserved at issue cover the read from its start beat
  logic reserve_beats;
  logic reserve_covers;
  logic reissue_same;
  logic reserve_kept;

  assign reserve_beats = !issue_valid || issue.reissue || issue.flush ||
      (32'(issue.host_beats) ==
       ((32'(issue.addr_lo[DB_W-1:0]) + 32'(issue.length) + DATA_BYTES - 1) >> DB_W));
  assign reserve_covers = !issue_valid || issue.reissue || issue.flush ||
      ((issue.nblocks != '0) &&
       ((32'(issue.place) + 32'(issue.host_beats)) <= (32'(issue.nblocks) << BPB_W)));
  // A read takes no block past its charge and leaves only with every block it was charged
  assign reserve_kept = (!blk_take ||
      (collect_valid && !collect_flush && (collect_taken < collect_nblocks))) &&
      (!collect_leave || collect_flush || collect_dead ||
       ((collect_taken + READ_BLOCKS_W'(blk_take)) == collect_nblocks));
  assign reissue_same = !issue_valid || !issue.reissue || issue.flush ||
      (slot_live[cut_slot] && (rd_req_addr == slot_addr[cut_slot]) &&
       (rd_req_length == slot_length[cut_slot]) && (issue.length == slot_length[cut_slot]));

  // Blocks that each slot's read took before it left collection
  logic [SLOTS-1:0][READ_BLOCKS_W-1:0] slot_blocks;
  logic                                reserve_issued;

  always_ff @(posedge clk) begin
    if (collect_leave) begin
      slot_blocks[collect_slot[SLOT_W-1:0]] <= collect_taken + READ_BLOCKS_W'(blk_take);
    end
  end

  assign reserve_issued = !issue_valid || issue.reissue || issue.flush ||
      (issue.nblocks == slot_blocks[cut_slot]);

  // Reads start at the descriptor's lane or at lane zero, and end on a whole beat unless last
  logic cut_start_lane;
  logic cut_end_beat;
  logic cut_desc_off;

  assign cut_start_lane = !issue_valid || issue.reissue ||
      ((32'(issue.desc_off) < DATA_BYTES) &&
       (issue.addr_lo[DB_W-1:0] == (issue.desc_first ? issue.desc_off[DB_W-1:0] : DB_W'(0))));
  assign cut_end_beat = !issue_valid || issue.reissue || issue.desc_last ||
      (DB_W'(issue.addr_lo[DB_W-1:0] + DB_W'(issue.length)) == '0);
  assign cut_desc_off = !cut_issue || (count[cut_stream] == '0) ||
      (issue.desc_off[DB_W-1:0] == desc_addr[cut_stream][head[cut_stream]][DB_W-1:0]);

`ifdef FORMAL
  // Proof form
  always_comb begin
    if (rst_n) begin
`ifdef GFR_SPLIT_PROVE_SLOTS
      p3_reissue_same : assert (reissue_same);
`elsif GFR_SPLIT_PROVE_QUEUES
      p3_reserve_beats : assert (reserve_beats);
      p3_reserve_covers : assert (reserve_covers);
      p3_reserve_kept : assert (reserve_kept);
      p1_cut_start_lane : assert (cut_start_lane);
      p1_cut_end_beat : assert (cut_end_beat);
      p3_reserve_issued : assert (reserve_issued);
`elsif GFR_SPLIT_PROVE_BOUNDS
      p1_cut_bounds : assert (cut_bounds);
`elsif GFR_SPLIT_PROVE_TILING
      p1_cut_owned : assert (cut_owned);
      p1_cut_in_order : assert (cut_in_order);
`ifndef GFR_SPLIT_PAGE_ONLY
      p1_cut_address : assert (cut_address);
`endif
      p1_cut_framed : assert (cut_framed);
      p1_cut_queue_fit : assert (cut_queue_fit);
`elsif GFR_SPLIT_INDUCT
`else
      p1_cut_owned : assert (cut_owned);
      p1_cut_in_order : assert (cut_in_order);
`ifndef GFR_SPLIT_PAGE_ONLY
      p1_cut_address : assert (cut_address);
`endif
      p1_cut_framed : assert (cut_framed);
      p1_cut_bounds : assert (cut_bounds);
      p1_cut_queue_fit : assert (cut_queue_fit);
      p3_reserve_beats : assert (reserve_beats);
      p3_reserve_covers : assert (reserve_covers);
      p3_reserve_kept : assert (reserve_kept);
      p1_cut_start_lane : assert (cut_start_lane);
      p1_cut_end_beat : assert (cut_end_beat);
      p1_cut_desc_off : assert (cut_desc_off);
      p3_reserve_issued : assert (reserve_issued);
`endif
    end
  end
`else
  // Simulation form
  p1_cut_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cut_owned)
  else $error("read issued on stream %0d with no descriptor left", cut_stream);

  p1_cut_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cut_in_order)
  else $error("read at page offset %h on stream %0d, expected %h", issue.addr_lo, cut_stream,
              expect_addr[PAGE_BITS-1:0]);

  p1_cut_address :
  assert property (@(posedge clk) disable iff (!rst_n) cut_address)
  else $error("read at %h on stream %0d, expected %h", rd_req_addr, cut_stream, expect_addr);

  p1_cut_framed :
  assert property (@(posedge clk) disable iff (!rst_n) cut_framed)
  else $error("read of %0d bytes on stream %0d with %0d left, first %0b, last %0b",
              issue.length, cut_stream, expect_left, issue.desc_first, issue.desc_last);

  p1_cut_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) cut_bounds)
  else $error("read of %0d bytes at %h crosses a page or an MRRS boundary", issue.length,
              issue.addr_lo);

  p1_cut_queue_fit :
  assert property (@(posedge clk) disable iff (!rst_n) cut_queue_fit)
  else $error("stream %0d holds more than %0d descriptors", pop_rd_stream, DEPTH);

  p3_reserve_beats :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_beats)
  else $error("read of %0d bytes at lane %0d counts %0d host beats", issue.length,
              issue.addr_lo[DB_W-1:0], issue.host_beats);

  p3_reserve_covers :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_covers)
  else $error("start beat %0d and %0d host beats run past %0d blocks", issue.place,
              issue.host_beats, issue.nblocks);

  p3_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_kept)
  else $error("read of %0d blocks left collection or took a block with %0d taken",
              collect_nblocks, collect_taken);

  p3_reissue_same :
  assert property (@(posedge clk) disable iff (!rst_n) reissue_same)
  else $error("reissue of slot %0d asks for other bytes than its read", cut_slot);

  p3_reserve_issued :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_issued)
  else $error("read of slot %0d broadcast with %0d blocks, %0d taken", cut_slot, issue.nblocks,
              slot_blocks[cut_slot]);

  p1_cut_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n) cut_start_lane)
  else $error("read at lane %0d on stream %0d, first %0b, descriptor lane %0d",
              issue.addr_lo[DB_W-1:0], cut_stream, issue.desc_first, issue.desc_off);

  p1_cut_end_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cut_end_beat)
  else $error("read of %0d bytes at lane %0d on stream %0d ends inside a beat and is not last",
              issue.length, issue.addr_lo[DB_W-1:0], cut_stream);

  p1_cut_desc_off :
  assert property (@(posedge clk) disable iff (!rst_n) cut_desc_off)
  else $error("read on stream %0d carries descriptor lane %0d, expected %0d", cut_stream,
              issue.desc_off, desc_addr[cut_stream][head[cut_stream]][DB_W-1:0]);
`endif

endmodule
