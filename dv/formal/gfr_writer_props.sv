// Buffer writer byte properties

module gfr_writer_props
  import gfr_pkg::*;
#(
    parameter  gfr_cfg_t    CFG          = GFR_CFG_FORMAL,
    parameter  int unsigned LAND_LIMIT   = 10,
    localparam int unsigned DATA_BYTES   = CFG.data_bytes,
    localparam int unsigned DATA_BITS    = DATA_BYTES * 8,
    localparam int unsigned HOST_POS_W   = $clog2(CFG.max_mrrs),
    localparam int unsigned SLOT_W       = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W       = clog2_min1(CFG.funcs)
) (
    input logic clk,
    input logic rst_n,

    // Choice of the followed read and byte, used by the proof only
    input logic                  pick,
    input logic [HOST_POS_W-1:0] pick_seed,

    // Writer inputs
    input logic                          issue_valid,
    input gfr_issue_t                    issue,
    input logic                          cw_valid,
    input gfr_cw_t                       cw,
    input logic          [DATA_BITS-1:0] cw_data,
    input logic                          cwe_valid,
    input gfr_cw_t                       cwe,

    // Writer outputs
    input logic         [1:0]                bwr_valid,
    input gfr_bank_wr_t [1:0]                bwr,
    input logic         [1:0][DATA_BITS-1:0] bwr_data,

    // Blocks of a read freed, or of every read of a function
    input logic              end_valid,
    input logic [SLOT_W-1:0] end_slot,
    input logic              func_end_valid,
    input logic [FUNC_W-1:0] func_end_func
);

  // Geometry
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned BEAT_BYTE_W = $clog2(DATA_BYTES);
  localparam int unsigned LANES = cfg_lanes(CFG);
  localparam int unsigned LANE_BYTE_W = $clog2(LANE_BYTES);
  localparam int unsigned LANE_IDX_W = clog2_min1(LANES);
  localparam int unsigned HOST_BEAT_W = HOST_POS_W - BEAT_BYTE_W;
  localparam int unsigned HOST_LANE_W = HOST_POS_W - LANE_BYTE_W;
  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned BLOCK_BEATS = cfg_beats_per_block(CFG);
  localparam int unsigned BLOCK_BEAT_W = $clog2(BLOCK_BEATS);
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BLOCK_BEAT_W;
  localparam int unsigned BANK_ROW_W = BEAT_ADDR_W - BANK_W;
  localparam int unsigned WIDE_W = READ_LEN_W + 2;
  localparam int unsigned AGE_W = $clog2(LAND_LIMIT + 1);

  typedef logic [WIDE_W-1:0] wide_t;

  // Shadow of every read's blocks, from the issue broadcast
  logic [SLOTS-1:0]                                  live;
  logic [SLOTS-1:0][READ_BLOCKS-1:0][   BLOCK_W-1:0] rows;
  logic [SLOTS-1:0][  BLOCK_BEAT_W-1:0]              places;
  logic [SLOTS-1:0][ READ_BLOCKS_W-1:0]              counts;
  logic [SLOTS-1:0][        FUNC_W-1:0]              funcs;
  logic [BLOCKS-1:0]                                 owned;

  logic                                              new_read;
  logic [SLOT_W-1:0]                                 new_slot;
  logic [SLOTS-1:0]                                  end_hit;

  assign new_read = issue_valid && !issue.reissue && !issue.flush;
  assign new_slot = issue.slot[SLOT_W-1:0];

  always_comb begin
    for (int unsigned t = 0; t < SLOTS; t++) begin
      end_hit[t] = live[t] && ((end_valid && (end_slot == SLOT_W'(t)))
          || (func_end_valid && (funcs[t] == func_end_func)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live  <= '0;
      owned <= '0;
    end else begin
      if (end_valid || func_end_valid) begin
        for (int unsigned t = 0; t < SLOTS; t++) begin
          if (end_hit[t]) begin
            live[t] <= 1'b0;
            for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
              if (READ_BLOCKS_W'(i) < counts[t]) begin
                owned[rows[t][i]] <= 1'b0;
              end
            end
          end
        end
      end
      if (new_read) begin
        live[new_slot] <= 1'b1;
        for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
          if (READ_BLOCKS_W'(i) < issue.nblocks) begin
            owned[issue.row[i][BLOCK_W-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  // Rows are read only while their slot is live
  always_ff @(posedge clk) begin
    if (new_read) begin
      places[new_slot] <= issue.place[BLOCK_BEAT_W-1:0];
      counts[new_slot] <= issue.nblocks;
      funcs[new_slot]  <= issue.func[FUNC_W-1:0];
      for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
        rows[new_slot][i] <= issue.row[i][BLOCK_W-1:0];
      end
    end
  end

  // Issue rule: a free slot, blocks that no live read holds, each once, and room for every host
  // beat from the start beat
  logic  issue_ok;
  wide_t issue_lane;
  wide_t issue_last_beat;

  assign issue_lane = wide_t'(issue.addr_lo[BEAT_BYTE_W-1:0]);
  assign issue_last_beat = (issue_lane + wide_t'(issue.length) - wide_t'(1)) >> BEAT_BYTE_W;

  always_comb begin
    issue_ok = !live[new_slot] && (issue.nblocks != '0)
        && (32'(issue.nblocks) <= READ_BLOCKS) && (issue.length != '0)
        && ((32'(issue_last_beat) + 32'(issue.place[BLOCK_BEAT_W-1:0]))
            < (32'(issue.nblocks) << BLOCK_BEAT_W));
    for (int unsigned i = 0; i < READ_BLOCKS; i++) begin
      if (READ_BLOCKS_W'(i) < issue.nblocks) begin
`ifdef FORMAL
        // The proof compares with every live read, which a bitmap would turn into a counting
        // argument that the solver finds hard
        for (int unsigned t = 0; t < SLOTS; t++) begin
          for (int unsigned j = 0; j < READ_BLOCKS; j++) begin
            if (live[t] && (READ_BLOCKS_W'(j) < counts[t])
                && (issue.row[i][BLOCK_W-1:0] == rows[t][j])) begin
              issue_ok = 1'b0;
            end
          end
        end
`else
        if (owned[issue.row[i][BLOCK_W-1:0]]) begin
          issue_ok = 1'b0;
        end
`endif
        for (int unsigned j = 0; j < i; j++) begin
          if (issue.row[i][BLOCK_W-1:0] == issue.row[j][BLOCK_W-1:0]) begin
            issue_ok = 1'b0;
          end
        end
      end
    end
    if (!new_read) begin
      issue_ok = 1'b1;
    end
  end

  // Writer items as packets
  logic                  in_open;
  logic [    SLOT_W-1:0] in_slot;
  logic [READ_LEN_W-1:0] in_off;
  logic [READ_LEN_W-1:0] in_bytes;
  logic                  in_poison;
  logic [ HOST_BEAT_W:0] in_idx;
  logic                  in_data;
  logic [    SLOT_W-1:0] cw_slot;
  wide_t                 cw_beats;
  wide_t                 cw_last_beat;
  logic                  frame_ok;
  logic                  live_ok;
  logic                  fit_ok;
  logic                  end_ok;

  assign in_data = cw_valid && (cw.kind == CW_DATA);
  assign cw_slot = cw.slot[SLOT_W-1:0];
  assign cw_beats = ((wide_t'(cw.host_off[1:0]) + wide_t'(cw.bytes) - wide_t'(1)) >> BEAT_BYTE_W)
      + wide_t'(1);
  assign cw_last_beat = (wide_t'(cw.host_off) + wide_t'(cw.bytes) - wide_t'(1)) >> BEAT_BYTE_W;

  always_comb begin
    frame_ok = 1'b1;
    if (cw_valid) begin
      if (cw.kind == CW_END) begin
        frame_ok = !in_open && cw.first && cw.last;
      end else if (cw.kind != CW_DATA) begin
        frame_ok = 1'b0;
      end else if (!in_open) begin
        frame_ok = cw.first && (cw.bytes != '0) && (cw.last == (cw_beats == wide_t'(1)));
      end else begin
        frame_ok = !cw.first && (cw_slot == in_slot) && (cw.host_off == in_off)
            && (cw.bytes == in_bytes) && (cw.poisoned == in_poison)
            && (cw.last == (wide_t'(in_idx) + wide_t'(1) == cw_beats));
      end
    end
    if (cwe_valid && (cwe.kind == CW_DATA)) begin
      frame_ok = 1'b0;
    end
  end

  assign live_ok = !in_data || live[cw_slot];
  assign fit_ok = !(in_data && cw.first) ||
      ((32'(cw_last_beat) + 32'(places[cw_slot])) < (32'(counts[cw_slot]) << BLOCK_BEAT_W));

  // A read's blocks are freed only once its items have passed
  assign end_ok = !(in_open && end_hit[in_slot]) && !(in_data && end_hit[cw_slot]);

  // A read's blocks are freed only once the writer has reported every completion of the read,
  // so none is left in its rotate stage or its report queue. Both are read inside the writer,
  // whose report queue holds REPORT_DEPTH entries.
  localparam int unsigned REPORT_DEPTH = 64;
  localparam int unsigned REPORT_IDX_W = $clog2(REPORT_DEPTH);

  logic free_ok;

  always_comb begin
    free_ok = !(u_buf_writer.s1_valid && (u_buf_writer.s1_item.kind == CW_DATA)
        && end_hit[u_buf_writer.s1_item.slot[SLOT_W-1:0]]);
    for (int unsigned e = 0; e < REPORT_DEPTH; e++) begin
      if (((REPORT_IDX_W + 1)'(REPORT_IDX_W'(REPORT_IDX_W'(e) - u_buf_writer.report_head))
           < u_buf_writer.report_count)
          && (u_buf_writer.report_entry[e].kind == RPT_BYTES)
          && end_hit[u_buf_writer.report_entry[e].slot[SLOT_W-1:0]]) begin
        free_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open   <= 1'b0;
      in_slot   <= '0;
      in_off    <= '0;
      in_bytes  <= '0;
      in_poison <= 1'b0;
      in_idx    <= '0;
    end else if (in_data) begin
      in_open <= !cw.last;
      if (cw.first) begin
        in_slot   <= cw_slot;
        in_off    <= cw.host_off;
        in_bytes  <= cw.bytes;
        in_poison <= cw.poisoned;
        in_idx    <= (HOST_BEAT_W + 1)'(1);
      end else begin
        in_idx <= in_idx + (HOST_BEAT_W + 1)'(1);
      end
    end
  end

  // Followed read, byte and buffer place
  logic                      track;
  logic [        SLOT_W-1:0] track_slot;
  logic [    HOST_POS_W-1:0] track_pos;
  logic                      pick_now;
  logic                      track_end;
  logic [    HOST_POS_W-1:0] seed;
  wide_t                     pick_pos;
  logic [   HOST_BEAT_W-1:0] follow_beat;
  logic [   HOST_BEAT_W-1:0] follow_place;
  logic [       BLOCK_W-1:0] follow_block;
  logic [   BEAT_ADDR_W-1:0] follow_addr;
  logic [        BANK_W-1:0] follow_bank;
  logic [    BANK_ROW_W-1:0] follow_row;
  logic [   BEAT_BYTE_W-1:0] follow_byte;
  logic [   HOST_LANE_W-1:0] follow_lane;
  logic [LANE_BYTE_W-1:0]    follow_lane_byte;
  logic [     LANE_IDX_W-1:0] follow_bus_lane;

`ifdef FORMAL
  assign seed = pick_seed;
`else
  logic [HOST_POS_W-1:0] seed_count;

  // Step the followed offset through the reads in simulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_count <= '0;
    end else begin
      seed_count <= seed_count + HOST_POS_W'(37);
    end
  end

  assign seed = seed_count ^ pick_seed;
`endif

  assign pick_now = pick && new_read && !track && issue_ok;
  assign pick_pos = (wide_t'(seed) < wide_t'(issue.length)) ? issue_lane + wide_t'(seed) : issue_lane;

  assign follow_beat = track_pos[HOST_POS_W-1:BEAT_BYTE_W];
  assign follow_place = follow_beat + HOST_BEAT_W'(places[track_slot]);
  assign follow_block = rows[track_slot][follow_place[HOST_BEAT_W-1:BLOCK_BEAT_W]];
  assign follow_addr = {follow_block, follow_place[BLOCK_BEAT_W-1:0]};
  assign follow_bank = follow_addr[BANK_W-1:0];
  assign follow_row = follow_addr[BEAT_ADDR_W-1:BANK_W];
  assign follow_byte = track_pos[BEAT_BYTE_W-1:0];
  assign follow_lane = track_pos[HOST_POS_W-1:LANE_BYTE_W];
  assign follow_lane_byte = track_pos[LANE_BYTE_W-1:0];
  assign follow_bus_lane = LANE_IDX_W'(follow_byte >> LANE_BYTE_W);

  // The followed item is the one item of the read whose lanes hold the byte
  wide_t first_lane;
  wide_t last_lane;
  logic  item_covers;
  logic  item_holds;
  logic [ HOST_POS_W-1:0] item_skip;
  logic [HOST_BEAT_W-1:0] value_beat;
  logic [BEAT_BYTE_W-1:0] value_byte;
  logic [HOST_BEAT_W-1:0] beat_index;
  logic [HOST_BEAT_W-1:0] beat_host;
  logic                   emit_now;
  logic                   emit_spill;
  logic  follow_beat_in;

  assign first_lane = wide_t'(cw.host_off) >> LANE_BYTE_W;
  assign last_lane = (wide_t'(cw.host_off) + wide_t'(cw.bytes) - wide_t'(1)) >> LANE_BYTE_W;
  assign item_covers = (first_lane <= wide_t'(follow_lane)) && (wide_t'(follow_lane) <= last_lane);
  assign item_holds = (wide_t'(cw.host_off) <= wide_t'(track_pos))
      && (wide_t'(track_pos) < wide_t'(cw.host_off) + wide_t'(cw.bytes));

  // Beat of the packet that carries the byte, and the write that takes it to the buffer
  // Host beats count from the lane of the read's first byte, and a packet's beat i fills host beat
  // i of the packet, with the rest of its last beat spilling into the next
  assign item_skip = track_pos - {cw.host_off[HOST_POS_W-1:2], 2'b00};
  assign value_beat = item_skip[HOST_POS_W-1:BEAT_BYTE_W];
  assign value_byte = item_skip[BEAT_BYTE_W-1:0];
  assign beat_index = cw.first ? '0 : in_idx[HOST_BEAT_W-1:0];
  assign beat_host = cw.host_off[HOST_POS_W-1:BEAT_BYTE_W] + beat_index;
  assign emit_spill = cw.last
      && ((HOST_BEAT_W + 1)'(beat_host) + (HOST_BEAT_W + 1)'(1) == (HOST_BEAT_W + 1)'(follow_beat));
  assign emit_now = (beat_host == follow_beat) || emit_spill;
  assign follow_beat_in = track && in_data && (cw_slot == track_slot) && item_covers;

  logic lane_once_ok;
  logic covered;
  logic emitted;
  logic has_value;
  logic [7:0] value;
  logic due_1;
  logic due_2;
  logic due_port_1;
  logic due_port_2;
  logic carry_1;
  logic carry_wait;
  logic sent;
  logic landed;
  logic [AGE_W-1:0] sent_age;

  assign lane_once_ok = !(follow_beat_in && cw.first && covered);

  assign track_end = track && (end_hit[track_slot] ||
      (cwe_valid && (cwe.kind == CW_RESET) && (cwe.slot[SLOT_W-1:0] == track_slot)));

  // Buffer writes that reach the followed byte's place
  logic [1:0] out_hit;
  logic [BANKS-1:0][LANES-1:0] bank_hit;
  logic [BANKS-1:0][LANES-1:0][7:0] bank_byte;
  logic ram_hit;
  logic [7:0] ram_byte;

  for (genvar k = 0; k < 2; k++) begin : g_out
    assign out_hit[k] = bwr_valid[k] && (bwr[k].addr[BEAT_ADDR_W-1:0] == follow_addr)
        && bwr[k].lanes[follow_bus_lane];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_tap
    for (genvar l = 0; l < LANES; l++) begin : g_lane_tap
      assign bank_hit[b][l] = u_buffer.g_bank[b].u_bank.g_lane[l].u_ram.ce
          && u_buffer.g_bank[b].u_bank.g_lane[l].u_ram.we
          && (u_buffer.g_bank[b].u_bank.g_lane[l].u_ram.addr == follow_row);
      assign bank_byte[b][l] =
          u_buffer.g_bank[b].u_bank.g_lane[l].u_ram.wdata[{follow_lane_byte, 3'b000}+:8];
    end
  end

  assign ram_hit  = bank_hit[follow_bank][follow_bus_lane];
  assign ram_byte = bank_byte[follow_bank][follow_bus_lane];

  // The followed write is in flight from its send until the bank performs it, which a lone push
  // into an empty, unread bank does in the cycle of the send
  logic due_now;
  logic pending;

  assign due_now = track && due_2;
  assign pending = track && ((due_now && !sent) || (sent && !landed));

  // Follow the byte from the writer's input to the bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track      <= 1'b0;
      track_slot <= '0;
      track_pos  <= '0;
      covered    <= 1'b0;
      emitted    <= 1'b0;
      has_value  <= 1'b0;
      value      <= '0;
      due_1      <= 1'b0;
      due_2      <= 1'b0;
      due_port_1 <= 1'b0;
      due_port_2 <= 1'b0;
      carry_1    <= 1'b0;
      carry_wait <= 1'b0;
      sent       <= 1'b0;
      landed     <= 1'b0;
      sent_age   <= '0;
    end else begin
      due_1      <= 1'b0;
      due_2      <= due_1;
      due_port_2 <= due_port_1;
      carry_1    <= 1'b0;
      carry_wait <= carry_1 || (carry_wait && !due_1);
      if (track && sent && !landed && (sent_age != AGE_W'(LAND_LIMIT))) begin
        sent_age <= sent_age + AGE_W'(1);
      end
      if (track && due_2) begin
        sent     <= 1'b1;
        sent_age <= '0;
      end
      if (pending && ram_hit) begin
        landed <= 1'b1;
      end
      if (follow_beat_in) begin
        covered <= 1'b1;
        if (item_holds && (beat_index == value_beat)) begin
          has_value <= 1'b1;
          value     <= cw_data[{value_byte, 3'b000}+:8];
          carry_1   <= (beat_host != follow_beat) && !cw.last;
        end
        if (emit_now) begin
          emitted    <= 1'b1;
          due_1      <= 1'b1;
          due_port_1 <= emit_spill;
        end
      end
      if (track_end) begin
        track <= 1'b0;
      end else if (pick_now) begin
        track      <= 1'b1;
        track_slot <= new_slot;
        track_pos  <= HOST_POS_W'(pick_pos);
        covered    <= 1'b0;
        emitted    <= 1'b0;
        has_value  <= 1'b0;
        sent       <= 1'b0;
        landed     <= 1'b0;
        sent_age   <= '0;
        carry_wait <= 1'b0;
        due_2      <= 1'b0;
      end
    end
  end

  // The byte is sent once, at its beat, to its place; nothing else writes that place while the
  // read holds it, and the bank performs the write with the byte
  logic place_ok;
  logic once_ok;
  logic lands_ok;

  assign place_ok = !due_now || (out_hit[due_port_2]
      && (!has_value || (bwr_data[due_port_2][{follow_byte, 3'b000}+:8] == value)));
  assign once_ok = !track
      || ((!out_hit[0] || (due_now && !due_port_2 && !sent))
          && (!out_hit[1] || (due_now && due_port_2 && !sent))
          && (!ram_hit || pending));
  assign lands_ok = !pending || (ram_hit ? (!has_value || (ram_byte == value))
      : (!sent || (sent_age < AGE_W'(LAND_LIMIT))));

  // No write waits in the writer or a bank for a block that no live read holds
  localparam int unsigned BANK_DEPTH = 3;

  logic [BLOCKS-1:0] held;
  logic [ BANKS-1:0] bank_clean;
  logic              clean_ok;

  always_comb begin
`ifdef FORMAL
    held = '0;
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      for (int unsigned t = 0; t < SLOTS; t++) begin
        for (int unsigned j = 0; j < READ_BLOCKS; j++) begin
          if (live[t] && (READ_BLOCKS_W'(j) < counts[t]) && (rows[t][j] == BLOCK_W'(b))) begin
            held[b] = 1'b1;
          end
        end
      end
    end
`else
    held = owned;
`endif
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_clean
    always_comb begin
      bank_clean[b] = 1'b1;
      for (int unsigned e = 0; e < BANK_DEPTH; e++) begin
        logic [BEAT_ADDR_W-1:0] queued_addr;
        queued_addr = {u_buffer.g_bank[b].u_bank.queue_ctl[e].row, BANK_W'(b)};
        if ((e < 32'(u_buffer.g_bank[b].u_bank.queue_count))
            && !held[queued_addr[BEAT_ADDR_W-1:BLOCK_BEAT_W]]) begin
          bank_clean[b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    clean_ok = (bank_clean == '1);
    if (u_buf_writer.cur_write && !held[u_buf_writer.cur_addr[BEAT_ADDR_W-1:BLOCK_BEAT_W]]) begin
      clean_ok = 1'b0;
    end
    if (u_buf_writer.spill_write
        && !held[u_buf_writer.spill_addr[BEAT_ADDR_W-1:BLOCK_BEAT_W]]) begin
      clean_ok = 1'b0;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (bwr_valid[k] && !held[bwr[k].addr[BEAT_ADDR_W-1:BLOCK_BEAT_W]]) begin
        clean_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
`ifdef GFR_WRITER_TOP
  // Top-level form, the free rules checked against the real checker, scoreboard and egress
  always_comb begin
    if (rst_n) begin
      p3_writer_end_idle : assert (end_ok);
      p3_writer_free_reported : assert (free_ok);
    end
  end
`else
  // Proof form, the checker's, splitter's and pools' guarantees are assumptions
  always_comb begin
    if (rst_n) begin
      writer_in_frame : assume (frame_ok);
      writer_in_live : assume (live_ok);
      writer_in_fits : assume (fit_ok);
      writer_in_lane_once : assume (lane_once_ok);
      writer_issue_owned : assume (issue_ok);
      writer_end_idle : assume (end_ok);
    end
  end

`ifndef GFR_WRITER_INVARIANTS
  // The byte proof takes the free rule's outcome as given, so only the other jobs need the rule
  always_comb begin
    if (rst_n) begin
      writer_free_reported : assume (free_ok);
    end
  end
`endif

`ifdef GFR_WRITER_REACH
  // Reach checks, the followed byte lands in its bank from the queue, or in the cycle of its
  // send through the bypass
  always_comb begin
    if (rst_n) begin
`ifdef GFR_WRITER_BYPASS
      reach_write_bypass : assert (!(due_now && !sent && ram_hit && has_value));
`else
      reach_write : assert (!(track && sent && !landed && ram_hit && has_value));
`endif
    end
  end
`elsif GFR_WRITER_FREE
  always_comb begin
    if (rst_n) begin
      p3_writer_free_clean : assert (clean_ok);
    end
  end
`else
  // The byte properties take the free rule's outcome from the writer_free job, which proves it
  always_comb begin
    if (rst_n) begin
      writer_free_clean : assume (clean_ok);
      p3_writer_byte_place : assert (place_ok);
      p3_writer_byte_once : assert (once_ok);
      p3_writer_byte_lands : assert (lands_ok);
    end
  end
`endif
`endif
`else
  // Count the followed bytes that reached their bank, and those written in the cycle of their
  // send, to show that the checks ran on both paths
  int unsigned landed_count;
  int unsigned bypass_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_count <= 0;
      bypass_count <= 0;
    end else if (pending && ram_hit) begin
      landed_count <= landed_count + 1;
      if (!sent) begin
        bypass_count <= bypass_count + 1;
      end
    end
  end

  final
    $display("writer byte checks: %0d followed bytes written to their bank, %0d through the bypass",
             landed_count, bypass_count);

  // Simulation form, with the guarantees checked against the real neighbours
  p3_writer_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_ok)
  else $error("writer item out of its packet, slot %0d offset %0d", cw.slot, cw.host_off);

  p3_writer_in_live :
  assert property (@(posedge clk) disable iff (!rst_n) live_ok)
  else $error("writer item for slot %0d, which holds no blocks", cw.slot);

  p3_writer_in_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fit_ok)
  else $error("writer item at %0d of %0d bytes past its read's blocks", cw.host_off, cw.bytes);

  p3_writer_in_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n) lane_once_ok)
  else $error("second item of slot %0d in the followed lane", cw.slot);

  p3_writer_issue_owned :
  assert property (@(posedge clk) disable iff (!rst_n) issue_ok)
  else $error("read issued on slot %0d with blocks already held", issue.slot);

  p3_writer_end_idle :
  assert property (@(posedge clk) disable iff (!rst_n) end_ok)
  else $error("blocks freed while an item of their read is open");

  p3_writer_free_reported :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok)
  else $error("blocks freed while a completion of their read is not yet reported");

  p3_writer_free_clean :
  assert property (@(posedge clk) disable iff (!rst_n) clean_ok)
  else $error("write waiting for a block that no live read holds");

  p3_writer_byte_place :
  assert property (@(posedge clk) disable iff (!rst_n) place_ok)
  else $error("followed byte of slot %0d not written at beat %0h", track_slot, follow_addr);

  p3_writer_byte_once :
  assert property (@(posedge clk) disable iff (!rst_n) once_ok)
  else $error("second write to the followed beat %0h of slot %0d", follow_addr, track_slot);

  p3_writer_byte_lands :
  assert property (@(posedge clk) disable iff (!rst_n) lands_ok)
  else $error("followed write to beat %0h lost or changed in its bank", follow_addr);
`endif

endmodule
