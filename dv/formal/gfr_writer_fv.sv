// Buffer writer and banks proof harness

module gfr_writer_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG         = GFR_CFG_FORMAL,
    localparam int unsigned DATA_BITS   = CFG.data_bytes * 8,
    localparam int unsigned BANKS       = CFG.banks,
    localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG)),
    localparam int unsigned HOST_POS_W  = $clog2(CFG.max_mrrs),
    localparam int unsigned SLOT_W      = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W      = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    // Splitter broadcast and checker items
    input logic                       issue_valid,
    input gfr_issue_t                 issue,
    input logic                       cw_valid,
    input gfr_cw_t                    cw,
    input logic       [DATA_BITS-1:0] cw_data,
    input logic                       cwe_valid,
    input gfr_cw_t                    cwe,

    // Egress reads
    input logic [BANKS-1:0]                  brd_valid,
    input logic [BANKS-1:0][BANK_ADDR_W-1:0] brd_addr,

    // Block frees, and the followed read and byte
    input logic                  end_valid,
    input logic [    SLOT_W-1:0] end_slot,
    input logic                  func_end_valid,
    input logic [    FUNC_W-1:0] func_end_func,
    input logic                  pick,
    input logic [HOST_POS_W-1:0] pick_seed
);

  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned BEAT_BYTE_W = $clog2(CFG.data_bytes);
  localparam int unsigned LANE_BYTE_W = $clog2(LANE_BYTES);
  localparam int unsigned HOST_BEAT_W = HOST_POS_W - BEAT_BYTE_W;
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned BLOCK_BEAT_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BLOCK_BEAT_W;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned REPORT_DEPTH = 64;
  localparam int unsigned REPORT_IDX_W = $clog2(REPORT_DEPTH);
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK_DEPTH);
  localparam int unsigned WIDE_W = READ_LEN_W + 2;

  // Pair codes of the writer's report entries
  localparam logic [1:0] PAIR_FREE = 2'd0;
  localparam logic [1:0] PAIR_MERGE = 2'd1;
  localparam logic [1:0] PAIR_WAIT = 2'd2;

  typedef logic [WIDE_W-1:0] wide_t;

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  // Writer and banks, named as in the top
  logic         [      1:0]                bwr_valid;
  gfr_bank_wr_t [      1:0]                bwr;
  logic         [      1:0][DATA_BITS-1:0] bwr_data;
  logic         [BANKS-1:0]                bwr_done;
  logic         [      1:0]                bwr_next_valid;
  logic         [      1:0][   BANK_W-1:0] bwr_next_bank;

  gfr_buf_writer #(
      .CFG(CFG)
  ) u_buf_writer (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .cw_valid        (cw_valid),
      .cw              (cw),
      .cw_data         (cw_data),
      .cwe_valid       (cwe_valid),
      .cwe             (cwe),
      .bwr_valid       (bwr_valid),
      .bwr             (bwr),
      .bwr_data        (bwr_data),
      .bwr_done        (bwr_done),
      .bwr_next_valid  (bwr_next_valid),
      .bwr_next_bank   (bwr_next_bank),
      .rpt_valid       (),
      .rpt             (),
      .fence_done_valid(),
      .fence_done_func (),
      .rpt_hold        (),
      .rpt_low         ()
  );

  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .bwr_valid     (bwr_valid),
      .bwr           (bwr),
      .bwr_data      (bwr_data),
      .bwr_done      (bwr_done),
      .bwr_next_valid(bwr_next_valid),
      .bwr_next_bank (bwr_next_bank),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (),
      .brd_busy      (),
      .brd_rvalid    (),
      .brd_data      (),
      .brd_poison    ()
  );

  gfr_writer_props #(
      .CFG(CFG)
  ) u_writer_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick          (pick),
      .pick_seed     (pick_seed),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .cw_valid      (cw_valid),
      .cw            (cw),
      .cw_data       (cw_data),
      .cwe_valid     (cwe_valid),
      .cwe           (cwe),
      .bwr_valid     (bwr_valid),
      .bwr           (bwr),
      .bwr_data      (bwr_data),
      .end_valid     (end_valid),
      .end_slot      (end_slot),
      .func_end_valid(func_end_valid),
      .func_end_func (func_end_func)
  );

  // Block of a buffer beat address
  function automatic logic [BLOCK_W-1:0] block_of(input logic [BEAT_ADDR_W-1:0] addr);
    return addr[BEAT_ADDR_W-1:BLOCK_BEAT_W];
  endfunction

  // The writer's report queue never overflows, which its own assertion checks in simulation
