// Ends, resets and fences in the report queue under a completion in every cycle

module tb_writer_end;
  import gfr_pkg::*;
  import tb_writer_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = DB / LANE_BYTES;
  localparam int unsigned BEATS_PER_BLOCK = CFG.block_bytes / DB;
  localparam int unsigned BANK_ROWS = CFG.buf_bytes / DB / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);

  // Reads that take the completions, each on two blocks of its own, and slots of reads that get
  // none, as the checker's aborted and reissued reads. The formal build has 8 slots.
  localparam int unsigned READS = (CFG.tags >= 64) ? 8 : CFG.tags / 2;
  localparam int unsigned READ_BEATS = 4;
  localparam int unsigned FIRST_READ_SLOT = 0;
  localparam int unsigned FIRST_IDLE_SLOT = (CFG.tags >= 64) ? 32 : READS;
  localparam int unsigned IDLE_SLOTS = (CFG.tags >= 64) ? 16 : CFG.tags - READS;

  // Stimulus: a one-beat completion in every cycle, the next one of the same read in
  // SAME_READ_PERCENT of them, an event beside EVENT_PERCENT of them, and bank reads that hold a
  // bank for HOLD_MIN to HOLD_MIN + HOLD_SPAN cycles, starting in HOLD_PERCENT of the cycles
  localparam int unsigned RUN_CYCLES = 4000;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned SAME_READ_PERCENT = 35;
  localparam int unsigned EVENT_PERCENT = 50;
  localparam int unsigned HOLD_PERCENT = 3;
  localparam int unsigned HOLD_MIN = 3;
  localparam int unsigned HOLD_SPAN = 6;

  // Events that meet their slot: beside or right after a completion of the named read, and a
  // cycle without a completion in GAP_PERCENT of the cycles, so that events and fences also sit
  // next to one another in the queue. A gap brings a fence in GAP_FENCE_PERCENT of them.
  localparam int unsigned MEET_PERCENT = 40;
  localparam int unsigned GAP_PERCENT = 15;
  localparam int unsigned GAP_FENCE_PERCENT = 50;

  // Cycles from an item on the writer's input to the cycle in which its entry may leave, for an
  // item without writes
  localparam int unsigned EVENT_READY = 2;

  typedef enum int {
    MODE_BASE,
    MODE_APART,
    MODE_MEET
  } mode_e;

  typedef enum int {
    EV_NONE,
    EV_END,
    EV_RESET,
    EV_FENCE
  } event_e;

  class entry_c;
    logic [1:0] kind;
    int         slot;
    int         func;
    int         bytes;
    bit         poisoned;
    int         err;
    int         item_cycle;
    int         ready;
    int         index;
  endclass

  // Design signals
  logic                                             clk;
  logic                                             rst_n;
  logic                                             issue_valid;
  gfr_issue_t                                       issue;
  logic                                             cw_valid;
  gfr_cw_t                                          cw;
  logic         [ DATA_BITS-1:0]                    cw_data;
  logic                                             cwe_valid;
  gfr_cw_t                                          cwe;
  logic         [           1:0]                    bwr_valid;
  gfr_bank_wr_t [           1:0]                    bwr;
  logic         [           1:0][    DATA_BITS-1:0] bwr_data;
  logic         [     BANKS-1:0]                    bwr_done;
  logic         [           1:0]                    bwr_next_valid;
  logic         [           1:0][$clog2(BANKS)-1:0] bwr_next_bank;
  logic         [           1:0]                    rpt_valid;
  gfr_sb_rpt_t  [           1:0]                    rpt;
  logic                                             fence_done_valid;
  logic         [MAX_FUNC_W-1:0]                    fence_done_func;
  logic                                             rpt_hold;
  logic                                             rpt_low;
  logic         [     BANKS-1:0]                    brd_valid;
  logic         [     BANKS-1:0][  BANK_ADDR_W-1:0] brd_addr;
  logic         [     BANKS-1:0]                    brd_gnt;
  logic         [     BANKS-1:0]                    brd_rvalid;
  logic         [     BANKS-1:0][    DATA_BITS-1:0] brd_data;
  logic         [     BANKS-1:0][        LANES-1:0] brd_poison;

  // Stimulus of one run, by cycle
  int                                               stim_read        [];
  int                                               stim_beat        [];
  bit                                               stim_poison      [];
  event_e                                           stim_event       [];
  int                                               stim_slot        [];
  int                                               stim_func        [];
  bit                                               stim_hold        []      [BANKS];

  // Model of the report queue
  mode_e                                            mode;
  bit                                               holds_on;
  int                                               cycle;
  int                                               errors;
  bit                                               running;
  entry_c                                           expected         [$    ];
  entry_c                                           write_wait       [$    ];
  entry_c                                           write_owner      [BANKS] [    $];
  entry_c                                           slot_order       [int]   [    $];
  int                                               fence_order      [int]   [    $];
  int                                               next_index;
  int                                               cpl_report_at    [$    ];
  int                                               cpl_count;

  // Figures of a run
  int                                               n_reports;
  int                                               n_two;
  int                                               n_merged;
  int                                               n_held_slot;
  int                                               n_held_fence;
  int                                               n_ends;
  int                                               n_resets;
  int                                               n_fences;
  int                                               n_lane1_events;
  int                                               max_backlog;
  int                                               max_latency;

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
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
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
      $display("ERROR mode %s cycle %0d: %s", mode.name(), cycle, what);
    end
  endfunction

  function automatic int pct();
    return int'($urandom_range(99, 0));
  endfunction

  // Build one stimulus, the same for every mode but for its events
  function automatic void make_stimulus(input int unsigned seed);
    int last_read;
    int hold_left [BANKS];
    void'($urandom(seed));
    stim_read   = new[RUN_CYCLES];
    stim_beat   = new[RUN_CYCLES];
    stim_poison = new[RUN_CYCLES];
    stim_event  = new[RUN_CYCLES];
    stim_slot   = new[RUN_CYCLES];
    stim_func   = new[RUN_CYCLES];
    stim_hold   = new[RUN_CYCLES];
    last_read   = 0;
    foreach (hold_left[b]) hold_left[b] = 0;
    for (int c = 0; c < RUN_CYCLES; c++) begin
      stim_read[c] = (pct() < SAME_READ_PERCENT) ? last_read : int'($urandom_range(READS - 1, 0));
      last_read = stim_read[c];
      stim_beat[c] = int'($urandom_range(READ_BEATS - 1, 0));
      stim_poison[c] = pct() < 10;
      stim_event[c] = EV_NONE;
      if (pct() < EVENT_PERCENT) begin
        stim_event[c] = event_e'($urandom_range(EV_FENCE, EV_END));
      end
      stim_slot[c] = FIRST_IDLE_SLOT + int'($urandom_range(IDLE_SLOTS - 1, 0));
      stim_func[c] = int'($urandom_range(CFG.funcs - 1, 0));
      for (int b = 0; b < BANKS; b++) begin
        if (hold_left[b] == 0 && pct() < HOLD_PERCENT) begin
          hold_left[b] = HOLD_MIN + int'($urandom_range(HOLD_SPAN, 0));
        end
        stim_hold[c][b] = hold_left[b] > 0;
        if (hold_left[b] > 0) begin
          hold_left[b]--;
        end
      end
    end
  endfunction

  // Drive cycle c of the stimulus in the given mode
  function automatic void drive(input int c);
    gfr_cw_t item;
    entry_c e;
    bit completion;
    issue_valid <= 1'b0;
    cw_valid    <= 1'b0;
    cwe_valid   <= 1'b0;
    brd_valid   <= '0;
    if (c < 0 || c >= int'(RUN_CYCLES)) begin
      return;
    end

    // Completion of one beat
    completion = !(mode == MODE_MEET && pct() < GAP_PERCENT);
    if (completion) begin
      item = '0;
      item.kind = CW_DATA;
      item.slot = MAX_SLOT_W'(FIRST_READ_SLOT + stim_read[c]);
      item.func = MAX_FUNC_W'(stim_read[c] % CFG.funcs);
      item.host_off = READ_LEN_W'(stim_beat[c] * DB);
      item.bytes = READ_LEN_W'(DB);
      item.first = 1'b1;
      item.last = 1'b1;
      item.poisoned = stim_poison[c];
      cw_valid <= 1'b1;
      cw <= item;
      cw_data <= {(DATA_BITS / 32) {$urandom}};
      e = new;
      e.kind = RPT_BYTES;
      e.slot = int'(item.slot);
      e.func = int'(item.func);
      e.bytes = DB;
      e.poisoned = item.poisoned;
      e.err = 0;
      e.item_cycle = cycle;
      e.ready = -1;
      e.index = cpl_count++;
      push_expected(e);
      write_wait.push_back(e);
    end

    // Event beside it, on a slot that gets no completions, or in the meeting mode often on the
    // slot of this or the last completion
    if (mode == MODE_MEET && !completion && pct() < GAP_FENCE_PERCENT) begin
      stim_event[c] = EV_FENCE;
    end
    if (mode != MODE_BASE && stim_event[c] != EV_NONE) begin
      item = '0;
      item.slot = MAX_SLOT_W'(stim_slot[c]);
      item.func = MAX_FUNC_W'(stim_func[c]);
      if (mode == MODE_MEET && stim_event[c] != EV_FENCE && pct() < MEET_PERCENT) begin
        item.slot = MAX_SLOT_W'(FIRST_READ_SLOT + stim_read[(pct()<50||c==0)?c : c-1]);
      end
      e = new;
      e.slot = int'(item.slot);
      e.func = int'(item.func);
      e.bytes = 0;
      e.poisoned = 1'b0;
      e.err = 0;
      e.item_cycle = cycle;
      e.ready = cycle + 1 + int'(EVENT_READY);
      e.index = -1;
      case (stim_event[c])
        EV_END: begin
          item.kind = CW_END;
          item.first = 1'b1;
          item.last = 1'b1;
          item.err = ERR_ABORT;
          e.kind = RPT_END;
          e.err = int'(ERR_ABORT);
        end
        EV_RESET: begin
          item.kind = CW_RESET;
          e.kind = RPT_RESET;
        end
        default: begin
          item.kind = CW_FENCE;
          item.slot = '0;
          e.kind = RPT_FENCE;
          e.slot = 0;
        end
      endcase
      cwe_valid <= 1'b1;
      cwe <= item;
      push_expected(e);
    end

    // Bank reads that hold writes
    for (int b = 0; b < BANKS; b++) begin
      if (holds_on && stim_hold[c][b]) begin
        brd_valid[b] <= 1'b1;
        brd_addr[b]  <= BANK_ADDR_W'(BANK_ROWS - 1);
      end
    end
  endfunction

  function automatic void push_expected(input entry_c e);
    expected.push_back(e);
    if (e.kind == RPT_FENCE) begin
      fence_order[e.func].push_back(1);
    end else begin
      slot_order[e.slot].push_back(e);
    end
  endfunction

  // Give each completion the done of its write, which makes it ready in that cycle
  function automatic void follow_writes();
    if (bwr_valid[1]) begin
      fail("spill write from a one-beat completion at a beat start");
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bwr_done[b]) begin
        if (write_owner[b].size() == 0) begin
          fail($sformatf("done of bank %0d without a write", b));
        end else begin
          entry_c e;
          e = write_owner[b].pop_front();
          e.ready = cycle;
        end
      end
    end
    if (bwr_valid[0]) begin
      if (write_wait.size() == 0) begin
        fail("write without a completion");
      end else begin
        write_owner[int'(bwr[0].addr)%BANKS].push_back(write_wait.pop_front());
      end
    end
  endfunction

  // Check one report against the order of its slot, merged with the next when it holds two
  function automatic void check_slot_order(input gfr_sb_rpt_t report, input bit merged);
    entry_c e;
    if (report.kind == RPT_FENCE) begin
      if (fence_order[int'(report.func)].size() == 0) begin
        fail($sformatf("fence of function %0d with none sent", report.func));
      end else begin
        void'(fence_order[int'(report.func)].pop_front());
      end
      return;
    end
    for (int k = 0; k < (merged ? 2 : 1); k++) begin
      if (slot_order[int'(report.slot)].size() == 0) begin
        fail($sformatf("report of slot %0d with none sent", report.slot));
        return;
      end
      e = slot_order[int'(report.slot)].pop_front();
      if (e.kind != report.kind) begin
        fail($sformatf(
             "slot %0d reported kind %0d, next in its order is kind %0d",
             report.slot,
             report.kind,
             e.kind
             ));
      end
    end
  endfunction

  // Check the two lanes of this cycle against the release rule, decided in the last cycle
  function automatic void check_reports();
    bit head_ready;
    bit second_ready;
    bit merged;
    bit merge_due;
    bit held_slot;
    bit held_fence;
    int due;
    int seen;
    int bytes;
    bit poisoned;
    entry_c parts[$];
    head_ready   = expected.size() > 0 && expected[0].ready >= 0 && expected[0].ready < cycle;
    second_ready = expected.size() > 1 && expected[1].ready >= 0 && expected[1].ready < cycle;
    release_due(expected.size() > 0, head_ready, (expected.size() > 0) ? expected[0].kind : '0,
                (expected.size() > 0) ? expected[0].slot : -1, expected.size() > 1, second_ready,
                (expected.size() > 1) ? expected[1].kind : '0,
                (expected.size() > 1) ? expected[1].slot : -1, due, merge_due, held_slot,
                held_fence);
    merged = rpt_valid[0] && rpt[0].kind == RPT_BYTES && int'(rpt[0].bytes) == 2 * DB;
    seen   = int'(rpt_valid[0]) + int'(merged) + int'(rpt_valid[1]);
    if (seen != due || merged != merge_due) begin
      fail($sformatf(
           "%0d entries left, merged %0d, the rule lets %0d leave, merged %0d",
           seen,
           merged,
           due,
           merge_due
           ));
    end
    n_held_slot += int'(due == 1 && held_slot);
    n_held_fence += int'(due == 1 && held_fence);
    if (expected.size() > max_backlog) begin
      max_backlog = expected.size();
    end

    // Pairing rules of the two lanes
    if (rpt_valid[1]) begin
      n_two++;
      if (!rpt_valid[0]) begin
        fail("lane 1 report without lane 0");
      end
      if (rpt[0].kind != RPT_FENCE && rpt[1].kind != RPT_FENCE && rpt[0].slot == rpt[1].slot) begin
        fail($sformatf("both lanes report slot %0d", rpt[0].slot));
      end
      if (rpt[0].kind == RPT_FENCE && rpt[1].kind == RPT_FENCE) begin
        fail("two fences in one cycle");
      end
      if (rpt[1].kind != RPT_BYTES) begin
        n_lane1_events++;
      end
    end
    if (fence_done_valid != ((rpt_valid[0] && rpt[0].kind == RPT_FENCE)
                             || (rpt_valid[1] && rpt[1].kind == RPT_FENCE))) begin
      fail("fence done without its fence report, or a fence report without it");
    end

    // Each lane against the oldest entries, and against the order of its slot
    for (int lane = 0; lane < 2; lane++) begin
      if (!rpt_valid[lane]) begin
        continue;
      end
      parts.delete();
      for (int k = 0; k < ((lane == 0 && merged) ? 2 : 1); k++) begin
        if (expected.size() == 0) begin
          fail($sformatf("lane %0d report with none expected", lane));
          return;
        end
        parts.push_back(expected.pop_front());
      end
      bytes = 0;
      poisoned = 1'b0;
      foreach (parts[i]) begin
        bytes += parts[i].bytes;
        poisoned |= parts[i].poisoned;
        if (parts[i].kind == RPT_BYTES) begin
          cpl_report_at[parts[i].index] = cycle;
          if (cycle - 1 - parts[i].item_cycle > max_latency) begin
            max_latency = cycle - 1 - parts[i].item_cycle;
          end
        end
      end
      if (rpt[lane].kind != parts[0].kind || int'(rpt[lane].slot) != parts[0].slot
          || int'(rpt[lane].func) != parts[0].func || int'(rpt[lane].bytes) != bytes
          || rpt[lane].poisoned != poisoned || int'(rpt[lane].err) != parts[0].err
          || (parts.size() > 1 && (parts[1].kind != RPT_BYTES || parts[1].slot != parts[0].slot)))
          begin
        fail($sformatf(
             "lane %0d report kind %0d slot %0d bytes %0d, expected kind %0d slot %0d %s",
             lane,
             rpt[lane].kind,
             rpt[lane].slot,
             rpt[lane].bytes,
             parts[0].kind,
             parts[0].slot,
             $sformatf(
                 "bytes %0d", bytes
             )
             ));
      end
      check_slot_order(rpt[lane], lane == 0 && merged);
      n_reports++;
      n_merged += int'(parts.size() > 1);
      case (parts[0].kind)
        RPT_END:   n_ends++;
        RPT_RESET: n_resets++;
        RPT_FENCE: n_fences++;
        default:   ;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && running) begin
      cycle++;
      check_reports();
      follow_writes();
      drive(cycle);
    end
  end

  // Issue every read once, on blocks of its own, then run the stimulus in one mode
  task automatic run(input mode_e run_mode, input bit holds);
    gfr_issue_t item;
    mode = run_mode;
    holds_on = holds;
    rst_n = 1'b0;
    running = 1'b0;
    issue_valid = 1'b0;
    cw_valid = 1'b0;
    cwe_valid = 1'b0;
    brd_valid = '0;
    brd_addr = '0;
    cycle = -1;
    expected.delete();
    write_wait.delete();
    slot_order.delete();
    fence_order.delete();
    for (int b = 0; b < BANKS; b++) begin
      write_owner[b].delete();
    end
    cpl_count = 0;
    cpl_report_at.delete();
    for (int i = 0; i < RUN_CYCLES; i++) begin
      cpl_report_at.push_back(-1);
    end
    n_reports = 0;
    n_two = 0;
    n_merged = 0;
    n_held_slot = 0;
    n_held_fence = 0;
    n_ends = 0;
    n_resets = 0;
    n_fences = 0;
    n_lane1_events = 0;
    max_backlog = 0;
    max_latency = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int r = 0; r < int'(READS); r++) begin
      item = '0;
      item.slot = MAX_SLOT_W'(FIRST_READ_SLOT + r);
      item.tag = MAX_TAG_IDX_W'(FIRST_READ_SLOT + r);
      item.func = MAX_FUNC_W'(r % CFG.funcs);
      item.length = READ_LEN_W'(READ_BEATS * DB);
      item.host_beats = HOST_BEATS_W'(READ_BEATS);
      item.nblocks = READ_BLOCKS_W'((READ_BEATS + BEATS_PER_BLOCK - 1) / BEATS_PER_BLOCK);
      for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
        item.row[i] = MAX_BLOCK_W'(2 * r + i % 2);
      end
      issue_valid = 1'b1;
      issue = item;
      @(posedge clk);
      #1;
    end
    issue_valid = 1'b0;
    repeat (2) @(posedge clk);
    running = 1'b1;
    repeat (RUN_CYCLES + SETTLE_CYCLES) @(posedge clk);
    #1;
    running = 1'b0;
    if (expected.size() != 0) begin
      fail($sformatf("%0d reports never left", expected.size()));
    end
    $display("%s, bank reads %0d: %0d reports, %0d cycles with two, %0d merged, %s", mode.name(),
             holds, n_reports, n_two, n_merged, $sformatf("%0d ends, %0d resets, %0d fences",
                                                          n_ends, n_resets, n_fences));
    $display("%s, bank reads %0d: lane 1 events %0d, held by one slot %0d, by two fences %0d, %s",
             mode.name(), holds, n_lane1_events, n_held_slot, n_held_fence,
             $sformatf("largest backlog %0d, longest completion report %0d cycles", max_backlog,
                       max_latency));
  endtask

  initial begin
    string test_name;
    int base_at[$];
    int moved;
    test_name = "tb_writer_end";
    void'($value$plusargs("test=%s", test_name));
    errors  = 0;
    running = 1'b0;
    $display("tb_writer_end: build %0d, %0d-byte bus, %0d banks, %0d cycles a run", BUILD, DB,
             BANKS, RUN_CYCLES);
    make_stimulus(1);

    // Completions alone, then with an event of another slot beside many of them, with the banks
    // free. The events leave on lane 1 and move no completion report.
    run(MODE_BASE, 1'b0);
    base_at = cpl_report_at;
    run(MODE_APART, 1'b0);
    moved = 0;
    foreach (base_at[i]) begin
      if (cpl_report_at[i] != base_at[i]) begin
        moved++;
        if (moved <= 5) begin
          fail($sformatf(
               "completion %0d reported in cycle %0d, alone in cycle %0d",
               i,
               cpl_report_at[i],
               base_at[i]
               ));
        end
      end
    end
    $display("APART, bank reads 0: %0d completion reports moved by the events", moved);
    if (n_ends < 200 || n_resets < 200 || n_fences < 200 || n_lane1_events < 500) begin
      fail("events beside the completions did not reach every kind");
    end

    // Bank reads that hold writes, so that reports back up and leave two a cycle
    run(MODE_BASE, 1'b1);
    if (n_merged < 50 || n_two < 50 || max_backlog < 6) begin
      fail("completions alone did not merge, pair or back up");
    end
    run(MODE_APART, 1'b1);
    if (n_merged < 50 || n_lane1_events < 500 || max_backlog < 8) begin
      fail("events under held writes did not merge, pair or back up");
    end

    // Events on the slots of the completions, and cycles without one
    run(MODE_MEET, 1'b1);
    if (n_held_slot < 50 || n_held_fence < 5 || n_merged < 20) begin
      fail("meeting events did not hold pairs by slot and by fence");
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
