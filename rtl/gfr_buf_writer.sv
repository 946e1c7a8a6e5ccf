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
    localparam int unsigned BANKS = CFG.banks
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

    // Reports to the scoreboard, lane 1 younger in each cycle
    output logic [          1:0]  rpt_valid,
    output rpt_t [          1:0]  rpt,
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
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = READ_BLOCKS * BLOCK_W;
  localparam int unsigned MAP_W = ROW_W + BLOCK_BEAT_W;

  // Index widths of this build
  localparam int unsigned SLOT_W = clog2_min1(CFG.tags);
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);

  // Report queue and per-bank write tracking. A cycle pushes at most a completion entry and an
  // event entry. An entry is ready within WRITE_WAIT cycles of its last beat, and a ready head
  // leaves with the event entry behind it.
  localparam int unsigned WRITE_WAIT = 10;
  localparam int unsigned REPORT_DEPTH = 64;
  localparam int unsigned REPORT_IDX_W = $clog2(REPORT_DEPTH);

  // Hold events while free entries are at or below the margin. Once rpt_hold is up, at most
  // EVENT_FLIGHT events taken before it are still on their way (checker event stage, cwe and the
  // rotate stage). Completions never wait. No completion can start while a long one is open, and
  // once the head has closed it is ready within WRITE_WAIT cycles, so the completions add at most
  // CPL_FLIGHT entries in the checker and writer stages plus WRITE_WAIT entries before the queue
  // drains as fast as they arrive. One more entry covers the two pushes of the cycle in which the
  // count passes the mark.
  localparam int unsigned EVENT_FLIGHT = 3;
  localparam int unsigned CPL_FLIGHT = 3;
  localparam int unsigned HOLD_MARGIN = EVENT_FLIGHT + CPL_FLIGHT + WRITE_WAIT + 1;
  localparam int unsigned HOLD_LEVEL = REPORT_DEPTH - HOLD_MARGIN;
  localparam int unsigned LOW_LEVEL = 2;

  // Abort ends wait beside the report queue for a cycle in which no report leaves its head. Once
  // END_HOLD_LEVEL of them wait, rpt_hold rises, and EVENT_FLIGHT more can still arrive.
  localparam int unsigned END_HOLD_LEVEL = 4;
  localparam int unsigned END_DEPTH = END_HOLD_LEVEL + EVENT_FLIGHT;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK_DEPTH);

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
  report_id_t                       report_head;
  report_id_t                       report_tail;
  logic          [  REPORT_IDX_W:0] report_count;
  logic          [  REPORT_IDX_W:0] report_count_next;
  report_id_t                       open_id;
  report_id_t                       write_id;
  logic                             report_push;
  report_entry_t                    push_entry;
  report_entry_t                    event_entry;
  report_id_t                       event_id;
  logic          [REPORT_DEPTH-1:0] tail_hit;
  logic          [REPORT_DEPTH-1:0] tail_next_hit;
  logic          [REPORT_DEPTH-1:0] push_hit;
  logic          [REPORT_DEPTH-1:0] event_hit;
  report_entry_t                    head_entry;
  logic                             head_ready;
  logic                             head_fence;
  report_id_t                       behind_id;
  logic          [             1:0] second_kind;
  logic          [  MAX_SLOT_W-1:0] second_slot;
  logic          [  MAX_FUNC_W-1:0] second_func;
  logic                             second_event;
  logic                             second_fence;
  logic                             second_ready;
  logic          [             1:0] report_leave;
  logic          [             1:0] report_left;

  // Abort ends
  logic                             event_push;
  logic                             end_push;
  logic                             fence_push;
  logic                             end_send;
  logic                             end_sent;
  logic                             end_pop;
  logic                             end_next_valid;
  logic                             end_next_drop;
  logic          [  MAX_SLOT_W-1:0] end_next_slot;
  logic          [  MAX_FUNC_W-1:0] end_next_func;
  logic          [       ERR_W-1:0] end_next_err;
  logic          [  REPORT_IDX_W:0] end_next_ahead;
  logic                             end_taken;
  logic          [   END_DEPTH-1:0] end_valid;
  logic          [   END_DEPTH-1:0] end_drop;
  logic          [  MAX_SLOT_W-1:0] end_slot          [   END_DEPTH];
  logic          [  MAX_FUNC_W-1:0] end_func          [   END_DEPTH];
  logic          [       ERR_W-1:0] end_err           [   END_DEPTH];
  logic          [  REPORT_IDX_W:0] end_ahead         [   END_DEPTH];
  logic          [   END_DEPTH-1:0] end_valid_next;
  logic          [   END_DEPTH-1:0] end_drop_next;
  logic          [  MAX_SLOT_W-1:0] end_slot_next     [   END_DEPTH];
  logic          [  MAX_FUNC_W-1:0] end_func_next     [   END_DEPTH];
  logic          [       ERR_W-1:0] end_err_next      [   END_DEPTH];
  logic          [  REPORT_IDX_W:0] end_ahead_next    [   END_DEPTH];

  // Write tracking
  logic          [       BANKS-1:0] track_push;
  logic          [       BANKS-1:0] head_clear;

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

  // Queue a reset or fence of the same cycle behind the completion's entry. An abort end goes to
  // the end queue below instead.
  assign end_push   = s1_event_valid && (s1_event_kind == CW_END);
  assign fence_push = s1_event_valid && (s1_event_kind == CW_FENCE);
  assign event_push = s1_event_valid && !end_push;

  always_comb begin
    event_entry      = '0;
    event_entry.slot = MAX_SLOT_W'(s1_event_slot);
    event_entry.func = MAX_FUNC_W'(s1_event_func);
    event_entry.kind = (s1_event_kind == CW_FENCE) ? RPT_FENCE : RPT_RESET;
  end

  // Select the entries from the tail register alone, to keep the push decision off the decode
  assign tail_hit      = REPORT_DEPTH'(1) << report_tail;
  assign tail_next_hit = REPORT_DEPTH'(1) << (report_tail + REPORT_IDX_W'(1));
  assign push_hit      = report_push ? tail_hit : '0;
  assign event_hit     = !event_push ? '0 : (report_push ? tail_next_hit : tail_hit);
  assign event_id      = report_push ? report_tail + REPORT_IDX_W'(1) : report_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REPORT_DEPTH; i++) begin
        report_entry[i] <= '0;
      end
      report_closed <= '0;
      report_tail   <= '0;
      open_id       <= '0;
    end else begin
      for (int i = 0; i < REPORT_DEPTH; i++) begin
        if (push_hit[i]) begin
          report_entry[i]  <= push_entry;
          report_closed[i] <= !s1_data || s1_item.last;
        end else if (event_hit[i]) begin
          report_entry[i]  <= event_entry;
          report_closed[i] <= 1'b1;
        end
      end
      if (!report_push && s1_valid) begin
        report_closed[open_id] <= s1_item.last;
      end
      report_tail <= event_id + REPORT_IDX_W'(event_push);
      if (s1_data && s1_item.first) begin
        open_id <= report_tail;
      end
    end
  end

  // Track each write per bank until the bank performs it
  for (genvar b = 0; b < BANKS; b++) begin : g_track
    report_id_t   ids       [TRACK_DEPTH];
    track_ptr_t   read_ptr;
    track_ptr_t   write_ptr;
    track_count_t count;
    report_id_t   front_id;
    report_id_t   second_id;

    assign track_push[b] = (cur_write && (cur_bank == BANK_W'(b)))
        || (spill_write && (spill_bank == BANK_W'(b)));
    assign front_id = ids[read_ptr];
    assign second_id = ids[read_ptr+TRACK_IDX_W'(1)];

    // Clear once no write of the head entry is left in this bank
    assign head_clear[b] = (count == '0) || (front_id != report_head)
        || (bwr_done[b] && ((count == track_count_t'(1)) || (second_id != report_head)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < TRACK_DEPTH; i++) begin
          ids[i] <= '0;
        end
        read_ptr  <= '0;
        write_ptr <= '0;
        count     <= '0;
      end else begin
        if (track_push[b]) begin
          ids[write_ptr] <= write_id;
          write_ptr      <= write_ptr + TRACK_IDX_W'(1);
        end
        if (bwr_done[b]) begin
          read_ptr <= read_ptr + TRACK_IDX_W'(1);
        end
        count <= count + track_count_t'(track_push[b]) - track_count_t'(bwr_done[b]);
      end
    end
  end

  // Release the head report once its writes are performed
  assign head_entry = report_entry[report_head];
  assign head_ready = (report_count != '0) && report_closed[report_head] && (&head_clear);
  assign head_fence = (head_entry.kind == RPT_FENCE);

  // Release an event entry behind the head in the same cycle. Events have no writes, so they are
  // closed and clear from the push on. Two fences wait a cycle, because fence_done carries one.
  assign behind_id = report_head + REPORT_IDX_W'(1);
  assign second_kind = report_entry[behind_id].kind;
  assign second_slot = report_entry[behind_id].slot;
  assign second_func = report_entry[behind_id].func;
  assign second_fence = (second_kind == RPT_FENCE);
  assign second_event = (second_kind == RPT_RESET) || second_fence;
  assign second_ready = head_ready && (report_count > (REPORT_IDX_W + 1)'(1)) && second_event
      && !(head_fence && second_fence);

  assign report_leave = 2'(head_ready) + 2'(second_ready);
  assign report_count_next = report_count + (REPORT_IDX_W + 1)'(report_push)
      + (REPORT_IDX_W + 1)'(event_push) - (REPORT_IDX_W + 1)'(report_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_head  <= '0;
      report_count <= '0;
    end else begin
      report_head  <= report_head + REPORT_IDX_W'(head_ready) + REPORT_IDX_W'(second_ready);
      report_count <= report_count_next;
    end
  end

  // Send an abort end in a cycle in which the head sends nothing
  // An end needs order only against the reports of its own read, which are all older than it, so
  // it waits until every entry older than it has left and then lets younger reports pass. An end
  // of a function whose fence has entered the queue is dropped, so that it never follows the
  // fence. The function's free step clears the read's slot in its place. Each end counts the
  // entries ahead of it less those that left in the cycle before (report_left), and a sent end
  // leaves the queue a cycle later (end_sent), which keeps both off the head's decision.
  always_comb begin
    end_next_valid = end_sent ? end_valid[1] : end_valid[0];
    end_next_drop  = end_sent ? end_drop[1] : end_drop[0];
    end_next_slot  = end_sent ? end_slot[1] : end_slot[0];
    end_next_func  = end_sent ? end_func[1] : end_func[0];
    end_next_err   = end_sent ? end_err[1] : end_err[0];
    end_next_ahead = end_sent ? end_ahead[1] : end_ahead[0];
  end

  assign end_send = end_next_valid && !end_next_drop
      && (end_next_ahead <= (REPORT_IDX_W + 1)'(report_left)) && !head_ready;
  assign end_pop = end_sent || (end_valid[0] && end_drop[0]);

  always_comb begin
    for (int i = 0; i < END_DEPTH; i++) begin
      end_valid_next[i] = end_valid[i];
      end_drop_next[i] = end_drop[i] || (fence_push && (end_func[i] == MAX_FUNC_W'(s1_event_func)));
      end_slot_next[i] = end_slot[i];
      end_func_next[i] = end_func[i];
      end_err_next[i] = end_err[i];
      end_ahead_next[i] = (end_ahead[i] > (REPORT_IDX_W + 1)'(report_left)) ?
          end_ahead[i] - (REPORT_IDX_W + 1)'(report_left) : '0;
    end

    // Shift out the front
    if (end_pop) begin
      for (int i = 0; i < END_DEPTH - 1; i++) begin
        end_valid_next[i] = end_valid_next[i+1];
        end_drop_next[i]  = end_drop_next[i+1];
        end_slot_next[i]  = end_slot_next[i+1];
        end_func_next[i]  = end_func_next[i+1];
        end_err_next[i]   = end_err_next[i+1];
        end_ahead_next[i] = end_ahead_next[i+1];
      end
      end_valid_next[END_DEPTH-1] = 1'b0;
    end

    // Append a new end behind every entry of the report queue
    end_taken = 1'b0;
    if (end_push) begin
      for (int i = 0; i < END_DEPTH; i++) begin
        if (!end_valid_next[i] && !end_taken) begin
          end_taken         = 1'b1;
          end_valid_next[i] = 1'b1;
          end_drop_next[i]  = 1'b0;
          end_slot_next[i]  = MAX_SLOT_W'(s1_event_slot);
          end_func_next[i]  = MAX_FUNC_W'(s1_event_func);
          end_err_next[i]   = s1_event_err;
          end_ahead_next[i] = report_count + (REPORT_IDX_W + 1)'(report_push);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_left <= '0;
      end_sent <= 1'b0;
      end_valid <= '0;
      end_drop <= '0;
      for (int i = 0; i < END_DEPTH; i++) begin
        end_slot[i]  <= '0;
        end_func[i]  <= '0;
        end_err[i]   <= '0;
        end_ahead[i] <= '0;
      end
    end else begin
      report_left <= report_leave;
      end_sent <= end_send;
      end_valid <= end_valid_next;
      end_drop <= end_drop_next;
      for (int i = 0; i < END_DEPTH; i++) begin
        end_slot[i]  <= end_slot_next[i];
        end_func[i]  <= end_func_next[i];
        end_err[i]   <= end_err_next[i];
        end_ahead[i] <= end_ahead_next[i];
      end
    end
  end

  // Send the head on rpt and the event behind it on rpte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt0_valid        <= 1'b0;
      rpt0              <= '0;
      rpt1_valid       <= 1'b0;
      rpt1             <= '0;
      fence_done_valid <= 1'b0;
      fence_done_func  <= '0;
    end else begin
      rpt0_valid        <= head_ready || end_send;
      rpt1_valid       <= second_ready;
      fence_done_valid <= (head_ready && head_fence) || (second_ready && second_fence);
      if (head_ready) begin
        rpt0.kind     <= head_entry.kind;
        rpt0.slot     <= head_entry.slot;
        rpt0.func     <= head_entry.func;
        rpt0.bytes    <= head_entry.bytes;
        rpt0.poisoned <= head_entry.poisoned;
        rpt0.err      <= head_entry.err;
        rpt0.err_off  <= '0;
      end else if (end_send) begin
        rpt0.kind     <= RPT_END;
        rpt0.slot     <= end_next_slot;
        rpt0.func     <= end_next_func;
        rpt0.bytes    <= '0;
        rpt0.poisoned <= 1'b0;
        rpt0.err      <= end_next_err;
        rpt0.err_off  <= '0;
      end
      if (second_ready) begin
        rpt1.kind <= second_kind;
        rpt1.slot <= second_slot;
        rpt1.func <= second_func;
      end
      if (head_ready && head_fence) begin
        fence_done_func <= head_entry.func;
      end else if (second_ready && second_fence) begin
        fence_done_func <= second_func;
      end
    end
  end

  // Hold events near full or behind a waiting end, and admit them nearly empty, from the counts
  // of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_hold <= 1'b0;
      rpt_low  <= 1'b1;
    end else begin
      rpt_hold <= (int'(report_count_next) >= HOLD_LEVEL) || end_valid_next[END_HOLD_LEVEL-1];
      rpt_low  <= (int'(report_count_next) <= LOW_LEVEL);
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
      (int'(report_count) + int'(report_push) + int'(event_push) - int'(head_ready)
      - int'(second_ready)) <= REPORT_DEPTH)
  else $error("gfr_buf_writer: report queue overflow");

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(report_count) <= REPORT_DEPTH)
  else $error("gfr_buf_writer: report queue holds %0d entries", report_count);

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_valid[END_DEPTH-1] || end_pop)
  else $error("gfr_buf_writer: abort end queue overflow");

  for (genvar i = 0; i + 1 < END_DEPTH; i++) begin : g_end_checks
    a_end_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) !end_valid[i] |-> !end_valid[i+1])
    else $error("gfr_buf_writer: abort end queue has a hole at %0d", i);
  end

  initial begin
    a_hold_level :
    assert (HOLD_MARGIN < REPORT_DEPTH / 2)
    else $error("gfr_buf_writer: hold margin of %0d entries leaves no room", HOLD_MARGIN);
  end

  a_event_lane_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt1_valid |-> (rpt0_valid && ((rpt1.kind == RPT_RESET) || (rpt1.kind == RPT_FENCE))))
  else $error("gfr_buf_writer: event lane report of kind %0d", rpt1.kind);

  a_one_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt1_valid |-> !((rpt0.kind == RPT_FENCE) && (rpt1.kind == RPT_FENCE)))
  else $error("gfr_buf_writer: two fences in one cycle");

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwe_valid |-> ((cwe.kind != CW_DATA) && ((cwe.kind != CW_END) || (cwe.err == ERR_ABORT))))
  else $error("gfr_buf_writer: event port item of kind %0d", cwe.kind);

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) rpt0_valid |-> !$isunknown(rpt0))
  else $error("gfr_buf_writer: report with unknown fields");

  a_event_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) rpt1_valid |-> !$isunknown(rpt1))
  else $error("gfr_buf_writer: event report with unknown fields");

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
