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
    input logic                 issue_valid,
    input gfr_issue_t           issue,
    input logic                 cw_valid,
    input gfr_cw_t              cw,
    input logic [DATA_BITS-1:0] cw_data,
    input logic                 cwe_valid,
    input gfr_cw_t              cwe,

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
  localparam int unsigned WIDE_W = READ_LEN_W + 2;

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
      .rpt_valid       (),
      .rpt             (),
      .rpte_valid      (),
      .rpte            (),
      .fence_done_valid(),
      .fence_done_func (),
      .rpt_hold        (),
      .rpt_low         ()
  );

  gfr_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .bwr_valid (bwr_valid),
      .bwr       (bwr),
      .bwr_data  (bwr_data),
      .bwr_done  (bwr_done),
      .brd_valid (brd_valid),
      .brd_addr  (brd_addr),
      .brd_gnt   (),
      .brd_busy  (),
      .brd_rvalid(),
      .brd_data  (),
      .brd_poison()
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

  // The followed read starts with no write to its blocks left over from their last owner, as the
  // blocks are freed only after the read that held them is done
  logic [BLOCK_W-1:0] pick_block[READ_BLOCKS];
  logic               pick_clean;

  always_comb begin
    pick_clean = 1'b1;
    for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
      pick_block[i] = issue.row[i][BLOCK_W-1:0];
      if (READ_BLOCKS_W'(i) < issue.nblocks) begin
        if (u_buf_writer.cur_write && (block_of(u_buf_writer.cur_addr) == pick_block[i])) begin
          pick_clean = 1'b0;
        end
        if (u_buf_writer.spill_write && (block_of(u_buf_writer.spill_addr) == pick_block[i])) begin
          pick_clean = 1'b0;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          if (bwr_valid[k] && (block_of(bwr[k].addr[BEAT_ADDR_W-1:0]) == pick_block[i])) begin
            pick_clean = 1'b0;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_queue_clean
    logic clean;

    always_comb begin
      clean = 1'b1;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
          if ((e < 32'(u_buffer.g_bank[b].u_bank.queue_count))
              && (READ_BLOCKS_W'(i) < issue.nblocks)
              && (block_of({u_buffer.g_bank[b].u_bank.queue_ctl[e].row, BANK_W'(b)})
                  == pick_block[i])) begin
            clean = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_n && u_writer_props.pick_now) begin
        writer_pick_queue_clean : assume (clean);
      end
    end
  end

  always_comb begin
    if (rst_n && u_writer_props.pick_now) begin
      writer_pick_clean : assume (pick_clean);
    end
  end

  // Helper invariants, each proved with the properties
  logic map_kept;
  logic blocks_owned;
  logic open_kept;
  logic follow_kept;
  logic carry_kept;
  logic [DATA_BITS-1:0] merged_bits;
  logic [DATA_BITS-1:0] rotated_bits;

  assign merged_bits = u_buf_writer.merged_dws;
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
  wide_t                  open_first_lane;
  wide_t                  open_last_lane;
  logic                   open_covers;
  logic [HOST_BEAT_W:0]   open_next;

  assign open_first_lane = wide_t'(u_writer_props.in_off) >> LANE_BYTE_W;
  assign open_last_lane = (wide_t'(u_writer_props.in_off) + wide_t'(u_writer_props.in_bytes)
      - wide_t'(1)) >> LANE_BYTE_W;
  assign open_covers = (open_first_lane <= wide_t'(u_writer_props.follow_lane))
      && (wide_t'(u_writer_props.follow_lane) <= open_last_lane);
  assign open_next = (HOST_BEAT_W + 1)'(u_writer_props.in_off[HOST_POS_W-1:BEAT_BYTE_W])
      + u_writer_props.in_idx;

  // Packet beat that holds the followed byte, counted from the DW of the packet's offset
  logic [HOST_POS_W-1:0] open_skip;
  logic [HOST_BEAT_W:0]  open_value_beat;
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

  logic                 stage_kept;
  logic                 cur_hit;
  logic                 spill_hit;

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

`ifdef GFR_WRITER_INVARIANTS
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
