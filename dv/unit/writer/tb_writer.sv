// Buffer writer and banked buffer unit test

module tb_writer;
  import gfr_pkg::*;
  import tb_writer_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = DB / LANE_BYTES;
  localparam int unsigned BEATS_PER_BLOCK = CFG.block_bytes / DB;
  localparam int unsigned BLOCKS = CFG.buf_bytes / CFG.block_bytes;
  localparam int unsigned BUF_BEATS = CFG.buf_bytes / DB;
  localparam int unsigned BANK_ROWS = BUF_BEATS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned PAGE_BYTES = 4096;

  // Reads that start a block list at the last beat of a block
  localparam int CROSS_ADDR[3] = '{64, 64, 16};
  localparam int CROSS_LEN[3] = '{256, 512, 256};

  // Bank policy and budgets from the buffer description
  localparam int unsigned DEPTH = 3;
  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned QUEUE_BOUND = DEPTH;
  localparam int unsigned LATENCY_BUDGET = 5;

  // Report queue bound with an event beside every item: two entries for each cycle that the head
  // waits, which is its completion's beats and the write latency of a lone write
  localparam int unsigned CPL_BEATS = 128 / DB + 1;
  localparam int unsigned REPORT_BOUND = CPL_BEATS + 2 * (WAIT_LIMIT + 2) + 1;

  // Report queue count at or below which rpt_low admits event items, and at or above which
  // rpt_hold holds them, in a queue of 64 entries
  localparam int unsigned LOW_ENTRIES = 2;
  localparam int unsigned HOLD_ENTRIES = 50;
  localparam int unsigned REPORT_DEPTH = 64;

  // Cycles from an item on the writer's input to the cycle in which its entry may leave, for an
  // item without writes
  localparam int unsigned EVENT_READY = 2;

  // Pauses between the beats of every other completion of a hold run, which keep its report
  // at the head long enough for the events behind it to reach the hold level on any bus
  localparam int unsigned HOLD_GAP_PERCENT = 50;

  // Run shape
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned BURST_CYCLES = 3000;
  localparam int unsigned PHASES = 7;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned RESET_CYCLES = 4;

  typedef class read_c;
  typedef class expect_c;

  class completion_c;
    int                      id;
    int                      slot;
    int                      start;
    int                      bytes;
    int                      host_off;
    bit                      poisoned;
    int                      beats;
    int                      writes;
    int                      writes_done;
    int                      host_beats;
    int                      checks_left;
    expect_c                 exp;
    logic    [DATA_BITS-1:0] beat_data   [$];
  endclass

  class read_c;
    int           slot;
    int           func;
    int           addr_lo;
    int           length;
    int           blocks      [$];
    byte unsigned image       [$];
    completion_c  to_send     [$];
    int           unverified;
    int           issue_cycle;
    bit           page_end;
    int           place;
    bit           directed;
  endclass

  class check_c;
    int                          row;
    logic        [DATA_BITS-1:0] data;
    logic        [       DB-1:0] byte_mask;
    logic        [    LANES-1:0] lane_mask;
    logic        [    LANES-1:0] poison;
    completion_c                 cpl;
  endclass

  class expect_c;
    logic        [1:0] kind;
    int                slot;
    int                func;
    int                bytes;
    bit                poisoned;
    int                err;
    int                item_cycle;
    int                ready;
    completion_c       cpl;
  endclass

  // Design signals
  logic                                            clk;
  logic                                            rst_n;
  logic                                            issue_valid;
  gfr_issue_t                                      issue;
  logic                                            cw_valid;
  gfr_cw_t                                         cw;
  logic         [DATA_BITS-1:0]                    cw_data;
  logic                                            cwe_valid;
  gfr_cw_t                                         cwe;
  logic         [          1:0]                    bwr_valid;
  gfr_bank_wr_t [          1:0]                    bwr;
  logic         [          1:0][    DATA_BITS-1:0] bwr_data;
  logic         [    BANKS-1:0]                    bwr_done;
  logic         [          1:0]                    bwr_next_valid;
  logic         [          1:0][$clog2(BANKS)-1:0] bwr_next_bank;
  logic                                            rpt_valid;
  gfr_sb_rpt_t                                     rpt;
  logic                                            rpte_valid;
  gfr_sb_rpt_t                                     rpte;
  logic         [          1:0]                    rpt_lane_valid;
  gfr_sb_rpt_t  [          1:0]                    rpt_lane;

  assign rpt_valid = rpt_lane_valid[0];
  assign rpt = rpt_lane[0];
  assign rpte_valid = rpt_lane_valid[1];
  assign rpte = rpt_lane[1];

  logic                                          fence_done_valid;
  logic        [MAX_FUNC_W-1:0]                  fence_done_func;
  logic                                          rpt_hold;
  logic                                          rpt_low;
  logic        [     BANKS-1:0]                  brd_valid;
  logic        [     BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic        [     BANKS-1:0]                  brd_gnt;
  logic        [     BANKS-1:0]                  brd_rvalid;
  logic        [     BANKS-1:0][  DATA_BITS-1:0] brd_data;
  logic        [     BANKS-1:0][      LANES-1:0] brd_poison;

  // Model state
  read_c                                         reads               [int];
  int                                            free_slots          [    $];
  int                                            free_blocks         [    $];
  int                                            active              [    $];
  int                                            owner               [int];
  expect_c                                       expected            [    $];
  int                                            pend_addr           [BANKS] [$];
  int                                            pend_lanes          [BANKS] [$];
  int                                            pend_age            [BANKS] [$];
  int                                            held_addr           [BANKS] [$];
  int                                            held_lanes          [BANKS] [$];
  bit                                            wrote_last          [BANKS];
  check_c                                        check_q             [BANKS] [$];
  check_c                                        req_chk             [BANKS];
  int                                            due_cycle           [BANKS] [$];
  check_c                                        due_chk             [BANKS] [$];
  int                                            directed_addr       [    $];
  int                                            directed_len        [    $];
  int                                            directed_place      [    $];
  completion_c                                   sending;
  expect_c                                       sending_expect;

  // Completion of each write in a bank, in the order the bank performs them
  completion_c                                   write_owner         [BANKS] [$];

  // Two-lane release
  int                                            n_merged;
  int                                            n_lane1;
  int                                            n_lane1_end;
  int                                            n_held_slot;
  int                                            n_held_fence;
  int                                            n_release_errors;
  int                                            last_cpl_slot;

  // Hold run: whole reads, one completion each, and an event offered in every cycle
  bit                                            hold_mode;
  bit                                            whole_reads;
  bit                                            hold_taken;
  int                                            n_hold_taken;
  int                                            n_hold_sent;
  int                                            n_hold_cycles;
  int                                            n_low_cycles;
  int                                            n_busy_cycles;
  int                                            send_beat;
  bit                                            hold_gaps;
  int                                            n_hold_gaps;
  int                                            n_hold_reports;
  int                                            n_hold_high;

  // Run control
  string                                         test_name;
  int                                            cycle;
  int                                            errors;
  int                                            next_id;
  int                                            total_cycles;
  int                                            reset_at;
  int                                            reset_left;
  bit                                            after_reset;
  bit                                            traffic_on;
  bit                                            draining;
  int                                            drain_start;
  int                                            phase;
  int                                            phase_start;
  int                                            phase_cycles;
  bit                                            event_burst;
  int                                            pressure;
  int                                            density;
  int                                            ctrl_rate;
  int                                            side_rate;
  bit                                            defer_checks;
  bit                                            cw_sent;

  // Tallies
  int                                            n_issued;
  int                                            n_reports;
  int                                            n_data_reports;
  int                                            n_poison_reports;
  int                                            n_end;
  int                                            n_reset;
  int                                            n_fence;
  int                                            n_interleaved;
  int                                            n_side_events;
  int                                            n_two_items;
  int                                            n_two_inside;
  int                                            max_reports;
  int                                            max_burst_reports;
  int                                            n_burst_events;
  int                                            n_burst_items;
  int                                            n_writes;
  int                                            n_pairs;
  int                                            n_checks;
  int                                            n_page_end;
  int                                            n_placed;
  int                                            n_crossing;
  int                                            n_directed_crossing;
  int                                            directed_crossing;
  int                                            n_ignored_issues;
  int                                            n_fill_wins;
  int                                            n_aged_wins;
  int                                            n_pressure_grants;
  int                                            n_latency;
  int                                            n_resets;
  int                                            max_latency;
  int                                            max_queue;
  int                                            latency_hist        [   16];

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
      .rpt_valid       (rpt_lane_valid),
      .rpt             (rpt_lane),
      .fence_done_valid(fence_done_valid),
      .fence_done_func (fence_done_func),
      .rpt_hold        (rpt_hold),
      .rpt_low         (rpt_low)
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
      .brd_gnt       (brd_gnt),
      .brd_busy      (),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int rand_pct();
    return int'($urandom_range(99, 0));
  endfunction

  // Buffer beat that holds host beat h of a read, at position h + start beat of its block list
  function automatic int beat_addr_of(input read_c rd, input int host_beat);
    int position;
    position = host_beat + rd.place;
    return rd.blocks[position/BEATS_PER_BLOCK] * BEATS_PER_BLOCK + position % BEATS_PER_BLOCK;
  endfunction

  // Lanes a completion covers, as beat address * LANES + lane
  function automatic void lane_keys(input read_c rd, input completion_c c, ref int keys[$]);
    int first_lane;
    int last_lane;
    first_lane = c.host_off / LANE_BYTES;
    last_lane  = (c.host_off + c.bytes - 1) / LANE_BYTES;
    keys.delete();
    for (int lane = first_lane; lane <= last_lane; lane++) begin
      keys.push_back(beat_addr_of(rd, lane / LANES) * LANES + lane % LANES);
    end
  endfunction

  // Pick a read the way the splitter cuts them
  function automatic void pick_read(output int addr_lo, output int length, output int place);
    int mrrs;
    int base;
    int offset;
    int room;
    int shape;
    place = -1;
    if (whole_reads) begin
      addr_lo = int'($urandom_range(PAGE_BYTES / CFG.max_mrrs - 1, 0)) * CFG.max_mrrs;
      length  = CFG.max_mrrs;
      return;
    end
    if (directed_addr.size() != 0) begin
      addr_lo = directed_addr.pop_front();
      length  = directed_len.pop_front();
      place   = directed_place.pop_front();
      return;
    end
    mrrs   = 128 << $urandom_range($clog2(CFG.max_mrrs / 128), 0);
    base   = int'($urandom_range(PAGE_BYTES / mrrs - 1, 0)) * mrrs;
    offset = (rand_pct() < 30) ? 0 : int'($urandom_range(mrrs - 1, 0));
    room   = mrrs - offset;
    shape  = rand_pct();
    if (shape < 20) begin
      length = int'($urandom_range((room < 8) ? room : 8, 1));
    end else if (shape < 45) begin
      length = room;
    end else if (shape < 75) begin
      length = int'($urandom_range((room < 300) ? room : 300, 1));
    end else begin
      length = int'($urandom_range(room, 1));
    end
    addr_lo = base + offset;
  endfunction

  // Cut a read into completions at 64 or 128 byte boundaries
  function automatic void make_completions(input read_c rd);
    int rcb;
    int keep;
    int first;
    int last;
    int payload_base;
    int payload_end;
    completion_c c;
    rcb   = (rand_pct() < 50) ? 64 : 128;
    keep  = int'($urandom_range(100, 20));
    first = 0;
    while (first < rd.length) begin
      last = first;
      do begin
        last = ((rd.addr_lo + last) / rcb + 1) * rcb - rd.addr_lo;
        if (last > rd.length) begin
          last = rd.length;
        end
      end while (last < rd.length && (whole_reads || rand_pct() >= keep));
      c            = new;
      c.id         = next_id++;
      c.slot       = rd.slot;
      c.start      = first;
      c.bytes      = last - first;
      c.host_off   = rd.addr_lo % DB + first;
      c.poisoned   = rand_pct() < 8;
      payload_base = (rd.addr_lo + first) & ~3;
      payload_end  = (rd.addr_lo + last + 3) & ~3;
      c.beats      = (payload_end - payload_base + DB - 1) / DB;
      for (int k = 0; k < c.beats; k++) begin
        logic [DATA_BITS-1:0] beat;
        for (int p = 0; p < DB; p++) begin
          int address;
          address = payload_base + k * DB + p;
          if (address >= rd.addr_lo + first && address < rd.addr_lo + last) begin
            beat[p*8+:8] = rd.image[address-rd.addr_lo];
          end else begin
            beat[p*8+:8] = 8'($urandom);
          end
        end
        c.beat_data.push_back(beat);
      end
      rd.to_send.push_back(c);
      first = last;
    end
    rd.unverified = rd.to_send.size();

    // Send some reads out of address order
    if (rand_pct() < 20) begin
      rd.to_send.shuffle();
    end
  endfunction

  // Reserve a slot and blocks, then broadcast the issue
  function automatic bit new_read();
    read_c rd;
    int addr_lo;
    int length;
    int place;
    int host_beats;
    int nblocks;
    int slack;
    gfr_issue_t item;
    if (free_slots.size() == 0) begin
      return 1'b0;
    end
    pick_read(addr_lo, length, place);
    host_beats = (addr_lo % DB + length + DB - 1) / DB;
    nblocks = (host_beats + BEATS_PER_BLOCK - 1) / BEATS_PER_BLOCK;
    if (free_blocks.size() < nblocks) begin
      directed_addr.push_front(addr_lo);
      directed_len.push_front(length);
      directed_place.push_front(place);
      return 1'b0;
    end
    rd = new;
    rd.slot = free_slots.pop_front();
    rd.func = int'($urandom_range(CFG.funcs - 1, 0));
    rd.addr_lo = addr_lo;
    rd.length = length;
    rd.page_end = (addr_lo == PAGE_BYTES - 1) && (length == 1);
    rd.issue_cycle = cycle;

    // Start beat anywhere in the slack of the last block, often the whole slack, and always when
    // directed
    slack = nblocks * BEATS_PER_BLOCK - host_beats;
    rd.directed = place >= 0;
    rd.place = (rd.directed || rand_pct() < 25) ? slack : int'($urandom_range(slack, 0));
    if (rd.place != 0) begin
      n_placed++;
    end
    for (int i = 0; i < nblocks; i++) begin
      int pick;
      pick = int'($urandom_range(free_blocks.size() - 1, 0));
      rd.blocks.push_back(free_blocks[pick]);
      free_blocks.delete(pick);
    end
    for (int i = 0; i < length; i++) begin
      rd.image.push_back(8'($urandom));
    end
    make_completions(rd);
    reads[rd.slot] = rd;
    active.push_back(rd.slot);

    item = '0;
    for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
      item.row[i] = MAX_BLOCK_W'($urandom);
    end
    item.tag = MAX_TAG_IDX_W'(rd.slot);
    item.slot = MAX_SLOT_W'(rd.slot);
    item.func = MAX_FUNC_W'(rd.func);
    item.addr_lo = PAGE_BITS'(addr_lo);
    item.length = READ_LEN_W'(length);
    item.host_beats = HOST_BEATS_W'(host_beats);
    item.nblocks = READ_BLOCKS_W'(nblocks);
    item.place = MAX_PLACE_W'(rd.place);
    for (int i = 0; i < nblocks; i++) begin
      item.row[i] = MAX_BLOCK_W'(rd.blocks[i]);
    end
    issue_valid <= 1'b1;
    issue <= item;
    n_issued++;
    return 1'b1;
  endfunction

  // Reissue and flush broadcasts carry no row for the writer
  function automatic void ignored_issue();
    gfr_issue_t item;
    if (active.size() == 0) begin
      return;
    end
    item = gfr_issue_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    item.slot = MAX_SLOT_W'(active[$urandom_range(active.size()-1, 0)]);
    item.reissue = rand_pct() < 50;
    item.flush = !item.reissue;
    issue_valid <= 1'b1;
    issue <= item;
    n_ignored_issues++;
  endfunction

  // Slot of an event, often that of the latest completion, so that it meets its reports
  function automatic int event_slot();
    if (last_cpl_slot >= 0 && rand_pct() < 25) begin
      return last_cpl_slot;
    end
    return int'($urandom_range(CFG.tags - 1, 0));
  endfunction

  // Data-free items and their reports
  function automatic void send_event();
    gfr_cw_t item;
    expect_c e;
    int pick;
    item = gfr_cw_t'({$urandom, $urandom});
    pick = int'($urandom_range(2, 0));
    e = new;
    e.slot = event_slot();
    e.func = int'($urandom_range(CFG.funcs - 1, 0));
    e.bytes = 0;
    e.err = 0;
    e.poisoned = 1'b0;
    e.item_cycle = cycle;
    e.cpl = null;
    item.slot = MAX_SLOT_W'(e.slot);
    item.func = MAX_FUNC_W'(e.func);
    if (pick == 0) begin
      item.kind = CW_END;
      e.kind = RPT_END;
      e.bytes = int'($urandom_range(4096, 1));
      e.err = (rand_pct() < 50) ? int'(ERR_UR) : int'(ERR_CA);
      item.bytes = READ_LEN_W'(e.bytes);
      item.err = ERR_W'(e.err);
    end else if (pick == 1) begin
      item.kind = CW_RESET;
      e.kind = RPT_RESET;
    end else begin
      item.kind = CW_FENCE;
      e.kind = RPT_FENCE;
    end
    e.ready = cycle + 1 + int'(EVENT_READY);
    expected.push_back(e);
    cw_valid <= 1'b1;
    cw <= item;
    cw_data <= {(DATA_BITS / 32) {$urandom}};
    cw_sent = 1'b1;
  endfunction

  // Event on its own port, behind the item of the same cycle
  function automatic void send_side_event();
    gfr_cw_t item;
    expect_c e;
    item = gfr_cw_t'({$urandom, $urandom});
    e = new;
    e.slot = event_slot();
    e.func = int'($urandom_range(CFG.funcs - 1, 0));
    e.bytes = 0;
    e.err = 0;
    e.poisoned = 1'b0;
    e.item_cycle = cycle;
    e.cpl = null;
    item.slot = MAX_SLOT_W'(e.slot);
    item.func = MAX_FUNC_W'(e.func);
    // As from the checker, an event end carries the abort code and no bytes
    if (rand_pct() < 30) begin
      item.kind = CW_END;
      item.err = ERR_ABORT;
      e.kind = RPT_END;
      e.err = int'(ERR_ABORT);
    end else if (rand_pct() < 50) begin
      item.kind = CW_RESET;
      e.kind = RPT_RESET;
    end else begin
      item.kind = CW_FENCE;
      e.kind = RPT_FENCE;
    end
    e.ready = cycle + 1 + int'(EVENT_READY);
    expected.push_back(e);
    cwe_valid <= 1'b1;
    cwe <= item;
    n_side_events++;
    if (cw_sent) begin
      n_two_items++;
      if (sending != null) begin
        n_two_inside++;
      end
    end
  endfunction

  // Next beat of the completion on the wire
  function automatic void send_data_beat();
    gfr_cw_t item;
    item = gfr_cw_t'({$urandom, $urandom});
    item.kind = CW_DATA;
    item.slot = MAX_SLOT_W'(sending.slot);
    item.func = MAX_FUNC_W'(sending_expect.func);
    item.host_off = READ_LEN_W'(sending.host_off);
    item.bytes = READ_LEN_W'(sending.bytes);
    item.first = send_beat == 0;
    item.last = send_beat == sending.beats - 1;
    item.poisoned = sending.poisoned;
    cw_valid <= 1'b1;
    cw <= item;
    cw_data <= sending.beat_data[send_beat];
    cw_sent = 1'b1;
    send_beat++;
    if (item.last) begin
      sending_expect.item_cycle = cycle;
      sending = null;
    end
  endfunction

  // Start the next completion of a random read
  function automatic void start_completion();
    int index;
    read_c rd;
    int keys[$];
    for (int tries = 0; tries < 4; tries++) begin
      if (active.size() == 0) begin
        return;
      end
      index = int'($urandom_range(active.size() - 1, 0));
      rd = reads[active[index]];
      if (rd.issue_cycle < cycle) begin
        break;
      end
      rd = null;
    end
    if (rd == null) begin
      return;
    end
    sending = rd.to_send.pop_front();
    if (rd.to_send.size() == 0) begin
      active.delete(index);
    end
    send_beat = 0;
    lane_keys(rd, sending, keys);
    foreach (keys[i]) begin
      if (owner.exists(keys[i])) begin
        $fatal(1, "testbench: lane %0d owned twice", keys[i]);
      end
      owner[keys[i]] = sending.id;
    end
    last_cpl_slot = rd.slot;
    sending_expect = new;
    sending_expect.kind = RPT_BYTES;
    sending_expect.slot = rd.slot;
    sending_expect.func = rd.func;
    sending_expect.bytes = sending.bytes;
    sending_expect.poisoned = sending.poisoned;
    sending_expect.err = 0;
    sending_expect.cpl = sending;
    sending_expect.ready = -1;
    sending.exp = sending_expect;
    sending.writes_done = 0;
    sending.host_beats = (sending.host_off + sending.bytes - 1) / DB - sending.host_off / DB + 1;
    expected.push_back(sending_expect);
    send_data_beat();
  endfunction

  // Queue read-back of every beat a reported completion wrote
  function automatic void queue_checks(input read_c rd, input completion_c c);
    int first_beat;
    int last_beat;
    first_beat = c.host_off / DB;
    last_beat  = (c.host_off + c.bytes - 1) / DB;
    for (int h = first_beat; h <= last_beat; h++) begin
      check_c chk;
      int address;
      chk = new;
      address = beat_addr_of(rd, h);
      chk.row = address / BANKS;
      chk.data = '0;
      chk.byte_mask = '0;
      chk.lane_mask = '0;
      chk.cpl = c;
      for (int i = 0; i < c.bytes; i++) begin
        int position;
        position = c.host_off + i;
        if (position / DB == h) begin
          chk.data[(position%DB)*8+:8] = rd.image[c.start+i];
          chk.byte_mask[position%DB] = 1'b1;
          chk.lane_mask[(position%DB)/LANE_BYTES] = 1'b1;
        end
      end
      chk.poison = c.poisoned ? chk.lane_mask : '0;
      check_q[address%BANKS].push_back(chk);
      c.checks_left++;
    end
  endfunction

  // Free a read once every completion has been read back
  function automatic void finish_check(input check_c chk);
    completion_c c;
    read_c rd;
    int keys[$];
    c = chk.cpl;
    c.checks_left--;
    if (c.checks_left != 0) begin
      return;
    end
    rd = reads[c.slot];
    lane_keys(rd, c, keys);
    foreach (keys[i]) begin
      owner.delete(keys[i]);
    end
    rd.unverified--;
    if (rd.unverified == 0 && rd.to_send.size() == 0) begin
      if (rd.page_end) begin
        n_page_end++;
      end
      if (beat_addr_of(
              rd, 0
          ) / BEATS_PER_BLOCK != beat_addr_of(
              rd, 1
          ) / BEATS_PER_BLOCK && rd.image.size() + rd.addr_lo % DB > DB) begin
        n_crossing++;
        if (rd.directed) begin
          n_directed_crossing++;
        end
      end
      foreach (rd.blocks[i]) begin
        free_blocks.push_back(rd.blocks[i]);
      end
      free_slots.push_back(rd.slot);
      reads.delete(rd.slot);
    end
  endfunction

  // Reports leave in item order on both lanes, each once it is closed and all its writes are
  // performed. The two oldest entries decide what leaves in a cycle, which is checked exactly
  // against the release rule, with the readiness of each entry taken from the bank dones.
  function automatic void check_report();
    bit fence_seen;
    bit head_ready;
    bit second_ready;
    bit merged;
    bit merge_due;
    bit held_slot;
    bit held_fence;
    int due;
    int seen;
    int decided;
    fence_seen = (rpt_valid && rpt.kind == RPT_FENCE) || (rpte_valid && rpte.kind == RPT_FENCE);
    if (fence_done_valid != fence_seen) begin
      fail($sformatf("fence done %0d with fence reports %0d", fence_done_valid, fence_seen));
    end
    if (rpte_valid && !rpt_valid) begin
      fail("lane 1 report without a report on lane 0");
    end

    // What the rule lets leave, decided in the last cycle
    decided = cycle - 1;
    head_ready = expected.size() > 0 && expected[0].ready >= 0 && expected[0].ready <= decided;
    second_ready = expected.size() > 1 && expected[1].ready >= 0 && expected[1].ready <= decided;
    release_due(expected.size() > 0, head_ready, (expected.size() > 0) ? expected[0].kind : '0,
                (expected.size() > 0) ? expected[0].slot : -1, expected.size() > 1, second_ready,
                (expected.size() > 1) ? expected[1].kind : '0,
                (expected.size() > 1) ? expected[1].slot : -1, due, merge_due, held_slot,
                held_fence);
    merged = rpt_valid && rpt.kind == RPT_BYTES && expected.size() > 1
        && expected[0].kind == RPT_BYTES && expected[1].kind == RPT_BYTES
        && expected[0].slot == expected[1].slot && int'(rpt.slot) == expected[0].slot
        && int'(rpt.bytes) == expected[0].bytes + expected[1].bytes;
    seen = int'(rpt_valid) + int'(merged) + int'(rpte_valid);
    if (seen != due || merged != merge_due) begin
      n_release_errors++;
      fail($sformatf(
           "%0d entries left, merged %0d, the rule lets %0d leave, merged %0d %s",
           seen,
           merged,
           due,
           merge_due,
           $sformatf(
               "(head ready %0d, behind %0d)", head_ready, second_ready
           )
           ));
    end
    if (due == 1 && held_slot) begin
      n_held_slot++;
    end
    if (due == 1 && held_fence) begin
      n_held_fence++;
    end

    if (rpt_valid) begin
      check_one(rpt, 1'b0, merged);
    end
    if (rpte_valid) begin
      n_lane1++;
      if (rpte.kind == RPT_END) begin
        n_lane1_end++;
      end
      if (rpt_valid && rpt.kind != RPT_FENCE && rpte.kind != RPT_FENCE && rpt.slot == rpte.slot)
          begin
        fail($sformatf("both lanes report slot %0d", rpt.slot));
      end
      if (rpt_valid && rpt.kind == RPT_FENCE && rpte.kind == RPT_FENCE) begin
        fail("two fences in one cycle");
      end
      check_one(rpte, 1'b1, 1'b0);
    end
  endfunction

  // Match one report against the oldest expected one, or the two oldest when merged
  function automatic void check_one(input gfr_sb_rpt_t report, input bit lane1, input bit merged);
    expect_c e;
    expect_c parts[$];
    int bytes;
    bit poisoned;
    n_reports++;
    if (expected.size() < (merged ? 2 : 1)) begin
      fail($sformatf("report kind %0d slot %0d with none expected", report.kind, report.slot));
      return;
    end
    parts.push_back(expected.pop_front());
    if (merged) begin
      parts.push_back(expected.pop_front());
      n_merged++;
    end
    e = parts[0];
    bytes = 0;
    poisoned = 1'b0;
    foreach (parts[i]) begin
      bytes += parts[i].bytes;
      poisoned |= parts[i].poisoned;
    end
    if (report.kind != e.kind || int'(report.slot) != e.slot || int'(report.func) != e.func
        || int'(report.bytes) != bytes || report.poisoned != poisoned || int'(report.err) != e.err
        || report.err_off != '0) begin
      fail($sformatf(
           "lane %0d report kind %0d slot %0d func %0d bytes %0d poison %0d err %0d off %0d, %s",
           lane1,
           report.kind,
           report.slot,
           report.func,
           report.bytes,
           report.poisoned,
           report.err,
           report.err_off,
           $sformatf(
               "expected kind %0d slot %0d func %0d bytes %0d poison %0d err %0d",
               e.kind,
               e.slot,
               e.func,
               bytes,
               poisoned,
               e.err
           )
           ));
    end
    if (report.kind == RPT_FENCE && !(fence_done_valid && int'(fence_done_func) == e.func)) begin
      fail("fence report without fence done");
    end
    foreach (parts[i]) begin
      check_entry(parts[i]);
    end
  endfunction

  // Count one entry that left, and read back the beats of a completion
  function automatic void check_entry(input expect_c e);
    int latency;
    case (e.kind)
      RPT_END:   n_end++;
      RPT_RESET: n_reset++;
      RPT_FENCE: n_fence++;
      default:   ;
    endcase

    // Latency with the banks free
    latency = cycle - 1 - e.item_cycle;
    if (defer_checks && pressure == 0 && e.item_cycle >= phase_start + int'(SETTLE_CYCLES)) begin
      n_latency++;
      latency_hist[(latency<15)?latency : 15]++;
      if (latency > max_latency) begin
        max_latency = latency;
      end
      if (latency > int'(LATENCY_BUDGET)) begin
        fail($sformatf("report %0d cycles after its last item", latency));
      end
    end

    if (e.cpl != null) begin
      read_c rd;
      int keys[$];
      int host_beats;
      n_data_reports++;
      if (e.poisoned) begin
        n_poison_reports++;
      end
      rd = reads[e.cpl.slot];
      lane_keys(rd, e.cpl, keys);
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < pend_addr[b].size(); i++) begin
          foreach (keys[k]) begin
            if (keys[k] / LANES == pend_addr[b][i] && pend_lanes[b][i][keys[k]%LANES]) begin
              fail(
                  $sformatf(
                  "slot %0d reported with a write to beat %0h still queued", e.slot, pend_addr[b][i]
                  ));
            end
          end
        end
        for (int i = 0; i < held_addr[b].size(); i++) begin
          foreach (keys[k]) begin
            if (keys[k] / LANES == held_addr[b][i] && held_lanes[b][i][keys[k]%LANES]) begin
              fail($sformatf(
                   "slot %0d reported before the done of its write to beat %0h",
                   e.slot,
                   held_addr[b][i]
                   ));
            end
          end
        end
      end
      host_beats = (e.cpl.host_off + e.cpl.bytes - 1) / DB - e.cpl.host_off / DB + 1;
      if (e.cpl.writes != host_beats || host_beats > e.cpl.beats + 1) begin
        fail($sformatf(
             "completion of %0d beats over %0d host beats made %0d writes",
             e.cpl.beats,
             host_beats,
             e.cpl.writes
             ));
      end
      queue_checks(rd, e.cpl);
    end
  endfunction

  // Bank arbitration, queue bound and write ownership
  function automatic void check_banks();
    bit bypass[BANKS];
    for (int b = 0; b < BANKS; b++) begin
      int queued;
      int arrivals;
      bit fill;
      bit urgent;
      bit busy;
      bit write_wins;
      queued = pend_addr[b].size();
      if (queued > max_queue) begin
        max_queue = queued;
      end
      if (queued > int'(QUEUE_BOUND)) begin
        fail($sformatf("bank %0d holds %0d writes", b, queued));
      end
      if (brd_gnt[b] && !brd_valid[b]) begin
        fail($sformatf("bank %0d granted without a read", b));
      end

      // Release the write performed last cycle on its done
      if (bwr_done[b] != wrote_last[b]) begin
        fail($sformatf("bank %0d done %0d, wrote last cycle %0d", b, bwr_done[b], wrote_last[b]));
      end
      if (bwr_done[b] && held_addr[b].size() != 0) begin
        void'(held_addr[b].pop_front());
        void'(held_lanes[b].pop_front());
      end

      // A completion's entry may leave in the cycle of its last write's done
      if (bwr_done[b] && write_owner[b].size() != 0) begin
        completion_c owner_cpl;
        owner_cpl = write_owner[b].pop_front();
        if (owner_cpl != null) begin
          owner_cpl.writes_done++;
          if (owner_cpl.writes_done == owner_cpl.host_beats && owner_cpl.exp != null) begin
            owner_cpl.exp.ready = cycle;
          end
        end
      end

      // Count this cycle's pushes and find a write that would miss its age limit
      arrivals = 0;
      for (int i = 0; i < 2; i++) begin
        if (bwr_valid[i] && (int'(bwr[i].addr) % BANKS == b)) begin
          arrivals++;
        end
      end
      fill   = queued + arrivals >= int'(DEPTH);
      urgent = 1'b0;
      for (int i = 0; i < queued; i++) begin
        if (pend_age[b][i] + i >= int'(WAIT_LIMIT)) begin
          urgent = 1'b1;
        end
        if (pend_age[b][i] > int'(WAIT_LIMIT)) begin
          fail($sformatf("bank %0d write %0d waited %0d cycles", b, i, pend_age[b][i]));
        end
      end

      // Busy from the queue alone, a lone push written at once when the bank is not read
      busy = queued > 0 && (fill || urgent);
      write_wins = busy || (!brd_valid[b] && (queued > 0 || arrivals == 1));
      if (brd_valid[b]) begin
        if (brd_gnt[b] == write_wins) begin
          fail($sformatf(
               "bank %0d with %0d queued, %0d arriving, urgent %0d: gnt %0d",
               b,
               queued,
               arrivals,
               urgent,
               brd_gnt[b]
               ));
        end
        if (busy && fill) begin
          n_fill_wins++;
        end else if (busy) begin
          n_aged_wins++;
        end
      end
      bypass[b] = write_wins && queued == 0;
      if (write_wins && queued > 0) begin
        held_addr[b].push_back(pend_addr[b].pop_front());
        held_lanes[b].push_back(pend_lanes[b].pop_front());
        void'(pend_age[b].pop_front());
      end
      wrote_last[b] = write_wins;
      foreach (pend_age[b][i]) begin
        pend_age[b][i]++;
      end
    end

    if (bwr_valid == 2'b11) begin
      n_pairs++;
    end
    for (int i = 0; i < 2; i++) begin
      if (bwr_valid[i]) begin
        int address;
        int lanes;
        int id;
        completion_c c;
        address = int'(bwr[i].addr);
        lanes   = int'(bwr[i].lanes);
        n_writes++;
        if (address >= int'(BUF_BEATS) || lanes == 0 || lanes >= (1 << LANES)) begin
          fail($sformatf("write to beat %0h lanes %0h out of range", address, lanes));
          continue;
        end
        id = -1;
        c  = null;
        for (int l = 0; l < LANES; l++) begin
          if (lanes[l]) begin
            int key;
            key = address * LANES + l;
            if (!owner.exists(key)) begin
              fail($sformatf("stray write to beat %0h lane %0d", address, l));
            end else if (id >= 0 && owner[key] != id) begin
              fail($sformatf("write to beat %0h spans two completions", address));
            end else begin
              id = owner[key];
            end
          end
        end
        if (id >= 0) begin
          c = null;
          foreach (expected[k]) begin
            if (expected[k].cpl != null && expected[k].cpl.id == id) begin
              c = expected[k].cpl;
            end
          end
          if (c == null) begin
            fail($sformatf("write to beat %0h for a reported completion", address));
          end else begin
            c.writes++;
            if (int'(bwr[i].poison) != (c.poisoned ? lanes : 0)) begin
              fail($sformatf("write to beat %0h poison %0h lanes %0h", address, bwr[i].poison, lanes
                   ));
            end
          end
        end
        write_owner[address%BANKS].push_back((id >= 0) ? c : null);
        if (bypass[address%BANKS]) begin
          held_addr[address%BANKS].push_back(address);
          held_lanes[address%BANKS].push_back(lanes);
          bypass[address%BANKS] = 1'b0;
        end else begin
          pend_addr[address%BANKS].push_back(address);
          pend_lanes[address%BANKS].push_back(lanes);
          pend_age[address%BANKS].push_back(0);
        end
      end
    end
  endfunction

  // Read data two cycles after each grant
  function automatic void check_reads();
    for (int b = 0; b < BANKS; b++) begin
      if (due_cycle[b].size() != 0 && due_cycle[b][0] == cycle) begin
        check_c chk;
        void'(due_cycle[b].pop_front());
        chk = due_chk[b].pop_front();
        if (!brd_rvalid[b]) begin
          fail($sformatf("bank %0d read data missing", b));
        end else if (chk != null) begin
          n_checks++;
          for (int p = 0; p < DB; p++) begin
            if (chk.byte_mask[p] && brd_data[b][p*8+:8] !== chk.data[p*8+:8]) begin
              fail($sformatf(
                   "bank %0d row %0h byte %0d is %0h, expected %0h",
                   b,
                   chk.row,
                   p,
                   brd_data[b][p*8+:8],
                   chk.data[p*8+:8]
                   ));
              break;
            end
          end
          if ((brd_poison[b] & chk.lane_mask) !== chk.poison) begin
            fail($sformatf(
                 "bank %0d row %0h poison %0h, expected %0h in lanes %0h",
                 b,
                 chk.row,
                 brd_poison[b],
                 chk.poison,
                 chk.lane_mask
                 ));
          end
          finish_check(chk);
        end
      end else if (brd_rvalid[b]) begin
        fail($sformatf("bank %0d read data without a grant", b));
      end
      if (brd_valid[b] && brd_gnt[b]) begin
        due_cycle[b].push_back(cycle + 2);
        due_chk[b].push_back(req_chk[b]);
        if (req_chk[b] != null) begin
          void'(check_q[b].pop_front());
        end else begin
          n_pressure_grants++;
        end
      end
    end
  endfunction

  // Forget everything in flight at a reset
  function automatic void clear_model();
    reads.delete();
    active.delete();
    owner.delete();
    expected.delete();
    free_slots.delete();
    free_blocks.delete();
    for (int s = 0; s < int'(CFG.tags); s++) begin
      free_slots.push_back(s);
    end
    for (int k = 0; k < int'(BLOCKS); k++) begin
      free_blocks.push_back(k);
    end
    free_slots.shuffle();
    for (int b = 0; b < BANKS; b++) begin
      pend_addr[b].delete();
      pend_lanes[b].delete();
      pend_age[b].delete();
      held_addr[b].delete();
      held_lanes[b].delete();
      write_owner[b].delete();
      wrote_last[b] = 1'b0;
      check_q[b].delete();
      due_cycle[b].delete();
      due_chk[b].delete();
      req_chk[b] = null;
    end
    sending = null;
    sending_expect = null;
    last_cpl_slot = -1;
  endfunction

  // Phase settings cycle through read pressure and item density
  function automatic void set_phase();
    if (cycle - phase_start < phase_cycles) begin
      return;
    end
    phase++;
    phase_start = cycle;
    phase_cycles = int'(PHASE_CYCLES);
    side_rate = 4;
    event_burst = 1'b0;
    case (phase % PHASES)
      0: begin
        pressure = 0;
        density = 60;
        defer_checks = 1'b1;
      end
      6: begin
        pressure = 30;
        density = 100;
        defer_checks = 1'b0;
        side_rate = 20;
        event_burst = 1'b1;
        phase_cycles = int'(BURST_CYCLES);
      end
      1: begin
        pressure = 30;
        density = 100;
        defer_checks = 1'b0;
      end
      2: begin
        pressure = 100;
        density = 100;
        defer_checks = 1'b0;
      end
      3: begin
        pressure = 60;
        density = 50;
        defer_checks = 1'b0;
      end
      4: begin
        pressure = 100;
        density = 30;
        defer_checks = 1'b0;
      end
      default: begin
        pressure = 0;
        density = 80;
        defer_checks = 1'b0;
      end
    endcase
    $display("cycle %0d: phase %0d, read pressure %0d%%, item density %0d%%, events %0d%%, %s %s",
             cycle, phase, pressure, density, side_rate, "read-back", defer_checks ? "held" : "on");
  endfunction

  // Drive the next cycle
  function automatic void drive();
    issue_valid <= 1'b0;
    cw_valid <= 1'b0;
    cw <= gfr_cw_t'({$urandom, $urandom});
    cwe_valid <= 1'b0;
    cwe <= gfr_cw_t'({$urandom, $urandom});
    cw_sent = 1'b0;
    brd_valid <= '0;

    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        after_reset = 1'b1;
      end
      return;
    end

    if (traffic_on && cycle == reset_at) begin
      $display("cycle %0d: reset in mid-traffic, %0d reports pending", cycle, expected.size());
      rst_n <= 1'b0;
      reset_left = RESET_CYCLES;
      n_resets++;
      clear_model();
      return;
    end

    if (traffic_on && !hold_mode) begin
      set_phase();
    end

    // Use the first cycle after reset
    if (hold_mode) begin
      drive_hold();
    end else if (after_reset) begin
      after_reset = 1'b0;
      void'(new_read());
      send_event();
      send_side_event();
    end else begin
      if (traffic_on && active.size() < 24 && rand_pct() < 40) begin
        void'(new_read());
      end else if (traffic_on && rand_pct() < 3) begin
        ignored_issue();
      end

      if (sending != null) begin
        if (traffic_on && !defer_checks && rand_pct() < 3) begin
          send_event();
          n_interleaved++;
        end else begin
          send_data_beat();
        end
      end else if (rand_pct() < density) begin
        if (traffic_on && rand_pct() < ctrl_rate) begin
          send_event();
        end else begin
          start_completion();
        end
      end
    end

    // Events on their own port, alone or beside an item. Two events in a row can delay the
    // reports behind them by a cycle, so none are sent while latency is measured. With items in
    // every cycle they come only in the burst phase.
    if (!hold_mode && traffic_on && !defer_checks && (density < 100 || event_burst)
        && rand_pct() < side_rate) begin
      send_side_event();
      if (event_burst) begin
        n_burst_events++;
      end
    end
    if (event_burst && cw_sent) begin
      n_burst_items++;
    end

    // Read-back first, then read pressure
    for (int b = 0; b < BANKS; b++) begin
      req_chk[b] = null;
      if (check_q[b].size() != 0 && !defer_checks) begin
        req_chk[b] = check_q[b][0];
        brd_valid[b] <= 1'b1;
        brd_addr[b]  <= BANK_ADDR_W'(req_chk[b].row);
      end else if (rand_pct() < pressure) begin
        brd_valid[b] <= 1'b1;
        brd_addr[b]  <= BANK_ADDR_W'($urandom_range(BANK_ROWS - 1, 0));
      end
    end
  endfunction

  // Send whole completions back to back, every other one with pauses, and offer an event in
  // every cycle. As in the checker, an event is taken only in a cycle with rpt_hold low and
  // reaches cwe two cycles later.
  function automatic void drive_hold();
    after_reset = 1'b0;

    // Split reads into completions in the first half
    whole_reads = cycle >= total_cycles / 2;
    if (traffic_on && active.size() < 2) begin
      void'(new_read());
    end
    if (sending != null) begin
      if (hold_gaps && rand_pct() < HOLD_GAP_PERCENT) begin
        n_hold_gaps++;
      end else begin
        send_data_beat();
      end
    end else begin
      start_completion();
      hold_gaps = rand_pct() < 50;
    end

    // The event of this cycle is younger than the completion item beside it
    if (hold_taken) begin
      send_side_event();
      n_hold_sent++;
    end
    hold_taken = traffic_on && !rpt_hold;
    if (hold_taken) begin
      n_hold_taken++;
    end else if (traffic_on) begin
      n_hold_cycles++;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (int'(u_buf_writer.report_count) > max_reports) begin
        max_reports = int'(u_buf_writer.report_count);
      end
      if (event_burst && int'(u_buf_writer.report_count) > max_burst_reports) begin
        max_burst_reports = int'(u_buf_writer.report_count);
      end
      if (event_burst && int'(u_buf_writer.report_count) > int'(REPORT_BOUND)) begin
        fail($sformatf(
             "report queue holds %0d entries in the event burst", u_buf_writer.report_count));
      end
      if (rpt_low != (int'(u_buf_writer.report_count) <= int'(LOW_ENTRIES))) begin
        fail($sformatf("rpt_low %0d with %0d entries queued", rpt_low, u_buf_writer.report_count));
      end
      if (rpt_low) begin
        n_low_cycles++;
      end else begin
        n_busy_cycles++;
      end

      // Check the hold level and the depth
      if (rpt_hold != (int'(u_buf_writer.report_count) >= int'(HOLD_ENTRIES))) begin
        fail($sformatf("rpt_hold %0d with %0d entries queued", rpt_hold, u_buf_writer.report_count
             ));
      end
      if (int'(u_buf_writer.report_count) > int'(REPORT_DEPTH)) begin
        fail($sformatf("report queue holds %0d entries", u_buf_writer.report_count));
      end
      if (rpt_hold) begin
        n_hold_high++;
        n_hold_reports += int'(rpt_valid) + int'(rpte_valid);
      end
      check_report();
      check_banks();
      check_reads();
    end
    drive();
  end

  // Directed corners, then random traffic, then drain
  initial begin
    int seed;
    total_cycles = 30000;
    test_name = "tb_writer";
    void'($value$plusargs("test=%s", test_name));
    hold_mode = $test$plusargs("hold");
    if (hold_mode) begin
      total_cycles = 12000;
    end
    void'($value$plusargs("cycles=%d", total_cycles));
    $display("tb_writer: build %0d, %0d-byte bus, %0d banks, %0d lanes, %0d cycles", BUILD, DB,
             BANKS, LANES, total_cycles);
    rst_n = 1'b0;
    issue_valid = 1'b0;
    issue = '0;
    cw_valid = 1'b0;
    cw = '0;
    cw_data = '0;
    cwe_valid = 1'b0;
    cwe = '0;
    brd_valid = '0;
    brd_addr = '0;
    cycle = 0;
    errors = 0;
    next_id = 0;
    reset_left = 5;
    reset_at = hold_mode ? -1 : total_cycles * 3 / 5;
    traffic_on = 1'b1;
    draining = 1'b0;
    phase = -1;
    phase_start = -int'(PHASE_CYCLES);
    phase_cycles = int'(PHASE_CYCLES);
    event_burst = 1'b0;
    ctrl_rate = 8;
    side_rate = 4;
    whole_reads = hold_mode;
    hold_taken = 1'b0;
    n_hold_taken = 0;
    n_hold_sent = 0;
    n_hold_cycles = 0;
    n_low_cycles = 0;
    n_busy_cycles = 0;
    hold_gaps = 1'b0;
    n_hold_gaps = 0;
    n_hold_reports = 0;
    n_hold_high = 0;
    pressure = hold_mode ? 30 : 0;
    defer_checks = 1'b0;
    density = 100;
    clear_model();

    // Page-end, lane-end and beat-end corners
    directed_addr = '{
        PAGE_BYTES - 1,
        PAGE_BYTES - 4,
        PAGE_BYTES - 2,
        PAGE_BYTES - 128,
        0,
        DB - 1,
        LANE_BYTES - 1,
        60,
        PAGE_BYTES - 1,
        1,
        PAGE_BYTES - 65
    };
    directed_len = '{1, 4, 2, 128, CFG.max_mrrs, 2, 2, 68, 1, CFG.max_mrrs - 1, 65};
    directed_place = '{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};

    // Reads whose host beats 0 and 1 sit in different blocks, with the start beat at the whole
    // slack: 3 and 5 host beats on a 128-byte bus, 9 on a 32-byte bus
    directed_crossing = 0;
    foreach (CROSS_ADDR[i]) begin
      int host_beats;
      int slack;
      directed_addr.push_back(CROSS_ADDR[i]);
      directed_len.push_back(CROSS_LEN[i]);
      directed_place.push_back(1);
      host_beats = (CROSS_ADDR[i] % DB + CROSS_LEN[i] + DB - 1) / DB;
      slack = (host_beats + BEATS_PER_BLOCK - 1) / BEATS_PER_BLOCK * BEATS_PER_BLOCK - host_beats;
      if (host_beats >= 2 && slack == BEATS_PER_BLOCK - 1) begin
        directed_crossing++;
        $display("directed read at %0d of %0d bytes: %0d host beats, start beat %0d",
                 CROSS_ADDR[i], CROSS_LEN[i], host_beats, slack);
      end
    end

    wait (cycle >= total_cycles);
    traffic_on = 1'b0;
    event_burst = 1'b0;
    pressure = 0;
    defer_checks = 1'b0;
    drain_start = cycle;
    $display("cycle %0d: traffic stopped, draining %0d reads", cycle, reads.size());
    wait (reads.size() == 0 && expected.size() == 0 || cycle > drain_start + int'(DRAIN_LIMIT));
    repeat (10) @(posedge clk);
    if (reads.size() != 0 || expected.size() != 0) begin
      fail($sformatf(
           "drain stuck with %0d reads and %0d reports outstanding", reads.size(), expected.size()
           ));
    end

    $display("reads %0d, reports %0d (data %0d, poisoned %0d, end %0d, reset %0d, fence %0d)",
             n_issued, n_reports, n_data_reports, n_poison_reports, n_end, n_reset, n_fence);
    $display("writes %0d, cycles with two writes %0d, beats read back %0d, page-end reads %0d",
             n_writes, n_pairs, n_checks, n_page_end);
    $display("writes won on a filling queue %0d, on age %0d, pressure reads granted %0d",
             n_fill_wins, n_aged_wins, n_pressure_grants);
    $display("largest bank queue %0d, ignored issues %0d, interleaved events %0d, resets %0d",
             max_queue, n_ignored_issues, n_interleaved, n_resets);
    $display("events on the event port %0d, beside an item %0d, inside a completion %0d",
             n_side_events, n_two_items, n_two_inside);
    $display("largest report queue %0d, in the event burst %0d (bound %0d)", max_reports,
             max_burst_reports, REPORT_BOUND);
    $display("event burst: %0d items, %0d events", n_burst_items, n_burst_events);
    $display("two lanes: %0d cycles with lane 1 (%0d of them abort ends), %0d merged reports, %s",
             n_lane1, n_lane1_end, n_merged, $sformatf(
                                                 "%0d cycles held by one slot, %0d by two fences",
                                                 n_held_slot, n_held_fence));
    $display(
        "reads with a start beat %0d, host beats 0 and 1 in two blocks %0d (directed %0d of %0d)",
        n_placed, n_crossing, n_directed_crossing, directed_crossing);
    $display("latency with free banks: %0d reports, worst %0d cycles", n_latency, max_latency);
    $display("report queue low in %0d cycles, above the low level in %0d", n_low_cycles,
             n_busy_cycles);
    // Skip the goal in a hold run, whose events keep the queue above the low level by design
    if (!hold_mode && (n_low_cycles < 100 || n_busy_cycles < 100)) begin
      fail("report queue never crossed the low level both ways");
    end
    for (int i = 0; i < 16; i++) begin
      if (latency_hist[i] != 0) begin
        $display("  %0d cycles: %0d", i, latency_hist[i]);
      end
    end

    // The hold run must have filled the queue to the hold level, and every report checked in
    // order there, and still handled every event
    if (hold_mode) begin
      $display("hold run: %0d completions, %0d events taken, %0d sent, %0d cycles held",
               n_data_reports, n_hold_taken, n_hold_sent, n_hold_cycles);
      $display(
          "hold run: %0d pauses inside completions, rpt_hold high in %0d cycles, %0d reports %s",
          n_hold_gaps, n_hold_high, n_hold_reports, "checked while it was high");
      if (max_reports > int'(REPORT_DEPTH)) begin
        fail($sformatf("report queue reached %0d entries", max_reports));
      end
      if (n_hold_sent != n_hold_taken) begin
        fail($sformatf("%0d events taken, %0d sent", n_hold_taken, n_hold_sent));
      end
      if (n_data_reports < 20 || n_end < 100 || n_hold_gaps < 100) begin
        fail("hold run did not reach every case");
      end
      if (max_reports < int'(HOLD_ENTRIES) || n_hold_cycles < 100 || n_hold_high < 100
          || n_hold_reports < 100) begin
        fail("hold run never filled the report queue to the hold level");
      end
      if (n_hold_taken < total_cycles / 4) begin
        fail($sformatf("only %0d of %0d events taken", n_hold_taken, total_cycles));
      end
    end else if (n_data_reports < 1000 || n_poison_reports < 20 || n_end < 10 || n_reset < 10
        || n_fence < 10 || n_pairs < 100 || n_fill_wins < 50 || n_aged_wins < 5
        || n_page_end < 2 || n_ignored_issues < 10 || n_interleaved < 5 || n_resets < 1
        || n_latency < 100 || max_queue < int'(DEPTH) - 1 || n_two_items < 50
        || n_two_inside < 10 || n_burst_items < 2000 || n_burst_events < 400
        || n_lane1 < 100 || n_lane1_end < 10 || n_merged < 10 || n_held_slot < 10
        || n_held_fence < 2 || n_placed < 100 || n_crossing < 10 || directed_crossing < 1
        || n_directed_crossing != directed_crossing) begin
      fail("run did not reach every case");
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
