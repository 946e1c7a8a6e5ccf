// Buffer writer

module gfr_buf_writer
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type issue_t = gfr_issue_t,
    parameter type cw_t = gfr_cw_t,
    parameter type bank_wr_t = gfr_bank_wr_t,
    parameter type rpt_t = gfr_sb_rpt_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned BANK_W = $clog2(CFG.banks)
) (
    input logic clk,
    input logic rst_n,

    // Block rows of new reads
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot, the row and the kind of issue are needed here.
    input logic   issue_valid,
    input issue_t issue,
    // verilator lint_on UNUSEDSIGNAL

    // Accepted completion beats, and events behind them
    input logic                 cw_valid,
    input cw_t                  cw,
    input logic [DATA_BITS-1:0] cw_data,
    input logic                 cwe_valid,
    // verilator lint_off UNUSEDSIGNAL
    // An event item carries only its kind, slot and function.
    input cw_t                  cwe,
    // verilator lint_on UNUSEDSIGNAL

    // Writes to the buffer
    output logic     [      1:0]                bwr_valid,
    output bank_wr_t [      1:0]                bwr,
    output logic     [      1:0][DATA_BITS-1:0] bwr_data,
    input  logic     [BANKS-1:0]                bwr_done,

    // Writes of the next cycle, for the banks' busy flags
    output logic [1:0]             bwr_next_valid,
    output logic [1:0][BANK_W-1:0] bwr_next_bank,

    // Reports to the scoreboard, lane 1 younger in each cycle
    output logic [           1:0] rpt_valid,
    output rpt_t [           1:0] rpt,
    output logic                  fence_done_valid,
    output logic [MAX_FUNC_W-1:0] fence_done_func,

    // Report queue near full, hold events
    output logic rpt_hold,

    // Report queue nearly empty, events may add items
    output logic rpt_low
);

  // Bus geometry
  localparam int unsigned DATA_BYTES = CFG.data_bytes;
  localparam int unsigned DW_BITS = 32;
  localparam int unsigned DW_COUNT = DATA_BYTES / 4;
  localparam int unsigned DW_IDX_W = $clog2(DW_COUNT);
  localparam int unsigned LANES = cfg_lanes(CFG);
  localparam int unsigned LANE_BITS = LANE_BYTES * 8;
  localparam int unsigned LANE_DW_W = $clog2(LANE_BYTES / 4);
  localparam int unsigned LANE_IDX_W = clog2_min1(LANES);
  localparam int unsigned BEAT_BYTE_W = $clog2(DATA_BYTES);
  localparam int unsigned LANE_BYTE_W = $clog2(LANE_BYTES);

  // Host positions inside one read
  localparam int unsigned HOST_POS_W = $clog2(CFG.max_mrrs);
  localparam int unsigned HOST_BEAT_W = HOST_POS_W - BEAT_BYTE_W;
  localparam int unsigned HOST_LANE_W = HOST_POS_W - LANE_BYTE_W;

  // Buffer geometry
  localparam int unsigned BLOCK_W = $clog2(cfg_blocks(CFG));
  localparam int unsigned BLOCK_BEAT_W = $clog2(cfg_beats_per_block(CFG));
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned READ_BLOCK_W = HOST_BEAT_W - BLOCK_BEAT_W;
  localparam int unsigned BEAT_ADDR_W = BLOCK_W + BLOCK_BEAT_W;
  localparam int unsigned ROW_W = READ_BLOCKS * BLOCK_W;
  localparam int unsigned MAP_W = ROW_W + BLOCK_BEAT_W;

  // Index widths of this build
  localparam int unsigned SLOT_W = clog2_min1(CFG.tags);
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);

  // Report queue and per-bank write tracking. A cycle pushes at most a completion entry and an
  // event entry, and releases up to two, the head and the entry behind it. An entry is ready
  // within WRITE_WAIT cycles of its last beat.
  localparam int unsigned WRITE_WAIT = 10;
  localparam int unsigned REPORT_DEPTH = 64;
  localparam int unsigned REPORT_IDX_W = $clog2(REPORT_DEPTH);

  // Hold events while free entries are at or below the margin. Once rpt_hold is up, at most
  // EVENT_FLIGHT events taken before it are still on their way (checker event stage, cwe and the
  // rotate stage), and the crossing cycle's two pushes pass the mark by one entry. Completions
  // never wait, but no completion starts while another is open, so every completion entry behind
  // a waiting head arrived after the head closed, and the head is ready within WRITE_WAIT cycles
  // of that. At least one entry leaves in every cycle in which the head is ready.
  localparam int unsigned EVENT_FLIGHT = 3;
  localparam int unsigned HOLD_MARGIN = EVENT_FLIGHT + WRITE_WAIT + 1;
  localparam int unsigned HOLD_LEVEL = REPORT_DEPTH - HOLD_MARGIN;
  localparam int unsigned LOW_LEVEL = 2;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK_DEPTH);

  // How an entry may leave beside the entry ahead of it
  localparam logic [1:0] PAIR_FREE = 2'd0;
  localparam logic [1:0] PAIR_MERGE = 2'd1;
  localparam logic [1:0] PAIR_WAIT = 2'd2;

  typedef logic [DW_COUNT-1:0][DW_BITS-1:0] beat_dws_t;
  typedef logic [LANES-1:0][LANE_BITS-1:0] beat_lanes_t;
  typedef logic [REPORT_IDX_W-1:0] report_id_t;
  typedef logic [TRACK_IDX_W-1:0] track_ptr_t;
  typedef logic [TRACK_IDX_W:0] track_count_t;

  typedef struct packed {
    logic [1:0]            kind;
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_FUNC_W-1:0] func;
    logic [READ_LEN_W-1:0] bytes;
    logic                  poisoned;
    logic [ERR_W-1:0]      err;
  } report_entry_t;

  // Report lanes
  logic rpt0_valid;
  rpt_t rpt0;
  logic rpt1_valid;
  rpt_t rpt1;

  assign rpt_valid = {rpt1_valid, rpt0_valid};
  assign rpt = {rpt1, rpt0};

  // Block map copy
  logic                             map_we;
  logic          [      SLOT_W-1:0] map_waddr;
  logic          [       MAP_W-1:0] map_wdata;
  logic                             map_re;
  logic          [      SLOT_W-1:0] map_raddr;
  logic          [       MAP_W-1:0] map_rdata;

  // Input stage
  logic                             in_data;
  logic          [   LANE_DW_W-1:0] in_shift;
  beat_dws_t                        in_dws;
  beat_dws_t                        fine_dws;
  logic          [ HOST_LANE_W-1:0] in_end_lane;

  // Rotate stage
  logic                             s1_valid;
  cw_t                              s1_item;
  logic                             s1_event_valid;
  logic          [             1:0] s1_event_kind;
  logic          [       ERR_W-1:0] s1_event_err;
  logic          [      SLOT_W-1:0] s1_event_slot;
  logic          [      FUNC_W-1:0] s1_event_func;
  logic          [ HOST_LANE_W-1:0] s1_end_lane;
  beat_dws_t                        s1_dws;
  logic                             s1_data;
  logic          [    DW_IDX_W-1:0] s1_shift;
  beat_lanes_t                      s1_lanes;
  beat_lanes_t                      rot_lanes;
  beat_dws_t                        rot_dws;
  beat_dws_t                        carry_dws;
  beat_dws_t                        merged_dws;

  // Write addressing
  logic          [ HOST_BEAT_W-1:0] next_beat;
  logic          [ HOST_BEAT_W-1:0] cur_beat;
  logic          [ HOST_BEAT_W-1:0] spill_beat;
  logic          [ HOST_BEAT_W-1:0] next_pos;
  logic          [ HOST_BEAT_W-1:0] cur_pos;
  logic          [ HOST_BEAT_W-1:0] spill_pos;
  logic          [BLOCK_BEAT_W-1:0] map_place;
  logic          [ HOST_BEAT_W-1:0] end_beat;
  logic          [ HOST_LANE_W-1:0] start_lane;
  logic          [ HOST_LANE_W-1:0] end_lane;
  logic          [       ROW_W-1:0] row_held;
  logic          [       ROW_W-1:0] cur_row;
  logic          [ BEAT_ADDR_W-1:0] cur_addr;
  logic          [ BEAT_ADDR_W-1:0] spill_addr;
  logic          [       LANES-1:0] cur_lanes;
  logic          [       LANES-1:0] spill_lanes;
  logic                             cur_write;
  logic                             spill_write;
  logic          [      BANK_W-1:0] cur_bank;
  logic          [      BANK_W-1:0] spill_bank;

  // Report queue
  report_entry_t                    report_entry      [REPORT_DEPTH];
  logic          [REPORT_DEPTH-1:0] report_closed;
  logic          [             1:0] report_pair       [REPORT_DEPTH];
  report_id_t                       report_head;
  report_id_t                       report_tail;
  logic          [  REPORT_IDX_W:0] report_count;
  logic          [  REPORT_IDX_W:0] report_count_next;
  report_id_t                       open_id;
  report_id_t                       write_id;
  logic                             report_push;
  logic                             event_push;
  report_entry_t                    push_entry;
  report_entry_t                    event_entry;
  report_id_t                       event_id;
  logic          [REPORT_DEPTH-1:0] tail_hit;
  logic          [REPORT_DEPTH-1:0] tail_next_hit;
  logic          [REPORT_DEPTH-1:0] push_hit;
  logic          [REPORT_DEPTH-1:0] event_hit;
  logic          [             1:0] push_pair;
  logic          [             1:0] event_pair;
  logic          [             1:0] last_kind;
  logic          [  MAX_SLOT_W-1:0] last_slot;

  // Release of the head and the entry behind it
  report_id_t                       second_id;
  report_id_t                       ahead_id          [           4];
  report_id_t                       ahead_next        [           6];
  report_id_t                       report_ahead      [         1:3];
  report_entry_t                    ahead_entry       [           4];
  report_entry_t                    head_entry;
  report_entry_t                    second_entry;
  logic                             head_valid;
  logic                             head_closed;
  logic                             second_valid;
  logic                             second_closed;
  logic          [             1:0] second_pair;
  logic                             head_ready;
  logic                             second_ready;
  logic                             second_go;
  logic                             merge;
  logic                             lane1_go;
  logic                             head_fence;
  logic                             second_fence;
  logic          [             1:0] report_leave;
  logic          [REPORT_DEPTH-1:0] closed_next;
  logic          [             1:0] pair_next         [REPORT_DEPTH];
  logic          [  REPORT_IDX_W:0] count_pushed;

  // Write tracking
  logic          [       BANKS-1:0] track_push;
  logic          [       BANKS-1:0] head_pending;
  logic          [       BANKS-1:0] second_pending;

  // Pair an entry with the one pushed before it
  function automatic logic [1:0] pair_with(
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

  function automatic logic [BEAT_ADDR_W-1:0] beat_addr(input logic [ROW_W-1:0] row,
                                                       input logic [HOST_BEAT_W-1:0] pos);
    logic [READ_BLOCK_W-1:0] index;
    index = pos[HOST_BEAT_W-1:BLOCK_BEAT_W];
    return {row[index*BLOCK_W+:BLOCK_W], pos[BLOCK_BEAT_W-1:0]};
  endfunction

  function automatic logic [LANES-1:0] lane_mask(input logic [HOST_BEAT_W-1:0] beat,
                                                 input logic [HOST_LANE_W-1:0] first_lane,
                                                 input logic [HOST_LANE_W-1:0] last_lane);
    logic [HOST_LANE_W-1:0] lane;
    for (int l = 0; l < LANES; l++) begin
      lane = (HOST_LANE_W'(beat) << (BEAT_BYTE_W - LANE_BYTE_W)) | HOST_LANE_W'(l);
      lane_mask[l] = (lane >= first_lane) && (lane <= last_lane);
    end
  endfunction

  // Record the block row and start beat of each new read
  assign map_we    = issue_valid && !issue.reissue && !issue.flush;
  assign map_waddr = issue.slot[SLOT_W-1:0];

  always_comb begin
    for (int i = 0; i < READ_BLOCKS; i++) begin
      map_wdata[i*BLOCK_W+:BLOCK_W] = issue.row[i][BLOCK_W-1:0];
    end
    map_wdata[ROW_W+:BLOCK_BEAT_W] = issue.place[BLOCK_BEAT_W-1:0];
  end

  // Look the row up on the first beat of a completion
  assign in_data   = cw_valid && (cw.kind == CW_DATA);
  assign map_re    = in_data && cw.first;
  assign map_raddr = cw.slot[SLOT_W-1:0];

  gfr_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(CFG.tags)
  ) u_block_map (
      .clk  (clk),
      .we   (map_we),
      .waddr(map_waddr),
      .wdata(map_wdata),
      .re   (map_re),
      .raddr(map_raddr),
      .rdata(map_rdata)
  );

  // Rotate by the DW offset inside a lane
  assign in_shift = cw.host_off[LANE_DW_W+1:2];
  assign in_dws   = cw_data;

  always_comb begin
    for (int p = 0; p < DW_COUNT; p++) begin
      fine_dws[p] = in_dws[DW_IDX_W'(p)-DW_IDX_W'(in_shift)];
    end
  end

  assign in_end_lane = HOST_LANE_W'((cw.host_off + cw.bytes - READ_LEN_W'(1)) >> LANE_BYTE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s1_item     <= '0;
      s1_end_lane <= '0;
    end else begin
      s1_valid <= cw_valid;
      if (cw_valid) begin
        s1_item     <= cw;
        s1_end_lane <= in_end_lane;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_event_valid <= 1'b0;
      s1_event_kind  <= CW_RESET;
      s1_event_err   <= '0;
      s1_event_slot  <= '0;
      s1_event_func  <= '0;
    end else begin
      s1_event_valid <= cwe_valid;
      if (cwe_valid) begin
        s1_event_kind <= cwe.kind;
        s1_event_err  <= cwe.err;
        s1_event_slot <= cwe.slot[SLOT_W-1:0];
        s1_event_func <= cwe.func[FUNC_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_data) begin
      s1_dws <= fine_dws;
    end
  end

  // Rotate by whole lanes
  assign s1_data  = s1_valid && (s1_item.kind == CW_DATA);
  assign s1_shift = s1_item.host_off[BEAT_BYTE_W-1:2];
  assign s1_lanes = s1_dws;

  if (LANES > 1) begin : g_lane_rotate
    logic [LANE_IDX_W-1:0] lane_shift;

    assign lane_shift = s1_shift[DW_IDX_W-1:LANE_DW_W];

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        rot_lanes[l] = s1_lanes[LANE_IDX_W'(l)-lane_shift];
      end
    end
  end else begin : g_lane_pass
    assign rot_lanes = s1_lanes;
  end

  assign rot_dws = rot_lanes;

  // Merge the carry of the previous beat below the rotation point
  always_comb begin
    for (int p = 0; p < DW_COUNT; p++) begin
      merged_dws[p] = (DW_IDX_W'(p) < s1_shift) ? carry_dws[p] : rot_dws[p];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_data) begin
      carry_dws <= rot_dws;
    end
  end

  // Host beats of this bus beat and of its spill, and their positions in the block list
  assign cur_beat   = s1_item.first ? s1_item.host_off[HOST_POS_W-1:BEAT_BYTE_W] : next_beat;
  assign spill_beat = cur_beat + HOST_BEAT_W'(1);
  assign end_beat   = HOST_BEAT_W'(s1_end_lane >> (BEAT_BYTE_W - LANE_BYTE_W));
  assign start_lane = s1_item.host_off[HOST_POS_W-1:LANE_BYTE_W];
  assign end_lane   = s1_end_lane;
  assign cur_row    = s1_item.first ? map_rdata[ROW_W-1:0] : row_held;
  assign map_place  = map_rdata[ROW_W+:BLOCK_BEAT_W];
  assign cur_pos    = s1_item.first ? cur_beat + HOST_BEAT_W'(map_place) : next_pos;
  assign spill_pos  = cur_pos + HOST_BEAT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat <= '0;
      next_pos  <= '0;
      row_held  <= '0;
    end else if (s1_data) begin
      next_beat <= spill_beat;
      next_pos  <= spill_pos;
      row_held  <= cur_row;
    end
  end

  // Address and lanes of both writes
  assign cur_addr    = beat_addr(cur_row, cur_pos);
  assign spill_addr  = beat_addr(cur_row, spill_pos);
  assign cur_lanes   = lane_mask(cur_beat, start_lane, end_lane);
  assign spill_lanes = lane_mask(spill_beat, start_lane, end_lane);
  assign cur_write   = s1_data && (cur_lanes != '0);
  assign spill_write = s1_data && s1_item.last && (end_beat != cur_beat);
  assign cur_bank    = cur_addr[BANK_W-1:0];
  assign spill_bank  = spill_addr[BANK_W-1:0];

  // Show the banks the writes registered at this edge
  assign bwr_next_valid = {spill_write, cur_write};
  assign bwr_next_bank = {spill_bank, cur_bank};

  // Send the beat and its spill together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwr_valid <= '0;
      bwr       <= '0;
    end else begin
      bwr_valid <= {spill_write, cur_write};
      if (s1_data) begin
        bwr[0].addr   <= MAX_BEAT_ADDR_W'(cur_addr);
        bwr[0].lanes  <= MAX_LANES'(cur_lanes);
        bwr[0].poison <= s1_item.poisoned ? MAX_LANES'(cur_lanes) : '0;
        bwr[1].addr   <= MAX_BEAT_ADDR_W'(spill_addr);
        bwr[1].lanes  <= MAX_LANES'(spill_lanes);
        bwr[1].poison <= s1_item.poisoned ? MAX_LANES'(spill_lanes) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_data) begin
      bwr_data[0] <= merged_dws;
      bwr_data[1] <= rot_dws;
    end
  end

  // Open a report entry for each completion and each event
  assign report_push = s1_valid && ((s1_item.kind != CW_DATA) || s1_item.first);
  assign write_id    = s1_item.first ? report_tail : open_id;

  always_comb begin
    push_entry      = '0;
    push_entry.slot = MAX_SLOT_W'(s1_item.slot[SLOT_W-1:0]);
    push_entry.func = MAX_FUNC_W'(s1_item.func[FUNC_W-1:0]);
    case (s1_item.kind)
      CW_DATA: begin
        push_entry.kind     = RPT_BYTES;
        push_entry.bytes    = s1_item.bytes;
        push_entry.poisoned = s1_item.poisoned;
      end
      CW_END: begin
        push_entry.kind  = RPT_END;
        push_entry.bytes = s1_item.bytes;
        push_entry.err   = s1_item.err;
      end
      CW_RESET: push_entry.kind = RPT_RESET;
      default:  push_entry.kind = RPT_FENCE;
    endcase
  end

  // Queue every event of the same cycle behind the completion's entry
  assign event_push = s1_event_valid;

  always_comb begin
    event_entry      = '0;
    event_entry.slot = MAX_SLOT_W'(s1_event_slot);
    event_entry.func = MAX_FUNC_W'(s1_event_func);
    case (s1_event_kind)
      CW_END: begin
        event_entry.kind = RPT_END;
        event_entry.err  = s1_event_err;
      end
      CW_FENCE: event_entry.kind = RPT_FENCE;
      default:  event_entry.kind = RPT_RESET;
    endcase
  end

  // Record how each entry pairs with the one ahead of it, from the last push
  assign push_pair = pair_with(last_kind, last_slot, push_entry.kind, push_entry.slot);
  assign event_pair = report_push ? pair_with(
      push_entry.kind, push_entry.slot, event_entry.kind, event_entry.slot
  ) : pair_with(
      last_kind, last_slot, event_entry.kind, event_entry.slot
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_kind <= RPT_FENCE;
      last_slot <= '0;
    end else if (event_push) begin
      last_kind <= event_entry.kind;
      last_slot <= event_entry.slot;
    end else if (report_push) begin
      last_kind <= push_entry.kind;
      last_slot <= push_entry.slot;
    end
  end

  // Select the entries from the tail register alone, to keep the push decision off the decode
  assign tail_hit      = REPORT_DEPTH'(1) << report_tail;
  assign tail_next_hit = REPORT_DEPTH'(1) << (report_tail + REPORT_IDX_W'(1));
  assign push_hit      = report_push ? tail_hit : '0;
  assign event_hit     = !event_push ? '0 : (report_push ? tail_next_hit : tail_hit);
  assign event_id      = report_push ? report_tail + REPORT_IDX_W'(1) : report_tail;

  // Closed flags and pair codes as they stand after this cycle's pushes
  always_comb begin
    for (int i = 0; i < REPORT_DEPTH; i++) begin
      closed_next[i] = report_closed[i];
      pair_next[i]   = report_pair[i];
      if (push_hit[i]) begin
        closed_next[i] = !s1_data || s1_item.last;
        pair_next[i]   = push_pair;
      end else if (event_hit[i]) begin
        closed_next[i] = 1'b1;
        pair_next[i]   = event_pair;
      end
    end
    if (!report_push && s1_valid) begin
      closed_next[open_id] = s1_item.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REPORT_DEPTH; i++) begin
        report_entry[i] <= '0;
        report_pair[i]  <= PAIR_FREE;
      end
      report_closed <= '0;
      report_tail   <= '0;
      open_id       <= '0;
    end else begin
      for (int i = 0; i < REPORT_DEPTH; i++) begin
        if (push_hit[i]) begin
          report_entry[i] <= push_entry;
        end else if (event_hit[i]) begin
          report_entry[i] <= event_entry;
        end
        report_pair[i] <= pair_next[i];
      end
      report_closed <= closed_next;
      report_tail   <= event_id + REPORT_IDX_W'(event_push);
      if (s1_data && s1_item.first) begin
        open_id <= report_tail;
      end
    end
  end

  // Entries the head may reach in the next cycle, by how many leave in this one. The indices
  // behind the head stay in registers of their own, because each selects queue entries late in
  // the cycle and a single head register fanned out to all of them.
  always_comb begin
    ahead_id[0] = report_head;
    for (int j = 1; j < 4; j++) begin
      ahead_id[j] = report_ahead[j];
    end
    for (int j = 0; j < 6; j++) begin
      ahead_next[j] = report_head + REPORT_IDX_W'(j);
    end
  end

  assign second_id = ahead_id[1];

  // Track each write per bank until the bank performs it. Each position keeps whether its write
  // belongs to the head or to the entry behind it, worked out a cycle ahead for every number of
  // entries that can leave, so the release reads no entry index.
  for (genvar b = 0; b < BANKS; b++) begin : g_track
    report_id_t                                      ids          [TRACK_DEPTH];
    logic         [TRACK_DEPTH-1:0]                  live;
    logic         [TRACK_DEPTH-1:0]                  head_match;
    logic         [TRACK_DEPTH-1:0]                  second_match;
    track_ptr_t                                      read_ptr;
    track_ptr_t                                      write_ptr;
    track_count_t                                    count;
    logic         [TRACK_DEPTH-1:0]                  done_front;
    logic         [TRACK_DEPTH-1:0]                  push_at;
    logic         [TRACK_DEPTH-1:0]                  live_next;
    logic         [            3:0][TRACK_DEPTH-1:0] match_next;

    assign track_push[b] = (cur_write && (cur_bank == BANK_W'(b)))
        || (spill_write && (spill_bank == BANK_W'(b)));
    assign done_front = bwr_done[b] ? TRACK_DEPTH'(1) << read_ptr : '0;
    assign push_at = track_push[b] ? TRACK_DEPTH'(1) << write_ptr : '0;
    assign live_next = (live & ~done_front) | push_at;

    // Writes of the head and of the entry behind it still waiting, counting a write performed in
    // this cycle
    assign head_pending[b] = |(head_match & live & ~done_front);
    assign second_pending[b] = |(second_match & live & ~done_front);

    always_comb begin
      for (int j = 0; j < 4; j++) begin
        for (int p = 0; p < TRACK_DEPTH; p++) begin
          match_next[j][p] = (push_at[p] ? write_id : ids[p]) == ahead_id[j];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < TRACK_DEPTH; i++) begin
          ids[i] <= '0;
        end
        live         <= '0;
        head_match   <= '0;
        second_match <= '0;
        read_ptr     <= '0;
        write_ptr    <= '0;
        count        <= '0;
      end else begin
        if (track_push[b]) begin
          ids[write_ptr] <= write_id;
          write_ptr      <= write_ptr + TRACK_IDX_W'(1);
        end
        if (bwr_done[b]) begin
          read_ptr <= read_ptr + TRACK_IDX_W'(1);
        end
        count        <= count + track_count_t'(track_push[b]) - track_count_t'(bwr_done[b]);
        live         <= live_next;
        head_match   <= match_next[report_leave];
        second_match <= match_next[report_leave+2'd1];
      end
    end
  end

  // Release the head once it is closed and its writes are performed, and the entry behind it in
  // the same cycle under the same rule. Two completions of one read leave as one report, any
  // other pair that names one slot leaves a cycle apart, and so do two fences, because
  // fence_done carries one.
  assign head_fence = (head_entry.kind == RPT_FENCE);
  assign second_fence = (second_entry.kind == RPT_FENCE);

  assign head_ready = head_valid && head_closed && !(|head_pending);
  assign second_ready = second_valid && second_closed && !(|second_pending);
  assign second_go = head_ready && second_ready && (second_pair != PAIR_WAIT);
  assign merge = second_go && (second_pair == PAIR_MERGE);
  assign lane1_go = second_go && !merge;
  assign report_leave = {1'b0, head_ready} + {1'b0, second_go};

  // Count after this cycle's pushes, before the entries that leave
  assign count_pushed = report_count + (REPORT_IDX_W + 1)'(report_push)
      + (REPORT_IDX_W + 1)'(event_push);
  assign report_count_next = count_pushed - (REPORT_IDX_W + 1)'(report_leave);

  // Flags of the next head and the entry behind it, by how many entries leave in this cycle
  logic [2:0] head_valid_by;
  logic [2:0] second_valid_by;
  logic [2:0] head_closed_by;
  logic [2:0] second_closed_by;
  logic [2:0][1:0] second_pair_by;
  logic [2:0] hold_by;
  logic [2:0] low_by;

  // Closed flag and pair code of an entry after this cycle's pushes. The stored value is selected
  // by the entry index alone, beside the compares with the pushed entries, so that the push
  // decode does not lie ahead of that select.
  function automatic logic closed_after(input report_id_t id);
    if (report_push && (id == report_tail)) begin
      return !s1_data || s1_item.last;
    end else if (event_push && (id == event_id)) begin
      return 1'b1;
    end else if (!report_push && s1_valid && (id == open_id)) begin
      return s1_item.last;
    end
    return report_closed[id];
  endfunction

  function automatic logic [1:0] pair_after(input report_id_t id);
    if (report_push && (id == report_tail)) begin
      return push_pair;
    end else if (event_push && (id == event_id)) begin
      return event_pair;
    end
    return report_pair[id];
  endfunction

  function automatic report_entry_t entry_after(input report_id_t id, input report_entry_t stored);
    if (report_push && (id == report_tail)) begin
      return push_entry;
    end else if (event_push && (id == event_id)) begin
      return event_entry;
    end
    return stored;
  endfunction

  // Entries that may stand at the head and behind it in the next cycle. The first two come from
  // the registered copies, so the queue is selected by index only for the two further on, and the
  // report lanes are formed from registers alone.
  always_comb begin
    ahead_entry[0] = entry_after(ahead_id[0], head_entry);
    ahead_entry[1] = entry_after(ahead_id[1], second_entry);
    for (int j = 2; j < 4; j++) begin
      ahead_entry[j] = entry_after(ahead_id[j], report_entry[ahead_id[j]]);
    end
  end

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      head_valid_by[k]    = int'(count_pushed) >= k + 1;
      second_valid_by[k]  = int'(count_pushed) >= k + 2;
      head_closed_by[k]   = closed_after(ahead_id[k]);
      second_closed_by[k] = closed_after(ahead_id[k+1]);
      second_pair_by[k]   = pair_after(ahead_id[k+1]);
      hold_by[k]          = int'(count_pushed) >= HOLD_LEVEL + k;
      low_by[k]           = int'(count_pushed) <= LOW_LEVEL + k;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_head   <= '0;
      for (int j = 1; j < 4; j++) begin
        report_ahead[j] <= REPORT_IDX_W'(j);
      end
      report_count  <= '0;
      head_valid    <= 1'b0;
      second_valid  <= 1'b0;
      head_closed   <= 1'b0;
      second_closed <= 1'b0;
      second_pair   <= PAIR_FREE;
      head_entry    <= '0;
      second_entry  <= '0;
      rpt_hold      <= 1'b0;
      rpt_low       <= 1'b1;
    end else begin
      report_head   <= ahead_next[3'(report_leave)];
      for (int j = 1; j < 4; j++) begin
        report_ahead[j] <= ahead_next[report_leave+3'(j)];
      end
      report_count  <= report_count_next;
      head_valid    <= head_valid_by[report_leave];
      second_valid  <= second_valid_by[report_leave];
      head_closed   <= head_closed_by[report_leave];
      second_closed <= second_closed_by[report_leave];
      second_pair   <= second_pair_by[report_leave];
      head_entry    <= ahead_entry[report_leave];
      second_entry  <= ahead_entry[report_leave+2'd1];
      rpt_hold      <= hold_by[report_leave];
      rpt_low       <= low_by[report_leave];
    end
  end

  // Send the head on lane 0, merged with the entry behind it or followed by it on lane 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt0_valid       <= 1'b0;
      rpt0             <= '0;
      rpt1_valid       <= 1'b0;
      rpt1             <= '0;
      fence_done_valid <= 1'b0;
      fence_done_func  <= '0;
    end else begin
      rpt0_valid       <= head_ready;
      rpt1_valid       <= lane1_go;
      fence_done_valid <= (head_ready && head_fence) || (lane1_go && second_fence);
      if (head_ready) begin
        rpt0.kind     <= head_entry.kind;
        rpt0.slot     <= head_entry.slot;
        rpt0.func     <= head_entry.func;
        rpt0.bytes    <= merge ? head_entry.bytes + second_entry.bytes : head_entry.bytes;
        rpt0.poisoned <= head_entry.poisoned || (merge && second_entry.poisoned);
        rpt0.err      <= head_entry.err;
        rpt0.err_off  <= '0;
      end
      if (lane1_go) begin
        rpt1.kind     <= second_entry.kind;
        rpt1.slot     <= second_entry.slot;
        rpt1.func     <= second_entry.func;
        rpt1.bytes    <= second_entry.bytes;
        rpt1.poisoned <= second_entry.poisoned;
        rpt1.err      <= second_entry.err;
        rpt1.err_off  <= '0;
      end
      if (head_ready && head_fence) begin
        fence_done_func <= head_entry.func;
      end else if (lane1_go && second_fence) begin
        fence_done_func <= second_entry.func;
      end
    end
  end

`ifndef SYNTHESIS
  logic cpl_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_open <= 1'b0;
    end else if (in_data) begin
      cpl_open <= !cw.last;
    end
  end

  initial begin
    a_block_beats :
    assert (BLOCK_BEAT_W >= 1 && READ_BLOCK_W >= 1 && BANK_W >= 1)
    else $error("gfr_buf_writer: build needs two beats a block, two blocks a read, two banks");
  end

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) in_data |-> (cw.first == !cpl_open))
  else $error("gfr_buf_writer: completion beats out of sequence");

  a_data_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) in_data |-> (cw.bytes != '0))
  else $error("gfr_buf_writer: completion without bytes");

  a_beat_has_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) s1_data |-> (cur_lanes != '0))
  else $error("gfr_buf_writer: beat at host beat %0d covers no lane", cur_beat);

  // Keep the start beat of the open completion for the position checks
  logic [BLOCK_BEAT_W-1:0] place_held;
  logic [BLOCK_BEAT_W-1:0] cur_place;
  logic [ HOST_BEAT_W-1:0] beat_pos;
  logic [ HOST_BEAT_W-1:0] spill_beat_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_held <= '0;
    end else if (s1_data) begin
      place_held <= cur_place;
    end
  end

  assign cur_place = s1_item.first ? map_place : place_held;
  assign beat_pos = cur_beat + HOST_BEAT_W'(cur_place);
  assign spill_beat_pos = spill_beat + HOST_BEAT_W'(cur_place);

  a_beat_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_write |-> (cur_addr == {
        cur_row[32'(beat_pos>>BLOCK_BEAT_W)*BLOCK_W+:BLOCK_W], beat_pos[BLOCK_BEAT_W-1:0]
      }))
  else $error("gfr_buf_writer: host beat %0d written at beat %0h", cur_beat, cur_addr);

  a_spill_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_write |-> (spill_addr == {
        cur_row[32'(spill_beat_pos>>BLOCK_BEAT_W)*BLOCK_W+:BLOCK_W],
        spill_beat_pos[BLOCK_BEAT_W-1:0]
      }))
  else $error("gfr_buf_writer: spill of host beat %0d written at beat %0h", cur_beat, spill_addr);

  a_pair_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cur_write && spill_write) |-> (cur_addr[0] != spill_addr[0]))
  else $error("gfr_buf_writer: beat and spill at beats %0h and %0h", cur_addr, spill_addr);

  a_writes_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cur_write && spill_write) |-> (cur_bank != spill_bank))
  else $error("gfr_buf_writer: beat and spill in one bank");

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(report_count) + int'(report_push) + int'(event_push) - int'(report_leave))
      <= REPORT_DEPTH)
  else $error("gfr_buf_writer: report queue overflow");

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(report_count) <= REPORT_DEPTH)
  else $error("gfr_buf_writer: report queue holds %0d entries", report_count);

  initial begin
    a_hold_level :
    assert (HOLD_MARGIN < REPORT_DEPTH / 2)
    else $error("gfr_buf_writer: hold margin of %0d entries leaves no room", HOLD_MARGIN);
  end

  a_hold_low_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt_hold == (int'(report_count) >= HOLD_LEVEL))
      && (rpt_low == (int'(report_count) <= LOW_LEVEL)))
  else
    $error(
        "gfr_buf_writer: rpt_hold %0d rpt_low %0d with %0d entries", rpt_hold, rpt_low, report_count
    );

  // The flags worked out a cycle ahead match the entries they stand for
  a_release_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid == (report_count != '0)) && (second_valid == (int'(report_count) >= 2))
      && (!head_valid || (head_closed == report_closed[report_head]))
      && (!second_valid || ((second_closed == report_closed[second_id])
          && (second_pair == pair_with(
      head_entry.kind, head_entry.slot, second_entry.kind, second_entry.slot
  )))))
  else $error("gfr_buf_writer: release flags disagree with the entries at %0d", report_head);

  a_ahead_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      (report_ahead[1] == report_head + REPORT_IDX_W'(1)) &&
      (report_ahead[2] == report_head + REPORT_IDX_W'(2)) &&
      (report_ahead[3] == report_head + REPORT_IDX_W'(3)))
  else $error("gfr_buf_writer: indices behind the head disagree with head %0d", report_head);

  a_release_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_entry == report_entry[report_head]) && (second_entry == report_entry[second_id]))
  else
    $error("gfr_buf_writer: registered head entries disagree with the queue at %0d", report_head);

  logic [BANKS-1:0] track_flags_ok;

  for (genvar b = 0; b < BANKS; b++) begin : g_match_checks
    always_comb begin
      track_flags_ok[b] = 1'b1;
      for (int p = 0; p < TRACK_DEPTH; p++) begin
        if (g_track[b].live[p] != ({1'b0, track_ptr_t'(track_ptr_t'(p) - g_track[b].read_ptr)}
                                   < g_track[b].count)) begin
          track_flags_ok[b] = 1'b0;
        end
        if (g_track[b].live[p]
            && ((g_track[b].head_match[p] != (g_track[b].ids[p] == report_head))
                || (g_track[b].second_match[p] != (g_track[b].ids[p] == second_id)))) begin
          track_flags_ok[b] = 1'b0;
        end
      end
    end
  end

  a_track_flags :
  assert property (@(posedge clk) disable iff (!rst_n) track_flags_ok == '1)
  else
    $error("gfr_buf_writer: write tracking flags disagree with the ids, banks %b", ~track_flags_ok);

  // Two lanes of one cycle: lane 1 only with lane 0, two slots, at most one fence
  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) rpt1_valid |-> rpt0_valid)
  else $error("gfr_buf_writer: lane 1 report without lane 0");

  a_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt1_valid |-> ((rpt0.slot != rpt1.slot) || (rpt0.kind == RPT_FENCE)
      || (rpt1.kind == RPT_FENCE)))
  else $error("gfr_buf_writer: both lanes report slot %0d", rpt0.slot);

  a_one_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt1_valid |-> !((rpt0.kind == RPT_FENCE) && (rpt1.kind == RPT_FENCE)))
  else $error("gfr_buf_writer: two fences in one cycle");

  a_merge_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge |-> ((head_entry.kind == RPT_BYTES) && (second_entry.kind == RPT_BYTES)
      && (head_entry.slot == second_entry.slot)))
  else
    $error(
        "gfr_buf_writer: merged entries of kinds %0d and %0d", head_entry.kind, second_entry.kind
    );

  // Entries leave closed and with none of their writes still tracked
  logic [BANKS-1:0] head_tracked;
  logic [BANKS-1:0] second_tracked;

  for (genvar b = 0; b < BANKS; b++) begin : g_leave_checks
    always_comb begin
      head_tracked[b]   = 1'b0;
      second_tracked[b] = 1'b0;
      for (int p = 0; p < TRACK_DEPTH; p++) begin
        if ((track_count_t'(p) < g_track[b].count) && !((p == 0) && bwr_done[b])) begin
          if (g_track[b].ids[g_track[b].read_ptr+TRACK_IDX_W'(p)] == report_head) begin
            head_tracked[b] = 1'b1;
          end
          if (g_track[b].ids[g_track[b].read_ptr+TRACK_IDX_W'(p)] == second_id) begin
            second_tracked[b] = 1'b1;
          end
        end
      end
    end
  end

  a_leave_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!head_ready || (report_closed[report_head] && (head_tracked == '0)))
      && (!second_go || (report_closed[second_id] && (second_tracked == '0))))
  else $error("gfr_buf_writer: report %0d leaves with writes still to perform", report_head);

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwe_valid |-> ((cwe.kind != CW_DATA) && ((cwe.kind != CW_END) || (cwe.err == ERR_ABORT))))
  else $error("gfr_buf_writer: event port item of kind %0d", cwe.kind);

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) rpt0_valid |-> !$isunknown(rpt0))
  else $error("gfr_buf_writer: report with unknown fields");

  a_lane1_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) rpt1_valid |-> !$isunknown(rpt1))
  else $error("gfr_buf_writer: lane 1 report with unknown fields");

  a_fence_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_done_valid |-> ((rpt0_valid && (rpt0.kind == RPT_FENCE))
      || (rpt1_valid && (rpt1.kind == RPT_FENCE))))
  else $error("gfr_buf_writer: fence done without its report");

  for (genvar b = 0; b < BANKS; b++) begin : g_track_checks
    a_track_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (track_push[b] && !bwr_done[b]) |-> (g_track[b].count < track_count_t'(TRACK_DEPTH)))
    else $error("gfr_buf_writer: write tracking overflow in bank %0d", b);

    a_done_tracked :
    assert property (@(posedge clk) disable iff (!rst_n) bwr_done[b] |-> (g_track[b].count != '0))
    else $error("gfr_buf_writer: bank %0d performed a write that was never sent", b);
  end
`endif

endmodule