`ifndef GFR_WRITER_INVARIANTS
  always_comb begin
    if (rst_n) begin
      writer_report_room : assume (u_buf_writer.report_count_next <= 7'(REPORT_DEPTH));
    end
  end
`endif

  // Helper invariants, each proved with the properties
  logic map_kept;
  logic blocks_owned;
  logic open_kept;
  logic follow_kept;
  logic carry_kept;
  logic [DATA_BITS-1:0] merged_bits;
  logic [DATA_BITS-1:0] rotated_bits;

  assign merged_bits  = u_buf_writer.merged_dws;
  assign rotated_bits = u_buf_writer.rot_dws;

  // The writer's block map holds the row and start beat of every read that holds blocks
  always_comb begin
    map_kept = 1'b1;
    for (int unsigned t = 0; t < SLOTS; t++) begin
      if (u_writer_props.live[t] && (u_buf_writer.u_block_map.g_flops.words[t]
          != {u_writer_props.places[t], u_writer_props.rows[t]})) begin
        map_kept = 1'b0;
      end
    end
  end

  // Live reads hold their blocks alone
  always_comb begin
    blocks_owned = 1'b1;
    for (int unsigned t = 0; t < SLOTS; t++) begin
      if (u_writer_props.live[t]) begin
        if ((u_writer_props.counts[t] == '0) || (32'(u_writer_props.counts[t]) > READ_BLOCKS)) begin
          blocks_owned = 1'b0;
        end
        for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
          if (READ_BLOCKS_W'(i) < u_writer_props.counts[t]) begin
            for (int unsigned j = 0; j < i; j++) begin
              if (u_writer_props.rows[t][i] == u_writer_props.rows[t][j]) begin
                blocks_owned = 1'b0;
              end
            end
            for (int unsigned u = 0; u < t; u++) begin
              for (int unsigned j = 0; j < READ_BLOCKS; j++) begin
                if (u_writer_props.live[u] && (READ_BLOCKS_W'(j) < u_writer_props.counts[u])
                    && (u_writer_props.rows[t][i] == u_writer_props.rows[u][j])) begin
                  blocks_owned = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // Between the beats of a packet the writer keeps the row and next position of its read
  logic [HOST_BEAT_W-1:0] open_beat;
  logic [HOST_BEAT_W-1:0] held_beat;
  logic [HOST_BEAT_W-1:0] held_pos;
  logic [READ_BLOCKS*BLOCK_W-1:0] held_row;

  assign open_beat = u_writer_props.in_off[HOST_POS_W-1:BEAT_BYTE_W]
      + HOST_BEAT_W'(u_writer_props.in_idx);
  assign held_beat = u_buf_writer.s1_data ? u_buf_writer.spill_beat : u_buf_writer.next_beat;
  assign held_pos = u_buf_writer.s1_data ? u_buf_writer.spill_pos : u_buf_writer.next_pos;
  assign held_row = u_buf_writer.s1_data ? u_buf_writer.cur_row : u_buf_writer.row_held;
  wide_t open_beats;
  wide_t open_last_beat;

  assign open_beats = ((wide_t'(u_writer_props.in_off[1:0]) + wide_t'(u_writer_props.in_bytes)
      - wide_t'(1)) >> BEAT_BYTE_W) + wide_t'(1);
  assign open_last_beat = (wide_t'(u_writer_props.in_off) + wide_t'(u_writer_props.in_bytes)
      - wide_t'(1)) >> BEAT_BYTE_W;
  assign open_kept = !u_writer_props.in_open || (u_writer_props.live[u_writer_props.in_slot]
      && (u_writer_props.in_bytes != '0) && (u_writer_props.in_idx != '0)
      && (wide_t'(u_writer_props.in_idx) < open_beats)
      && ((32'(open_last_beat) + 32'(u_writer_props.places[u_writer_props.in_slot]))
          < (32'(u_writer_props.counts[u_writer_props.in_slot]) << BLOCK_BEAT_W))
      && (held_beat == open_beat)
      && (held_pos == open_beat + HOST_BEAT_W'(u_writer_props.places[u_writer_props.in_slot]))
      && (held_row == u_writer_props.rows[u_writer_props.in_slot]));

  // The followed item is open at the input from its first beat until its byte's write is due
  wide_t                 open_first_lane;
  wide_t                 open_last_lane;
  logic                  open_covers;
  logic  [HOST_BEAT_W:0] open_next;

  assign open_first_lane = wide_t'(u_writer_props.in_off) >> LANE_BYTE_W;
  assign open_last_lane = (wide_t'(u_writer_props.in_off) + wide_t'(u_writer_props.in_bytes)
      - wide_t'(1)) >> LANE_BYTE_W;
  assign open_covers = (open_first_lane <= wide_t'(u_writer_props.follow_lane))
      && (wide_t'(u_writer_props.follow_lane) <= open_last_lane);
  assign open_next = (HOST_BEAT_W + 1)'(u_writer_props.in_off[HOST_POS_W-1:BEAT_BYTE_W])
      + u_writer_props.in_idx;

  // Packet beat that holds the followed byte, counted from the DW of the packet's offset
  logic [HOST_POS_W-1:0] open_skip;
  logic [ HOST_BEAT_W:0] open_value_beat;
  logic                  open_holds;

  assign open_skip = u_writer_props.track_pos - {u_writer_props.in_off[HOST_POS_W-1:2], 2'b00};
  assign open_value_beat = (HOST_BEAT_W + 1)'(open_skip[HOST_POS_W-1:BEAT_BYTE_W]);
  assign open_holds = (wide_t'(u_writer_props.in_off) <= wide_t'(u_writer_props.track_pos))
      && (wide_t'(u_writer_props.track_pos)
          < wide_t'(u_writer_props.in_off) + wide_t'(u_writer_props.in_bytes));

  always_comb begin
    follow_kept = 1'b1;
    if (u_writer_props.track) begin
      if (!u_writer_props.live[u_writer_props.track_slot]
          || ((32'(u_writer_props.follow_beat)
               + 32'(u_writer_props.places[u_writer_props.track_slot]))
              >= (32'(u_writer_props.counts[u_writer_props.track_slot]) << BLOCK_BEAT_W))) begin
        follow_kept = 1'b0;
      end
      if (!u_writer_props.covered && u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers) begin
        follow_kept = 1'b0;
      end
      if (u_writer_props.covered && !u_writer_props.emitted && !(u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers
          && (open_next <= (HOST_BEAT_W + 1)'(u_writer_props.follow_beat)))) begin
        follow_kept = 1'b0;
      end
      if (u_writer_props.has_value && u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers
          && !((wide_t'(u_writer_props.in_off) <= wide_t'(u_writer_props.track_pos))
               && (wide_t'(u_writer_props.track_pos)
                   < wide_t'(u_writer_props.in_off) + wide_t'(u_writer_props.in_bytes)))) begin
        follow_kept = 1'b0;
      end
      if (u_writer_props.covered && u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers && open_holds
          && (u_writer_props.has_value != (u_writer_props.in_idx > open_value_beat))) begin
        follow_kept = 1'b0;
      end
      if (u_writer_props.has_value && !u_writer_props.emitted && u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers
          && !u_writer_props.carry_1 && !u_writer_props.carry_wait) begin
        follow_kept = 1'b0;
      end
      if (u_writer_props.emitted && u_writer_props.in_open
          && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers
          && (open_next <= (HOST_BEAT_W + 1)'(u_writer_props.follow_beat))) begin
        follow_kept = 1'b0;
      end
    end
    if ((u_writer_props.has_value && !u_writer_props.covered)
        || (u_writer_props.emitted && !u_writer_props.covered)
        || (u_writer_props.sent && !u_writer_props.emitted)
        || (u_writer_props.landed && !u_writer_props.sent)) begin
      follow_kept = 1'b0;
    end
  end

  // A byte that waits for the next beat of its packet sits in the writer's carry
  logic [DATA_BITS-1:0] carry_bits;

  assign carry_bits = u_buf_writer.carry_dws;
  assign carry_kept = (!(u_writer_props.track && u_writer_props.carry_wait)
      || ((carry_bits[{u_writer_props.follow_byte, 3'b000}+:8] == u_writer_props.value)
          && u_writer_props.covered && u_writer_props.has_value
          && (u_writer_props.due_1 || (!u_writer_props.emitted && u_writer_props.in_open
              && (u_writer_props.in_slot == u_writer_props.track_slot) && open_covers
              && (open_next == (HOST_BEAT_W + 1)'(u_writer_props.follow_beat))))))
      && (!(u_writer_props.track && u_writer_props.carry_1)
          || (u_buf_writer.s1_data && u_writer_props.has_value && !u_writer_props.emitted
              && u_writer_props.in_open && (u_writer_props.in_slot == u_writer_props.track_slot)
              && open_covers && (u_writer_props.in_idx == open_value_beat + 1'b1)
              && (open_next == (HOST_BEAT_W + 1)'(u_writer_props.follow_beat))
              && (rotated_bits[{u_writer_props.follow_byte, 3'b000}+:8] == u_writer_props.value)));

  // The writer's stage that computes the writes hits the followed place only with the byte's due
  // write, which carries the byte
  localparam int unsigned WAIT_LIMIT = 8;

  logic stage_kept;
  logic cur_hit;
  logic spill_hit;

  assign cur_hit = u_buf_writer.cur_write && (u_buf_writer.cur_addr == u_writer_props.follow_addr)
      && u_buf_writer.cur_lanes[u_writer_props.follow_bus_lane];
  assign spill_hit = u_buf_writer.spill_write
      && (u_buf_writer.spill_addr == u_writer_props.follow_addr)
      && u_buf_writer.spill_lanes[u_writer_props.follow_bus_lane];
  assign stage_kept = !u_writer_props.track
      || ((!cur_hit || (u_writer_props.due_1 && !u_writer_props.due_port_1 && !u_writer_props.sent))
          && (!spill_hit || (u_writer_props.due_1 && u_writer_props.due_port_1
                             && !u_writer_props.sent))
          && (!(u_writer_props.due_1 && u_writer_props.has_value) || (u_writer_props.due_port_1 ?
              (rotated_bits[{u_writer_props.follow_byte, 3'b000}+:8] == u_writer_props.value) :
              (merged_bits[{u_writer_props.follow_byte, 3'b000}+:8] == u_writer_props.value))));

  // A bank queue holds the followed write only between its send and its landing, at the age of
  // the send, every entry is performed by the age limit, and the busy flag is the queue's
  logic [BANKS-1:0] queue_kept;

  for (genvar b = 0; b < BANKS; b++) begin : g_queue_kept
    always_comb begin
      int unsigned hits;
      hits = 0;
      queue_kept[b] = 1'b1;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        logic [DATA_BITS-1:0] entry_bits;
        entry_bits = u_buffer.g_bank[b].u_bank.queue_data[e];
        if (e < 32'(u_buffer.g_bank[b].u_bank.queue_count)) begin
          if ((32'(u_buffer.g_bank[b].u_bank.age[e]) + e) > WAIT_LIMIT) begin
            queue_kept[b] = 1'b0;
          end
          if (u_writer_props.track && (BANK_W'(b) == u_writer_props.follow_bank)
              && (u_buffer.g_bank[b].u_bank.queue_ctl[e].row == u_writer_props.follow_row)
              && u_buffer.g_bank[b].u_bank.queue_ctl[e].lanes[u_writer_props.follow_bus_lane]) begin
            hits++;
            if (!(u_writer_props.sent && !u_writer_props.landed)
                || (32'(u_buffer.g_bank[b].u_bank.age[e]) != 32'(u_writer_props.sent_age))
                || (u_writer_props.has_value
                    && (entry_bits[{u_writer_props.follow_byte, 3'b000}+:8]
                        != u_writer_props.value))) begin
              queue_kept[b] = 1'b0;
            end
          end
        end
      end
      if (hits > 1) begin
        queue_kept[b] = 1'b0;
      end
      if (u_buffer.g_bank[b].u_bank.busy_q
          != (u_buffer.g_bank[b].u_bank.must_write || u_buffer.g_bank[b].u_bank.urgent)) begin
        queue_kept[b] = 1'b0;
      end
      if (u_writer_props.track && u_writer_props.sent && !u_writer_props.landed
          && (BANK_W'(b) == u_writer_props.follow_bank) && (hits != 1)) begin
        queue_kept[b] = 1'b0;
      end
    end
  end

  // Report entries by their place in the writer's report queue, oldest first
  function automatic logic [REPORT_IDX_W:0] report_age(input logic [REPORT_IDX_W-1:0] id);
    return (REPORT_IDX_W + 1)'(REPORT_IDX_W'(id - u_buf_writer.report_head));
  endfunction

  function automatic logic report_waits(input logic [REPORT_IDX_W-1:0] id);
    return report_age(id) < u_buf_writer.report_count;
  endfunction

  // A block of slot t's read, as the shadow holds it
  function automatic logic slot_holds(input logic [SLOT_W-1:0] t, input logic [BLOCK_W-1:0] block);
    slot_holds = 1'b0;
    for (int unsigned j = 0; j < READ_BLOCKS; j++) begin
      if ((READ_BLOCKS_W'(j) < u_writer_props.counts[t]) && (u_writer_props.rows[t][j] == block)) begin
        slot_holds = u_writer_props.live[t];
      end
    end
  endfunction

  // A completion entry of a live read, still waiting in the report queue, whose read holds the
  // block
  function automatic logic entry_covers(input logic [REPORT_IDX_W-1:0] id,
                                        input logic [BLOCK_W-1:0] block);
    logic [SLOT_W-1:0] t;
    t = u_buf_writer.report_entry[id].slot[SLOT_W-1:0];
    return report_waits(
        id
    ) && (u_buf_writer.report_entry[id].kind == RPT_BYTES) && slot_holds(
        t, block
    );
  endfunction

  // The rotate stage writes only blocks of its item's read, and a beat after the first belongs to
  // the open report entry, which is not closed while beats of its completion are still to come
  logic report_kept;
  logic s1_data;
  logic [SLOT_W-1:0] s1_slot;
  logic open_entry;

  assign s1_data = u_buf_writer.s1_data;
  assign s1_slot = u_buf_writer.s1_item.slot[SLOT_W-1:0];
  assign open_entry = report_waits(
      u_buf_writer.open_id
  ) && !u_buf_writer.report_closed[u_buf_writer.open_id] &&
      (u_buf_writer.report_entry[u_buf_writer.open_id].kind == RPT_BYTES);

  always_comb begin
    report_kept = 1'b1;
    if (s1_data) begin
      if (!u_writer_props.live[s1_slot]) begin
        report_kept = 1'b0;
      end
      if (u_buf_writer.cur_write && !slot_holds(s1_slot, block_of(u_buf_writer.cur_addr))) begin
        report_kept = 1'b0;
      end
      if (u_buf_writer.spill_write && !slot_holds(s1_slot, block_of(u_buf_writer.spill_addr))) begin
        report_kept = 1'b0;
      end
      if (!u_buf_writer.s1_item.first && !(open_entry
          && (u_buf_writer.report_entry[u_buf_writer.open_id].slot[SLOT_W-1:0] == s1_slot))) begin
        report_kept = 1'b0;
      end
    end
    if (u_writer_props.in_open
        && !(s1_data && u_buf_writer.s1_item.first && (s1_slot == u_writer_props.in_slot))
        && !(open_entry && (u_buf_writer.report_entry[u_buf_writer.open_id].slot[SLOT_W-1:0]
                            == u_writer_props.in_slot))) begin
      report_kept = 1'b0;
    end
    if (u_writer_props.in_open && s1_data && ((s1_slot != u_writer_props.in_slot)
        || u_buf_writer.s1_item.last || (u_buf_writer.s1_item.host_off != u_writer_props.in_off)
        || (u_buf_writer.s1_item.bytes != u_writer_props.in_bytes)
        || (u_buf_writer.s1_item.first != (u_writer_props.in_idx == (HOST_BEAT_W + 1)'(1))))) begin
      report_kept = 1'b0;
    end
    if ((u_buf_writer.report_count > (REPORT_IDX_W + 1)'(REPORT_DEPTH))
        || (u_buf_writer.report_tail
            != u_buf_writer.report_head + REPORT_IDX_W'(u_buf_writer.report_count))) begin
      report_kept = 1'b0;
    end
  end

  // Each bank's write tracking lists, in order, the write whose done is due, the bank's queue and
  // the write on its way from the writer, each with the report entry of its completion. Entries
  // are waiting completions, in queue order and no younger than the open entry.
  logic [BANKS-1:0] track_kept;

  logic bwr_apart;

  assign bwr_apart = !(bwr_valid[0] && bwr_valid[1]
      && (bwr[0].addr[BANK_W-1:0] == bwr[1].addr[BANK_W-1:0]));

  for (genvar b = 0; b < BANKS; b++) begin : g_track_kept
    logic                   push;
    logic [BEAT_ADDR_W-1:0] push_addr;
    logic [TRACK_IDX_W-1:0] base;
    logic [  TRACK_IDX_W:0] expect_count;

    assign push = (bwr_valid[0] && (bwr[0].addr[BANK_W-1:0] == BANK_W'(b)))
        || (bwr_valid[1] && (bwr[1].addr[BANK_W-1:0] == BANK_W'(b)));
    assign push_addr = (bwr_valid[0] && (bwr[0].addr[BANK_W-1:0] == BANK_W'(b))) ?
        bwr[0].addr[BEAT_ADDR_W-1:0] : bwr[1].addr[BEAT_ADDR_W-1:0];
    assign base = u_buf_writer.g_track[b].read_ptr + TRACK_IDX_W'(u_buffer.g_bank[b].u_bank.done_q);
    assign expect_count = (TRACK_IDX_W + 1)'(push)
        + (TRACK_IDX_W + 1)'(u_buffer.g_bank[b].u_bank.queue_count)
        + (TRACK_IDX_W + 1)'(u_buffer.g_bank[b].u_bank.done_q);

    always_comb begin
      logic [REPORT_IDX_W-1:0] id;
      logic [REPORT_IDX_W-1:0] next_id;
      logic [ BEAT_ADDR_W-1:0] queued_addr;
      track_kept[b] = bwr_apart && (u_buf_writer.g_track[b].count == expect_count)
          && (u_buffer.g_bank[b].u_bank.queue_count <= 2'd2)
          && (u_buffer.g_bank[b].u_bank.busy_q
              == (u_buffer.g_bank[b].u_bank.must_write || u_buffer.g_bank[b].u_bank.urgent))
          && (u_buf_writer.g_track[b].write_ptr
              == u_buf_writer.g_track[b].read_ptr + TRACK_IDX_W'(u_buf_writer.g_track[b].count));
      for (int unsigned p = 0; p < TRACK_DEPTH; p++) begin
        id = u_buf_writer.g_track[b].ids[u_buf_writer.g_track[b].read_ptr+TRACK_IDX_W'(p)];
        next_id = u_buf_writer.g_track[b].ids[u_buf_writer.g_track[b].read_ptr+TRACK_IDX_W'(p+1)];
        if (p < 32'(u_buf_writer.g_track[b].count)) begin
          if (!report_waits(
                  id
              ) || (u_buf_writer.report_entry[id].kind != RPT_BYTES) || (report_age(
                  id
              ) > report_age(
                  u_buf_writer.open_id
              )) || !report_waits(
                  u_buf_writer.open_id
              )) begin
            track_kept[b] = 1'b0;
          end
          if (((p + 1) < 32'(u_buf_writer.g_track[b].count)) && (report_age(
                  id
              ) > report_age(
                  next_id
              ))) begin
            track_kept[b] = 1'b0;
          end
        end
      end
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        id = u_buf_writer.g_track[b].ids[base+TRACK_IDX_W'(e)];
        queued_addr = {u_buffer.g_bank[b].u_bank.queue_ctl[e].row, BANK_W'(b)};
        if ((e < 32'(u_buffer.g_bank[b].u_bank.queue_count)) && !entry_covers(
                id, block_of(queued_addr)
            )) begin
          track_kept[b] = 1'b0;
        end
      end
      id = u_buf_writer.g_track[b].ids[base+TRACK_IDX_W'(u_buffer.g_bank[b].u_bank.queue_count)];
      if (push && !entry_covers(id, block_of(push_addr))) begin
        track_kept[b] = 1'b0;
      end
    end
  end

  // How an entry may leave beside the entry ahead of it, as the writer records it at the push
  function automatic logic [1:0] pair_code(
      input logic [1:0] prev_kind, input logic [MAX_SLOT_W-1:0] prev_slot, input logic [1:0] kind,
      input logic [MAX_SLOT_W-1:0] slot);
    if ((prev_kind == RPT_FENCE) && (kind == RPT_FENCE)) begin
      return PAIR_WAIT;
    end else if ((prev_kind == RPT_FENCE) || (kind == RPT_FENCE) || (prev_slot != slot)) begin
      return PAIR_FREE;
    end else if ((prev_kind == RPT_BYTES) && (kind == RPT_BYTES)) begin
      return PAIR_MERGE;
    end
    return PAIR_WAIT;
  endfunction

  // The release flags and entry copies, worked out a cycle ahead, stand for the head and the entry
  // behind it. Every waiting entry behind the head keeps its pair code with the entry ahead of it,
  // the last push is the tail's, and each bank's position flags follow its ids.
  logic                    release_kept;
  logic [REPORT_IDX_W-1:0] second_id;
  logic [REPORT_IDX_W-1:0] last_id;

  assign second_id = u_buf_writer.report_head + REPORT_IDX_W'(1);
  assign last_id   = u_buf_writer.report_tail - REPORT_IDX_W'(1);

  always_comb begin
    release_kept = (u_buf_writer.head_valid == (u_buf_writer.report_count != '0))
        && (u_buf_writer.second_valid == (u_buf_writer.report_count > (REPORT_IDX_W + 1)'(1)))
        && (!u_buf_writer.head_valid
            || (u_buf_writer.head_closed == u_buf_writer.report_closed[u_buf_writer.report_head]))
        && (!u_buf_writer.second_valid
            || ((u_buf_writer.second_closed == u_buf_writer.report_closed[second_id])
                && (u_buf_writer.second_pair == u_buf_writer.report_pair[second_id])))
        && (u_buf_writer.head_entry == u_buf_writer.report_entry[u_buf_writer.report_head])
        && (u_buf_writer.report_ahead[1] == second_id)
        && (u_buf_writer.report_ahead[2] == u_buf_writer.report_head + REPORT_IDX_W'(2))
        && (u_buf_writer.report_ahead[3] == u_buf_writer.report_head + REPORT_IDX_W'(3))
        && (u_buf_writer.second_entry == u_buf_writer.report_entry[second_id])
        && ((u_buf_writer.report_count == '0)
            || ((u_buf_writer.last_kind == u_buf_writer.report_entry[last_id].kind)
                && (u_buf_writer.last_slot == u_buf_writer.report_entry[last_id].slot)));
    for (int unsigned e = 0; e < REPORT_DEPTH; e++) begin
      if (report_waits(
              REPORT_IDX_W'(e)
          ) && (REPORT_IDX_W'(e) != u_buf_writer.report_head) &&
              (u_buf_writer.report_pair[e] != pair_code(
              u_buf_writer.report_entry[REPORT_IDX_W'(e-1)].kind,
              u_buf_writer.report_entry[REPORT_IDX_W'(e-1)].slot,
              u_buf_writer.report_entry[e].kind,
              u_buf_writer.report_entry[e].slot
          ))) begin
        release_kept = 1'b0;
      end
    end
  end

  logic [BANKS-1:0] flags_kept;

  for (genvar b = 0; b < BANKS; b++) begin : g_flags_kept
    always_comb begin
      flags_kept[b] = 1'b1;
      for (int unsigned p = 0; p < TRACK_DEPTH; p++) begin
        if (u_buf_writer.g_track[b].live[p] != ({1'b0, TRACK_IDX_W'(TRACK_IDX_W'(p)
            - u_buf_writer.g_track[b].read_ptr)} < u_buf_writer.g_track[b].count)) begin
          flags_kept[b] = 1'b0;
        end
        if (u_buf_writer.g_track[b].live[p] && ((u_buf_writer.g_track[b].head_match[p]
            != (u_buf_writer.g_track[b].ids[p] == u_buf_writer.report_head))
            || (u_buf_writer.g_track[b].second_match[p]
                != (u_buf_writer.g_track[b].ids[p] == second_id)))) begin
          flags_kept[b] = 1'b0;
        end
      end
    end
  end

  // An entry leaves only once none of its writes is tracked in any bank, a write performed in the
  // same cycle aside
  logic [BANKS-1:0] written_bank;
  logic             written_ok;

  for (genvar b = 0; b < BANKS; b++) begin : g_written
    always_comb begin
      written_bank[b] = 1'b1;
      for (int unsigned p = 0; p < TRACK_DEPTH; p++) begin
        logic [REPORT_IDX_W-1:0] id;
        id = u_buf_writer.g_track[b].ids[u_buf_writer.g_track[b].read_ptr+TRACK_IDX_W'(p)];
        if ((p < 32'(u_buf_writer.g_track[b].count)) && !((p == 0) && bwr_done[b])) begin
          if ((u_buf_writer.head_ready && (id == u_buf_writer.report_head))
              || (u_buf_writer.second_go && (id == second_id))) begin
            written_bank[b] = 1'b0;
          end
        end
      end
    end
  end

  assign written_ok = (written_bank == '1)
      && !(u_buf_writer.head_ready && !u_buf_writer.report_closed[u_buf_writer.report_head])
      && !(u_buf_writer.second_go && !u_buf_writer.report_closed[second_id]);

  // The two report lanes of a cycle: lane 1 only with lane 0, never one slot twice unless a fence
  // is one of them, never two fences, and two entries merged only when both are completions of
  // one slot
  logic lanes_ok;

  assign lanes_ok = (!u_buf_writer.rpt1_valid || (u_buf_writer.rpt0_valid
      && ((u_buf_writer.rpt0.slot != u_buf_writer.rpt1.slot)
          || (u_buf_writer.rpt0.kind == RPT_FENCE) || (u_buf_writer.rpt1.kind == RPT_FENCE))
      && !((u_buf_writer.rpt0.kind == RPT_FENCE) && (u_buf_writer.rpt1.kind == RPT_FENCE))))
      && (!u_buf_writer.merge || ((u_buf_writer.head_entry.kind == RPT_BYTES)
          && (u_buf_writer.second_entry.kind == RPT_BYTES)
          && (u_buf_writer.head_entry.slot == u_buf_writer.second_entry.slot)));

`ifdef GFR_WRITER_FREE
  // The free rule's proof needs the map and the open item, but nothing of the followed byte
  always_comb begin
    if (rst_n) begin
      p3_writer_report_written : assert (written_ok);
      p3_writer_report_lanes : assert (lanes_ok);
      writer_release_kept : assert (release_kept && (flags_kept == '1));
      writer_report_kept : assert (report_kept);
      writer_track_kept : assert (track_kept == '1);
      writer_map_kept : assert (map_kept);
      writer_blocks_owned : assert (blocks_owned);
      writer_open_kept : assert (open_kept);
    end
  end
`elsif GFR_WRITER_INVARIANTS
  always_comb begin
    if (rst_n) begin
      writer_stage_kept : assert (stage_kept);
      writer_queue_kept : assert (queue_kept == '1);
      writer_map_kept : assert (map_kept);
      writer_blocks_owned : assert (blocks_owned);
      writer_open_kept : assert (open_kept);
      writer_follow_kept : assert (follow_kept);
      writer_carry_kept : assert (carry_kept);
    end
  end
`endif

endmodule
