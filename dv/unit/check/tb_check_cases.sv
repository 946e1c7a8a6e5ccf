// Completion checker directed cases of reset, abort and late completions

module tb_check_cases;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DATA_BITS = CFG.data_bytes * 8;
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;

  // One-beat reads in every build
  localparam int unsigned READ_BYTES = 32;

  // Reads of several completions for the late cases
  localparam int unsigned LATE_BYTES = 128;
  localparam int unsigned LATE_SPLIT = 64;
  localparam int unsigned SPAN_ADDR_LO = 32;
  localparam int unsigned SPAN_BYTES = 160;
  localparam int unsigned MALFORMED_KINDS = 5;

  // Case shapes
  localparam int unsigned RESET_TAGS = 8;
  localparam int unsigned ABORT_TAGS = 6;
  localparam int unsigned HOLD_CYCLES = 60;
  localparam int unsigned CANCEL_DOOMED = (TAGS >= 512) ? 40 : 8;
  localparam int unsigned SETTLE_CYCLES = 80;

  // Flood case: aborted reads in one pick group, a ring of one-beat reads whose completions fill
  // the port in every cycle, reads of a function reset during the sweep, and the writer's fixed
  // delay from a completion's last beat to its report
  localparam int unsigned FLOOD_ABORTED = 8;
  localparam int unsigned FLOOD_RING = 16;
  localparam int unsigned FLOOD_RESET_TAGS = 4;
  localparam int unsigned FLOOD_CYCLES = 200;
  localparam int unsigned WRITE_DELAY = 4;

  // Ends of an aborted stream come at least this often while completions fill the port
  localparam int unsigned SWEEP_SPACING = 9;

  // Stale event tag case: offsets of the second function's reset event
  localparam int unsigned STALE_OFFSETS = 14;

  // Functions and streams of the cases, stream s belongs to function s mod FUNCS
  localparam int unsigned FUNC_RESET = 0;
  localparam int unsigned FUNC_ABORT = 1;
  localparam int unsigned FUNC_CANCEL = 2;
  localparam int unsigned FUNC_RACE = 3;
  localparam int unsigned FUNC_LATE = 1;

  typedef struct {
    int      cycle;
    gfr_cw_t item;
  } item_rec_t;

  typedef struct {
    int cycle;
    int tag;
    int func;
  } quar_rec_t;

  typedef struct {
    int cycle;
    int tag;
  } tag_rec_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic all_init_done = 1'b0;
  always #5 clk = ~clk;

  // Checker ports
  logic                                init_done;
  logic                                cpl_valid;
  logic                                cpl_ready;
  gfr_cpl_hdr_t                        cpl_hdr;
  logic            [    DATA_BITS-1:0] cpl_data;
  logic                                cpl_last;
  gfr_func_cfg_t   [        FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [      STREAMS-1:0] stream_cfg;
  logic                                issue_valid;
  gfr_issue_t                          issue;
  logic                                tag_release_valid;
  logic            [MAX_TAG_IDX_W-1:0] tag_release_tag;
  logic                                tmo_valid;
  logic                                tmo_ready;
  gfr_tmo_evt_t                        tmo;
  logic                                reset_evt_valid;
  logic            [   MAX_FUNC_W-1:0] reset_evt_func;
  logic                                cw_valid;
  gfr_cw_t                             cw;
  logic            [    DATA_BITS-1:0] cw_data;
  logic                                cwe_valid;
  gfr_cw_t                             cwe;
  logic                                early_valid;
  gfr_early_t                          early;
  logic                                arm_valid;
  gfr_arm_t                            arm;
  logic                                reissue_valid;
  gfr_reissue_t                        reissue;
  logic                                quar_valid;
  logic            [MAX_TAG_IDX_W-1:0] quar_tag;
  logic            [   MAX_FUNC_W-1:0] quar_func;
  logic                                quar_end_valid;
  logic            [MAX_TAG_IDX_W-1:0] quar_end_tag;
  logic                                abort_valid;
  logic            [ MAX_STREAM_W-1:0] abort_stream;
  gfr_evt_t                            evt;
  gfr_evt_func_t                       evt_func;
  logic                                cap_valid;
  gfr_capture_t                        cap;
  logic                                ri_cancel_valid;
  gfr_reissue_t                        ri_cancel;
  logic                                rpt_hold;
  logic                                rpt_low;
  logic            [      STREAMS-1:0] stream_halted;
  logic                                func_free_valid;
  logic            [   MAX_FUNC_W-1:0] func_free_func;
  logic            [        FUNCS-1:0] sweep_busy;

  gfr_cpl_check #(
      .CFG      (CFG),
      .cpl_hdr_t(gfr_cpl_hdr_t)
  ) u_cpl_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .all_init_done    (all_init_done),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_data         (cpl_data),
      .cpl_last         (cpl_last),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .tmo_valid        (tmo_valid),
      .tmo_ready        (tmo_ready),
      .tmo              (tmo),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .cw_valid         (cw_valid),
      .cw               (cw),
      .cw_data          (cw_data),
      .cwe_valid        (cwe_valid),
      .cwe              (cwe),
      .early_valid      (early_valid),
      .early            (early),
      .arm_valid        (arm_valid),
      .arm              (arm),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_func        (quar_func),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .abort_valid      (abort_valid),
      .abort_stream     (abort_stream),
      .evt              (evt),
      .evt_func         (evt_func),
      .cap_valid        (cap_valid),
      .cap              (cap),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .rpt_hold         (rpt_hold),
      .rpt_low          (rpt_low),
      .stream_halted    (stream_halted),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .sweep_busy       (sweep_busy)
  );

  string                 test_name;
  int                    cycle;
  int                    errors;
  int                    checks;

  // Outputs seen, with the cycle they were valid in
  item_rec_t             event_items     [    $];
  quar_rec_t             quars           [    $];
  tag_rec_t              earlies         [    $];
  tag_rec_t              reissues        [    $];
  tag_rec_t              qends           [    $];
  int                    late_count;
  int                    accepted_count;
  int                    tmo_taken_cycle;
  int                    busy_fall       [FUNCS];
  logic      [FUNCS-1:0] busy_prev;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------------------------

  // Record the outputs and the timer handshake at each edge, and drop a taken timer event
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cwe_valid) begin
        event_items.push_back('{cycle: cycle, item: cwe});
      end
      if (quar_valid) begin
        quars.push_back('{cycle: cycle, tag: int'(quar_tag), func: int'(quar_func)});
      end
      if (early_valid) begin
        earlies.push_back('{cycle: cycle, tag: int'(early.tag)});
      end
      if (reissue_valid) begin
        reissues.push_back('{cycle: cycle, tag: int'(reissue.slot)});
      end
      if (quar_end_valid) begin
        qends.push_back('{cycle: cycle, tag: int'(quar_end_tag)});
      end
      if (evt.cpl_late) begin
        late_count <= late_count + 1;
      end
      if (evt.cpl_accepted) begin
        accepted_count <= accepted_count + 1;
      end
      if (tmo_valid && tmo_ready) begin
        tmo_valid       <= 1'b0;
        tmo_taken_cycle <= cycle;
      end
      for (int f = 0; f < FUNCS; f++) begin
        if (busy_prev[f] && !sweep_busy[f]) begin
          busy_fall[f] <= cycle;
        end
      end
      busy_prev <= sweep_busy;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Report queue of the writer
  // ---------------------------------------------------------------------------------------------

  // Queue each writer item as the writer does: a completion's report at its first beat, closed
  // at its last and ready a fixed delay later, and an event's report behind the completion item
  // of its cycle, ready a cycle later. The head leaves when ready, and the entry behind it leaves
  // with it when ready, unless both name one slot (two completions of one read leave as one
  // report) or both are fences. A completion's report that leaves later than it is ready has
  // waited for an event.
  typedef struct {
    logic [1:0] kind;
    int         slot;
    bit         closed;
    bit         finishing;
    int         ready;
  } report_rec_t;

  bit          report_model_on;
  report_rec_t report_q        [$];
  int          report_open;
  int          reports_done;
  int          reports_late;
  int          finishing_done;
  int          finishing_late;
  int          reports_paired;

  function automatic void report_left(input report_rec_t entry);
    if (report_open >= 0) begin
      report_open--;
    end
    if (entry.kind == CW_DATA) begin
      reports_done++;
      finishing_done += int'(entry.finishing);
      if (entry.ready < cycle) begin
        reports_late++;
        finishing_late += int'(entry.finishing);
        $display("[%0d] completion report %0d cycles late behind an event", cycle,
                 cycle - entry.ready);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && report_model_on) begin
      report_rec_t entry;
      if (cw_valid) begin
        if (cw.kind == CW_DATA && !cw.first) begin
          if (cw.last && report_open >= 0) begin
            report_q[report_open].closed = 1'b1;
            report_q[report_open].ready = cycle + WRITE_DELAY;
            report_open = -1;
          end
        end else begin
          entry = '{
              kind: cw.kind,
              slot: int'(cw.slot),
              closed: cw.last,
              finishing: early_valid,
              ready: cycle + WRITE_DELAY
          };
          report_q.push_back(entry);
          report_open = cw.last ? -1 : report_q.size() - 1;
        end
      end
      if (cwe_valid) begin
        entry = '{
            kind: cwe.kind,
            slot: int'(cwe.slot),
            closed: 1'b1,
            finishing: 1'b0,
            ready: cycle + 1
        };
        report_q.push_back(entry);
      end

      // Release the head, and the entry behind it
      if (report_q.size() > 0 && report_q[0].closed && report_q[0].ready <= cycle) begin
        entry = report_q.pop_front();
        report_left(entry);
        if (report_q.size() > 0 && report_q[0].closed && report_q[0].ready <= cycle
            && !(entry.kind == CW_FENCE && report_q[0].kind == CW_FENCE)
            && (entry.kind == CW_FENCE || report_q[0].kind == CW_FENCE
                || entry.slot != report_q[0].slot
                || (entry.kind == CW_DATA && report_q[0].kind == CW_DATA))) begin
          report_left(report_q.pop_front());
          reports_paired++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  task automatic idle_inputs();
    cpl_valid         = 1'b0;
    cpl_hdr           = '0;
    cpl_data          = '0;
    cpl_last          = 1'b0;
    issue_valid       = 1'b0;
    issue             = '0;
    tag_release_valid = 1'b0;
    tag_release_tag   = '0;
    reset_evt_valid   = 1'b0;
    reset_evt_func    = '0;
    ri_cancel_valid   = 1'b0;
    ri_cancel         = '0;
    func_free_valid   = 1'b0;
    func_free_func    = '0;
  endtask

  // Move to the next cycle, with every pulse input cleared
  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic run(input int count);
    repeat (count) step();
  endtask

  function automatic int stream_of(input int func, input int index);
    return func + FUNCS * index;
  endfunction

  // Issue a read whose slot index equals its tag
  task automatic issue_read_at(input int tag, input int func, input int stream, input int addr_lo,
                               input int length);
    issue_valid      = 1'b1;
    issue            = '0;
    issue.has_tag    = 1'b1;
    issue.tag        = MAX_TAG_IDX_W'(tag);
    issue.slot       = MAX_SLOT_W'(tag);
    issue.func       = MAX_FUNC_W'(func);
    issue.stream     = MAX_STREAM_W'(stream);
    issue.addr_lo    = PAGE_BITS'(addr_lo);
    issue.length     = READ_LEN_W'(length);
    issue.host_beats = '0;
    issue.timeout_us = TIMEOUT_W'(1000);
    issue.desc_first = 1'b1;
    issue.desc_last  = 1'b1;
    step();
  endtask

  task automatic issue_read(input int tag, input int func, input int stream);
    issue_read_at(tag, func, stream, 0, READ_BYTES);
  endtask

  // Header of the completion that carries bytes start to stop of a read, cut as a completer does
  function automatic gfr_cpl_hdr_t read_header(input int tag, input int func, input int addr_lo,
                                               input int length, input int start, input int stop);
    gfr_cpl_hdr_t hdr;
    int           last;
    int           dwords;
    last = addr_lo + length;
    if (stop == last) begin
      dwords = (start % 4 + (last - start) + 3) / 4;
    end else begin
      dwords = (stop - (start / 4) * 4) / 4;
    end
    hdr            = '0;
    hdr.tag        = WIRE_TAG_W'(TAG_BASE + tag);
    hdr.req_id     = func_cfg[func].req_id;
    hdr.status     = CPL_SC;
    hdr.byte_count = BYTE_COUNT_W'(last - start);
    hdr.lower_addr = LOWER_ADDR_W'(start % 128);
    hdr.length_dw  = LEN_DW_W'(dwords);
    return hdr;
  endfunction

  // Send a whole completion, holding each beat until the checker takes it
  task automatic send_completion(input gfr_cpl_hdr_t hdr);
    int beats;
    int guard;
    beats = (int'(hdr.length_dw) * 4 + CFG.data_bytes - 1) / CFG.data_bytes;
    if (beats == 0) begin
      beats = 1;
    end
    for (int b = 0; b < beats; b++) begin
      cpl_valid = 1'b1;
      cpl_hdr   = hdr;
      cpl_data  = {(DATA_BITS / 32) {$urandom()}};
      cpl_last  = (b == beats - 1);
      #1;
      guard = 0;
      while (!cpl_ready && guard < 1000) begin
        @(posedge clk);
        #1;
        guard++;
      end
      check(cpl_ready, "completion port never ready");
      step();
    end
  endtask

  // Drive the only completion of a read in this cycle, without moving on
  task automatic drive_completion(input int tag, input int func);
    cpl_valid          = 1'b1;
    cpl_last           = 1'b1;
    cpl_hdr            = '0;
    cpl_hdr.tag        = WIRE_TAG_W'(TAG_BASE + tag);
    cpl_hdr.req_id     = func_cfg[func].req_id;
    cpl_hdr.status     = CPL_SC;
    cpl_hdr.byte_count = BYTE_COUNT_W'(READ_BYTES);
    cpl_hdr.lower_addr = '0;
    cpl_hdr.length_dw  = LEN_DW_W'(READ_BYTES / 4);
    cpl_data           = {(DATA_BITS / 32) {$urandom()}};
  endtask

  // Show an expiry of an active tag until the checker takes it
  task automatic present_expiry(input int tag);
    tmo_valid = 1'b1;
    tmo.kind  = TMO_EXPIRE;
    tmo.tag   = MAX_TAG_IDX_W'(tag);
  endtask

  task automatic wait_expiry_taken();
    int guard;
    guard = 0;
    while (tmo_valid && guard < 1000) begin
      step();
      guard++;
    end
    check(!tmo_valid, "expiry never taken");
  endtask

  task automatic free_func(input int func);
    int guard;
    guard = 0;
    while (sweep_busy[func] && guard < 1000) begin
      step();
      guard++;
    end
    check(!sweep_busy[func], $sformatf("sweep of function %0d never ends", func));
    func_free_valid = 1'b1;
    func_free_func  = MAX_FUNC_W'(func);
    step();
  endtask

  // Let the checker see the halt input fall, so that it forgets its own halt of the stream
  task automatic clear_halt(input int stream);
    stream_halted[stream] = 1'b1;
    step();
    stream_halted[stream] = 1'b0;
    step();
  endtask

  function automatic int quar_count(input int tag, input int from);
    int n;
    n = 0;
    foreach (quars[i]) begin
      if (quars[i].tag == tag && quars[i].cycle >= from) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int quar_cycle(input int tag, input int from);
    foreach (quars[i]) begin
      if (quars[i].tag == tag && quars[i].cycle >= from) begin
        return quars[i].cycle;
      end
    end
    return -1;
  endfunction

  function automatic int qend_count(input int tag, input int from);
    int n;
    n = 0;
    foreach (qends[i]) begin
      if (qends[i].tag == tag && qends[i].cycle >= from) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int end_count(input int slot, input int from);
    int n;
    n = 0;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= from && event_items[i].item.kind == CW_END &&
          int'(event_items[i].item.slot) == slot) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int end_cycle(input int slot, input int from);
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= from && event_items[i].item.kind == CW_END &&
          int'(event_items[i].item.slot) == slot) begin
        return event_items[i].cycle;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------

  // A function reset swept while another function's abort keeps the report queue held. The
  // reset-doomed tags make no writer item and must be quarantined under the hold, the
  // abort-doomed ones must wait for the hold to drop.
  task automatic case_reset_sweep_under_hold();
    int stream_reset;
    int stream_abort;
    int start;
    int hold_start;
    int hold_end;
    int last_quar;
    int first_tag;
    $display("[%0d] case: reset sweep while the report queue is held", cycle);
    stream_reset = stream_of(FUNC_RESET, 0);
    stream_abort = stream_of(FUNC_ABORT, 0);
    start = cycle;
    first_tag = 0;
    for (int i = 0; i < RESET_TAGS; i++) begin
      issue_read(first_tag + i, FUNC_RESET, stream_reset);
    end
    for (int i = 0; i < ABORT_TAGS; i++) begin
      issue_read(first_tag + RESET_TAGS + i, FUNC_ABORT, stream_abort);
    end
    run(4);

    // Reset one function and abort the other's stream, then hold the queue
    reset_evt_valid = 1'b1;
    reset_evt_func  = MAX_FUNC_W'(FUNC_RESET);
    present_expiry(first_tag + RESET_TAGS);
    wait_expiry_taken();
    run(1);
    rpt_hold   = 1'b1;
    hold_start = cycle;
    run(HOLD_CYCLES);
    rpt_hold = 1'b0;
    hold_end = cycle;
    $display("[%0d] report queue held from cycle %0d", cycle, hold_start);
    run(SETTLE_CYCLES);

    // Every reset-doomed tag is quarantined under the hold, once
    last_quar = -1;
    for (int i = 0; i < RESET_TAGS; i++) begin
      int at;
      at = quar_cycle(first_tag + i, start);
      check(quar_count(first_tag + i, start) == 1, $sformatf(
            "reset-doomed tag %0d quarantined %0d times",
            first_tag + i,
            quar_count(
                first_tag + i, start
            )
            ));
      check(at >= 0 && at < hold_end, $sformatf(
            "reset-doomed tag %0d quarantined in cycle %0d, the hold ended in %0d",
            first_tag + i,
            at,
            hold_end
            ));
      if (at > last_quar) begin
        last_quar = at;
      end
      check(end_count(first_tag + i, start) == 0, $sformatf(
            "reset-doomed tag %0d ended with an item", first_tag + i));
    end

    // The sweep busy flag falls only after the last quarantine has left
    check(busy_fall[FUNC_RESET] > last_quar, $sformatf(
          "sweep busy fell in cycle %0d, last quarantine in %0d", busy_fall[FUNC_RESET], last_quar
          ));
    check(busy_fall[FUNC_RESET] < hold_end, "sweep busy still high at the end of the hold");
    $display("[%0d] last reset quarantine in cycle %0d, sweep busy low from cycle %0d", cycle,
             last_quar, busy_fall[FUNC_RESET]);

    // Nothing reaches the writer while the queue is held
    foreach (event_items[i]) begin
      check(!(event_items[i].cycle >= hold_start + 2 && event_items[i].cycle <= hold_end + 1),
            $sformatf(
            "writer item of kind %0d in cycle %0d under the hold",
            event_items[i].item.kind,
            event_items[i].cycle
            ));
    end

    // The expired read and every abort-doomed read end once, after the hold
    for (int i = 0; i < ABORT_TAGS; i++) begin
      int tag;
      tag = first_tag + RESET_TAGS + i;
      check(end_count(tag, start) == 1, $sformatf(
            "abort-doomed tag %0d has %0d end items", tag, end_count(tag, start)));
      check(quar_count(tag, start) == 1, $sformatf(
            "abort-doomed tag %0d quarantined %0d times", tag, quar_count(tag, start)));
      if (i != 0) begin
        check(quar_cycle(tag, start) > hold_end, $sformatf(
              "abort-doomed tag %0d quarantined under the hold", tag));
      end
    end
    free_func(FUNC_RESET);
    clear_halt(stream_abort);
  endtask

  // An abort dooms many tags of a stream, a reissue of the stream is cancelled and the function
  // is reset a few cycles later. No end item of the function may follow its fence.
  task automatic case_cancel_meets_reset(input int offset, input int first_tag, input int slot);
    int stream;
    int start;
    int fence_cycle;
    int fences;
    int ends_after;
    stream = stream_of(FUNC_CANCEL, 0);
    start  = cycle;
    $display("[%0d] case: cancel and reset %0d cycles apart, %0d tags doomed", cycle, offset,
             CANCEL_DOOMED);
    stream_cfg[stream].policy = POLICY_ABORT;
    for (int i = 0; i < CANCEL_DOOMED; i++) begin
      issue_read(first_tag + i, FUNC_CANCEL, stream);
    end
    run(4);
    present_expiry(first_tag);
    wait_expiry_taken();
    run(2);

    // Cancel a queued reissue and reset the function around it
    for (int i = -3; i <= 4; i++) begin
      if (i == 0) begin
        ri_cancel_valid  = 1'b1;
        ri_cancel.slot   = MAX_SLOT_W'(slot);
        ri_cancel.func   = MAX_FUNC_W'(FUNC_CANCEL);
        ri_cancel.stream = MAX_STREAM_W'(stream);
      end
      if (i == offset) begin
        reset_evt_valid = 1'b1;
        reset_evt_func  = MAX_FUNC_W'(FUNC_CANCEL);
      end
      step();
    end
    run(SETTLE_CYCLES);

    // Find the fence and the end items behind it
    fences = 0;
    fence_cycle = -1;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE &&
          int'(event_items[i].item.func) == FUNC_CANCEL) begin
        fences++;
        fence_cycle = event_items[i].cycle;
      end
    end
    check(fences == 1, $sformatf("%0d fences of function %0d", fences, FUNC_CANCEL));
    ends_after = 0;
    foreach (event_items[i]) begin
      if (event_items[i].cycle > fence_cycle && event_items[i].item.kind == CW_END &&
          int'(event_items[i].item.func) == FUNC_CANCEL) begin
        ends_after++;
        check(0, $sformatf(
              "end item of slot %0d in cycle %0d, after the fence in cycle %0d",
              event_items[i].item.slot,
              event_items[i].cycle,
              fence_cycle
              ));
      end
    end
    check(end_count(slot, start) <= 1, "cancelled reissue ended twice");
    for (int i = 0; i < CANCEL_DOOMED; i++) begin
      check(quar_count(first_tag + i, start) == 1, $sformatf(
            "doomed tag %0d quarantined %0d times", first_tag + i, quar_count(first_tag + i, start)
            ));
      check(end_count(first_tag + i, start) <= 1, $sformatf(
            "doomed tag %0d ended twice", first_tag + i));
    end
    $display("[%0d] fence in cycle %0d, cancel ended %0d times, %0d ends after the fence", cycle,
             fence_cycle, end_count(slot, start), ends_after);
    free_func(FUNC_CANCEL);
    clear_halt(stream);
  endtask

  // The final completion of a read and the abort of its stream, offset by a few cycles. The read
  // ends exactly once: done by the completion, or ended with the abort code and quarantined.
  task automatic case_completion_meets_abort(input int offset, input int tag);
    int stream;
    int start;
    int expiring;
    int done_count;
    int ends;
    int quarantines;
    int late_before;
    stream   = stream_of(FUNC_RACE, 0);
    expiring = tag + 1;
    start    = cycle;
    stream_cfg[stream].policy = POLICY_ABORT;
    issue_read(tag, FUNC_RACE, stream);
    issue_read(expiring, FUNC_RACE, stream);
    run(4);
    late_before = late_count;
    for (int i = -4; i <= 4; i++) begin
      if (i == 0) begin
        drive_completion(tag, FUNC_RACE);
      end
      if (i == offset) begin
        present_expiry(expiring);
      end
      step();
    end
    wait_expiry_taken();
    run(SETTLE_CYCLES);

    done_count = 0;
    foreach (earlies[i]) begin
      if (earlies[i].cycle >= start && earlies[i].tag == tag) begin
        done_count++;
      end
    end
    ends = end_count(tag, start);
    quarantines = quar_count(tag, start);
    $display("[%0d] case: expiry %0d cycles after the final completion: done %0d, ended %0d",
             cycle, offset, done_count, ends);
    check(done_count + ends == 1, $sformatf(
          "read of tag %0d done %0d times and ended %0d times", tag, done_count, ends));
    check(quarantines == ends, $sformatf(
          "tag %0d ended %0d times and quarantined %0d times", tag, ends, quarantines));
    check((ends == 0) || (late_count > late_before),
          "completion of an ended read not counted late");

    // Release a done read, which must never be quarantined later
    if (done_count == 1) begin
      tag_release_valid = 1'b1;
      tag_release_tag   = MAX_TAG_IDX_W'(tag);
      step();
      run(SETTLE_CYCLES);
      check(quar_count(tag, start) == 0, $sformatf("released tag %0d was quarantined", tag));
    end
    clear_halt(stream);
  endtask

  // Issue a one-beat read sent again after an expiry, whose next expiry aborts its stream
  task automatic issue_reissued_read(input int tag, input int func, input int stream);
    issue_valid   = 1'b1;
    issue         = '0;
    issue.has_tag = 1'b1;
    issue.reissue = 1'b1;
    issue.tag     = MAX_TAG_IDX_W'(tag);
    issue.slot    = MAX_SLOT_W'(tag);
    issue.func    = MAX_FUNC_W'(func);
    issue.stream  = MAX_STREAM_W'(stream);
    issue.length  = READ_LEN_W'(READ_BYTES);
    step();
  endtask

  function automatic int reissue_count(input int slot, input int from);
    int n;
    n = 0;
    foreach (reissues[i]) begin
      if (reissues[i].tag == slot && reissues[i].cycle >= from) begin
        n++;
      end
    end
    return n;
  endfunction

  // A second expiry aborts a stream whose policy is reissue, and another read of the stream
  // expires in the next cycle, before the abort doom has reached the tag table. That read must
  // still be treated as doomed: ended with the abort code, not reissued, and not a second abort.
  task automatic case_expiry_after_abort(input int first_tag);
    int stream;
    int start;
    int first_taken;
    int other;
    int aborts;
    stream = stream_of(FUNC_RACE, 1);
    other = first_tag + 1;
    start = cycle;
    stream_cfg[stream].policy = POLICY_REISSUE;
    issue_reissued_read(first_tag, FUNC_RACE, stream);
    issue_read(other, FUNC_RACE, stream);
    issue_read(other + 1, FUNC_RACE, stream);
    run(4);
    aborts = 0;

    // Offer the second expiry in the cycle after the first is taken
    present_expiry(first_tag);
    while (tmo_valid) begin
      aborts += int'(abort_valid);
      step();
    end
    first_taken = tmo_taken_cycle;
    present_expiry(other);
    for (int i = 0; i < SETTLE_CYCLES; i++) begin
      aborts += int'(abort_valid);
      step();
    end
    $display("[%0d] case: expiry of tag %0d in cycle %0d, one cycle after the abort by tag %0d",
             cycle, other, tmo_taken_cycle, first_tag);
    check(
        tmo_taken_cycle == first_taken + 1, $sformatf(
        "second expiry taken in cycle %0d, not right after cycle %0d", tmo_taken_cycle, first_taken
        ));
    check(aborts == 1, $sformatf("stream %0d aborted %0d times", stream, aborts));
    check(reissue_count(other, start) == 0, $sformatf("doomed tag %0d was reissued", other));
    for (int tag = first_tag; tag <= other + 1; tag++) begin
      check(end_count(tag, start) == 1, $sformatf(
            "tag %0d of the aborted stream ended %0d times", tag, end_count(tag, start)));
      check(quar_count(tag, start) == 1, $sformatf(
            "tag %0d of the aborted stream quarantined %0d times", tag, quar_count(tag, start)));
    end
    clear_halt(stream);
  endtask

  // An abort in the event stage followed in the next cycle by a reset doom of the same function,
  // and by its fence in the cycle after. The reset doom wins over the abort doom, so the
  // stream's other reads make no end item.
  task automatic case_reset_after_abort(input int first_tag);
    int stream;
    int start;
    int first_taken;
    int offer_cycle;
    int fence_cycle;
    stream = stream_of(FUNC_RACE, 2);
    start = cycle;
    stream_cfg[stream].policy = POLICY_ABORT;
    for (int i = 0; i < 3; i++) begin
      issue_read(first_tag + i, FUNC_RACE, stream);
    end
    run(4);

    // Send the reset event with the expiry, so that the reset follows it in the event stage
    offer_cycle = cycle;
    present_expiry(first_tag);
    reset_evt_valid = 1'b1;
    reset_evt_func  = MAX_FUNC_W'(FUNC_RACE);
    step();
    first_taken = tmo_taken_cycle;
    check(first_taken == offer_cycle, "expiry not taken in the cycle it was offered");
    run(SETTLE_CYCLES);

    fence_cycle = -1;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE &&
          int'(event_items[i].item.func) == FUNC_RACE) begin
        fence_cycle = event_items[i].cycle;
      end
    end
    $display("[%0d] case: abort by tag %0d taken in cycle %0d, reset fence in cycle %0d", cycle,
             first_tag, first_taken, fence_cycle);
    check(fence_cycle == first_taken + 4, $sformatf(
          "fence in cycle %0d, not two cycles after the abort's item", fence_cycle));
    check(end_count(first_tag, start) == 1, "expired read not ended once");
    for (int i = 0; i < 3; i++) begin
      check(quar_count(first_tag + i, start) == 1, $sformatf(
            "tag %0d quarantined %0d times", first_tag + i, quar_count(first_tag + i, start)));
    end
    for (int i = 1; i < 3; i++) begin
      check(end_count(first_tag + i, start) == 0, $sformatf(
            "reset-doomed tag %0d made an end item", first_tag + i));
    end
    free_func(FUNC_RACE);
    clear_halt(stream);
  endtask

  // Quarantine a read's tag by expiring it on a stream whose policy is abort
  task automatic quarantine_read(input int tag, input int stream, input int addr_lo,
                                 input int length);
    int start;
    start = cycle;
    stream_cfg[stream].policy = POLICY_ABORT;
    issue_read_at(tag, FUNC_LATE, stream, addr_lo, length);
    run(4);
    present_expiry(tag);
    wait_expiry_taken();
    run(SETTLE_CYCLES);
    check(quar_count(tag, start) == 1, $sformatf("expired tag %0d not quarantined", tag));
  endtask

  // A malformed copy of a read's only completion reaches the quarantined tag ahead of the read's
  // own completions. The copy is counted late and leaves the tag's count alone, so the tag stays
  // quarantined until the last of the read's bytes are in.
  task automatic case_malformed_late(input int kind, input int tag);
    int           stream;
    int           start;
    int           late_before;
    string        name;
    gfr_cpl_hdr_t copy;
    stream = stream_of(FUNC_LATE, 1);
    quarantine_read(tag, stream, 0, LATE_BYTES);
    start = cycle;
    late_before = late_count;

    // Spoil one field of the read's whole completion
    copy = read_header(tag, FUNC_LATE, 0, LATE_BYTES, 0, LATE_BYTES);
    case (kind)
      0: begin
        name = "lower address 0x04";
        copy.lower_addr = LOWER_ADDR_W'(4);
      end
      1: begin
        name = "byte count 4 over the read";
        copy.byte_count = BYTE_COUNT_W'(LATE_BYTES + 4);
      end
      2: begin
        name = "byte count 4 over the read, lower address to match";
        copy.byte_count = BYTE_COUNT_W'(LATE_BYTES + 4);
        copy.lower_addr = LOWER_ADDR_W'(128 - 4);
        copy.length_dw = LEN_DW_W'(LATE_BYTES / 4 + 1);
      end
      3: begin
        name = "payload one DW too long";
        copy.length_dw = LEN_DW_W'(LATE_BYTES / 4 + 1);
      end
      default: begin
        name = "wrong requester ID";
        copy.req_id = copy.req_id ^ REQ_ID_W'(1);
      end
    endcase
    $display("[%0d] case: malformed late completion for tag %0d, %s", cycle, tag, name);
    send_completion(copy);
    run(SETTLE_CYCLES);
    check(late_count == late_before + 1, $sformatf("copy with %s not counted late", name));
    check(qend_count(tag, start) == 0, $sformatf(
          "copy with %s ended the quarantine of tag %0d", name, tag));

    // Send the read's own completions in address order
    send_completion(read_header(tag, FUNC_LATE, 0, LATE_BYTES, 0, LATE_SPLIT));
    run(SETTLE_CYCLES);
    check(qend_count(tag, start) == 0, $sformatf(
          "tag %0d left quarantine with %0d bytes still due after a copy with %s",
          tag,
          LATE_BYTES - LATE_SPLIT,
          name
          ));
    send_completion(read_header(tag, FUNC_LATE, 0, LATE_BYTES, LATE_SPLIT, LATE_BYTES));
    run(SETTLE_CYCLES);
    check(
        qend_count(tag, start) == 1, $sformatf(
        "tag %0d left quarantine %0d times after the read's last bytes", tag, qend_count(tag, start)
        ));
    check(late_count == late_before + 3, $sformatf(
          "%0d late completions counted, 3 sent", late_count - late_before));
    clear_halt(stream);
  endtask

  // The late completions of a read in three parts arrive last part first. Each counts, so the
  // quarantine ends at the third and not before.
  task automatic case_late_reverse(input int tag);
    int stream;
    int start;
    int late_before;
    int bounds[4];
    stream = stream_of(FUNC_LATE, 2);
    bounds = '{SPAN_ADDR_LO, 64, 128, SPAN_ADDR_LO + SPAN_BYTES};
    quarantine_read(tag, stream, SPAN_ADDR_LO, SPAN_BYTES);
    start = cycle;
    late_before = late_count;
    $display("[%0d] case: late completions of tag %0d in reverse order", cycle, tag);
    for (int part = 2; part >= 0; part--) begin
      send_completion(read_header(
                      tag, FUNC_LATE, SPAN_ADDR_LO, SPAN_BYTES, bounds[part], bounds[part+1]));
      run(SETTLE_CYCLES);
      check(qend_count(tag, start) == int'(part == 0), $sformatf(
            "tag %0d left quarantine %0d times after bytes %0d to %0d",
            tag,
            qend_count(
                tag, start
            ),
            bounds[part],
            bounds[part+1]
            ));
    end
    check(late_count == late_before + 3, $sformatf(
          "%0d late completions counted, 3 sent", late_count - late_before));
    clear_halt(stream);
  endtask

  // A function reset while no item slot is given. The doom needs no slot, so a completion of the
  // function's read a few cycles after the reset event is already late, and the fence waits for
  // the hold. A read of the function issued after the doom, as the splitter does with a request
  // that the controller accepts late, is doomed at issue and swept before the free. A flush read
  // issued then expects no bytes and is neither doomed nor quarantined.
  task automatic case_reset_doom_without_slot(input int first_tag);
    int stream;
    int start;
    int reset_cycle;
    int hold_end;
    int late_before;
    int accepted_before;
    int fence_cycle;
    int fences;
    int tag_old;
    int tag_new;
    int tag_flush;
    stream = stream_of(FUNC_RESET, 1);
    tag_old = first_tag;
    tag_new = first_tag + 1;
    tag_flush = first_tag + 2;
    start = cycle;
    $display("[%0d] case: reset doom without an item slot, tags %0d to %0d", cycle, tag_old,
             tag_flush);
    issue_read(tag_old, FUNC_RESET, stream);
    run(4);

    // Hold the report queue, then send the reset event
    rpt_hold = 1'b1;
    run(2);
    reset_cycle = cycle;
    reset_evt_valid = 1'b1;
    reset_evt_func = MAX_FUNC_W'(FUNC_RESET);
    step();
    run(4);

    // The old read's completion is late
    late_before = late_count;
    accepted_before = accepted_count;
    send_completion(read_header(tag_old, FUNC_RESET, 0, READ_BYTES, 0, READ_BYTES));
    run(4);
    check(late_count == late_before + 1, $sformatf(
          "completion of tag %0d, %0d cycles after the reset event, counted late %0d times",
          tag_old,
          cycle - reset_cycle,
          late_count - late_before
          ));
    check(accepted_count == accepted_before, $sformatf(
          "completion of tag %0d accepted after the reset doom", tag_old));

    // Issue a live read and a flush read of the function after the doom
    issue_read(tag_new, FUNC_RESET, stream);
    issue_valid      = 1'b1;
    issue            = '0;
    issue.has_tag    = 1'b1;
    issue.flush      = 1'b1;
    issue.tag        = MAX_TAG_IDX_W'(tag_flush);
    issue.slot       = MAX_SLOT_W'(tag_flush);
    issue.func       = MAX_FUNC_W'(FUNC_RESET);
    issue.stream     = MAX_STREAM_W'(stream);
    issue.length     = READ_LEN_W'(READ_BYTES);
    issue.timeout_us = TIMEOUT_W'(1000);
    step();
    run(4);
    late_before = late_count;
    accepted_before = accepted_count;
    send_completion(read_header(tag_new, FUNC_RESET, 0, READ_BYTES, 0, READ_BYTES));
    run(4);
    check(late_count == late_before + 1, $sformatf(
          "completion of tag %0d, issued after the reset doom, counted late %0d times",
          tag_new,
          late_count - late_before
          ));
    check(accepted_count == accepted_before, $sformatf(
          "completion of tag %0d, issued after the reset doom, accepted", tag_new));
    run(HOLD_CYCLES);

    // No fence under the hold, then exactly one
    fences = 0;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE) begin
        fences++;
      end
    end
    check(fences == 0, $sformatf("%0d fences under the hold", fences));
    rpt_hold = 1'b0;
    hold_end = cycle;
    run(SETTLE_CYCLES);
    fences = 0;
    fence_cycle = -1;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE &&
          int'(event_items[i].item.func) == FUNC_RESET) begin
        fences++;
        fence_cycle = event_items[i].cycle;
      end
    end
    check(fences == 1 && fence_cycle > hold_end, $sformatf(
          "%0d fences, the last in cycle %0d, the hold ended in cycle %0d",
          fences,
          fence_cycle,
          hold_end
          ));

    // Both live tags are quarantined once with no end item, the flush tag is left alone
    check(quar_count(tag_old, start) == 1, $sformatf(
          "tag %0d quarantined %0d times", tag_old, quar_count(tag_old, start)));
    check(
        quar_count(tag_new, start) == 1, $sformatf(
        "tag %0d, issued after the doom, quarantined %0d times", tag_new, quar_count(tag_new, start)
        ));
    check(quar_count(tag_flush, start) == 0, $sformatf("flush tag %0d quarantined", tag_flush));
    check(end_count(tag_old, start) == 0 && end_count(tag_new, start) == 0,
          "reset-doomed read made an end item");
    $display("[%0d] reset event in cycle %0d, fence in cycle %0d, hold ended in cycle %0d", cycle,
             reset_cycle, fence_cycle, hold_end);
    free_func(FUNC_RESET);
  endtask

  // An aborted stream's reads are swept while a one-beat completion arrives in every cycle and the
  // writer's report queue is not nearly empty, so each end item takes a forced slot. During the
  // sweep a reissue of the stream is cancelled, another function is reset and a read of a third
  // stream expires. Each end leaves beside its quarantine, the cancel's end and the fence are
  // not held behind the ends, and under the writer's two report lanes no completion report
  // waits for an event.
  task automatic case_ends_under_flood(input int first_tag, input int ring_tag, input int reset_tag,
                                       input int expire_tag, input int cancel_slot);
    int stream;
    int filler_stream;
    int reset_stream;
    int expire_stream;
    int start;
    int issued;
    int ready_tags[$];
    int ready_at[$];
    int release_tags[$];
    int release_at[$];
    int reissue_tags[$];
    int reissue_at[$];
    int cur_tag;
    int beats_sent;
    int pairs;
    int quar_times[$];
    int item_times[$];
    int reset_at;
    int cancel_at;
    int expire_at;
    int fence_at;
    int cancel_end_at;
    int reissue_at_out;
    stream = stream_of(FUNC_ABORT, 2);
    filler_stream = stream_of(FUNC_RACE, 3);
    reset_stream = stream_of(FUNC_RESET, 3);
    expire_stream = stream_of(FUNC_LATE, 1);
    stream_cfg[stream].policy = POLICY_ABORT;
    stream_cfg[filler_stream].policy = POLICY_REISSUE;
    stream_cfg[expire_stream].policy = POLICY_REISSUE;
    $display("[%0d] case: abort sweep of %0d reads, a cancel, a reset and an expiry under a %s",
             cycle, FLOOD_ABORTED, "completion beat in every cycle");
    for (int i = 0; i < FLOOD_ABORTED; i++) begin
      issue_read(first_tag + i, FUNC_ABORT, stream);
    end
    for (int i = 0; i < FLOOD_RESET_TAGS; i++) begin
      issue_read(reset_tag + i, FUNC_RESET, reset_stream);
    end
    issue_read(expire_tag, FUNC_LATE, expire_stream);

    // Issue the ring of one-beat reads
    issued = 0;
    for (int i = 0; i < FLOOD_RING; i++) begin
      issue_read(ring_tag + i, FUNC_RACE, filler_stream);
      ready_tags.push_back(ring_tag + i);
      ready_at.push_back(cycle + 2);
      issued++;
    end
    run(4);

    // Fill the port, and expire the first read of the aborted stream after a few cycles
    rpt_low = 1'b0;
    report_q.delete();
    report_open = -1;
    reports_done = 0;
    reports_late = 0;
    finishing_done = 0;
    finishing_late = 0;
    reports_paired = 0;
    report_model_on = 1'b1;
    start = cycle;
    beats_sent = 0;
    pairs = 0;
    reset_at = -1;
    cancel_at = -1;
    expire_at = -1;
    for (int c = 0; c < FLOOD_CYCLES; c++) begin
      if (c == 10) begin
        present_expiry(first_tag);
      end
      if (c == 30) begin
        ri_cancel_valid = 1'b1;
        ri_cancel.slot = MAX_SLOT_W'(cancel_slot);
        ri_cancel.func = MAX_FUNC_W'(FUNC_ABORT);
        ri_cancel.stream = MAX_STREAM_W'(stream);
        cancel_at = cycle;
      end
      if (c == 40) begin
        reset_evt_valid = 1'b1;
        reset_evt_func = MAX_FUNC_W'(FUNC_RESET);
        reset_at = cycle;
      end
      if (c == 50) begin
        check(!tmo_valid, "abort expiry not taken before the second expiry");
        present_expiry(expire_tag);
        expire_at = cycle;
      end

      // Next completion, one beat of the next ready read
      cur_tag = -1;
      check(ready_tags.size() > 0 && ready_at[0] <= cycle, "no one-beat read ready for the port");
      if (ready_tags.size() > 0) begin
        cur_tag = ready_tags.pop_front();
        void'(ready_at.pop_front());
        drive_completion(cur_tag, FUNC_RACE);
        beats_sent++;
        release_tags.push_back(cur_tag);
        release_at.push_back(cycle + 3);
      end

      // Release a completed read's tag, and issue it again later
      if (release_tags.size() > 0 && release_at[0] <= cycle) begin
        tag_release_valid = 1'b1;
        tag_release_tag   = MAX_TAG_IDX_W'(release_tags[0]);
        reissue_tags.push_back(release_tags.pop_front());
        reissue_at.push_back(cycle + 1);
        void'(release_at.pop_front());
      end
      if (reissue_tags.size() > 0 && reissue_at[0] <= cycle) begin
        int tag;
        tag = reissue_tags.pop_front();
        void'(reissue_at.pop_front());
        issue_valid      = 1'b1;
        issue            = '0;
        issue.has_tag    = 1'b1;
        issue.tag        = MAX_TAG_IDX_W'(tag);
        issue.slot       = MAX_SLOT_W'(tag);
        issue.func       = MAX_FUNC_W'(FUNC_RACE);
        issue.stream     = MAX_STREAM_W'(filler_stream);
        issue.length     = READ_LEN_W'(READ_BYTES);
        issue.timeout_us = TIMEOUT_W'(1000);
        issue.desc_first = 1'b1;
        issue.desc_last  = 1'b1;
        ready_tags.push_back(tag);
        ready_at.push_back(cycle + 3);
        issued++;
      end
      if (cw_valid && cwe_valid) begin
        pairs++;
      end
      step();
    end
    check(beats_sent == FLOOD_CYCLES, $sformatf(
          "%0d beats sent in %0d cycles", beats_sent, FLOOD_CYCLES));
    check(!tmo_valid, "second expiry not taken during the flood");
    run(SETTLE_CYCLES);
    report_model_on = 1'b0;
    rpt_low = 1'b1;

    // No completion report waited behind an event item
    $display("[%0d] %0d completion reports, %0d finishing, %0d late (%0d finishing), %0d %s",
             cycle, reports_done, finishing_done, reports_late, finishing_late, reports_paired,
             "entries left behind the head");
    check(finishing_done > 0, "no finishing completion reported");
    check(reports_paired > 0, "no entry left behind the head");
    check(finishing_late == 0, $sformatf(
          "%0d reports of finishing completions delayed by an event", finishing_late));
    check(reports_late == 0, $sformatf("%0d completion reports delayed by an event", reports_late));

    // Every read of the stream ended once, its end beside its quarantine, the ends no further
    // apart than the sweep's bound
    for (int i = 0; i < FLOOD_ABORTED; i++) begin
      check(quar_count(first_tag + i, start) == 1, $sformatf(
            "aborted tag %0d quarantined %0d times", first_tag + i, quar_count(first_tag + i, start)
            ));
      check(end_count(first_tag + i, start) == 1, $sformatf(
            "aborted tag %0d ended %0d times", first_tag + i, end_count(first_tag + i, start)));
      check(end_cycle(first_tag + i, start) == quar_cycle(first_tag + i, start), $sformatf(
            "aborted tag %0d ended in cycle %0d, quarantined in cycle %0d",
            first_tag + i,
            end_cycle(
                first_tag + i, start
            ),
            quar_cycle(
                first_tag + i, start
            )
            ));
      if (quar_count(first_tag + i, start) > 0) begin
        quar_times.push_back(quar_cycle(first_tag + i, start));
      end
    end
    quar_times.sort();
    $display("[%0d] %0d aborted reads ended from cycle %0d to %0d, %0d cycles with two items",
             cycle, quar_times.size(), (quar_times.size() > 0) ? quar_times[0] : -1,
             (quar_times.size() > 0) ? quar_times[$] : -1, pairs);

    // The cancel's end and the fence take the next item slot, ahead of the ends still to come
    cancel_end_at = end_cycle(cancel_slot, start);
    fence_at = -1;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE
          && int'(event_items[i].item.func) == FUNC_RESET) begin
        fence_at = event_items[i].cycle;
      end
    end
    check(end_count(cancel_slot, start) == 1, $sformatf(
          "cancelled reissue ended %0d times", end_count(cancel_slot, start)));
    check(cancel_end_at > cancel_at && cancel_end_at <= cancel_at + int'(SWEEP_SPACING) + 4,
          $sformatf("cancel in cycle %0d ended in cycle %0d", cancel_at, cancel_end_at));
    check(fence_at > reset_at && fence_at <= reset_at + int'(SWEEP_SPACING) + 4, $sformatf(
          "reset in cycle %0d fenced in cycle %0d", reset_at, fence_at));
    check(quar_times.size() > 0 && fence_at < quar_times[$], $sformatf(
          "fence in cycle %0d not taken while ends were still to come", fence_at));

    // One item slot in every SWEEP_SPACING cycles, each taken by an end of the stream, the
    // cancel's end or the fence
    item_times = quar_times;
    item_times.push_back(cancel_end_at);
    item_times.push_back(fence_at);
    item_times.sort();
    for (int i = 1; i < item_times.size(); i++) begin
      check(item_times[i] - item_times[i-1] <= SWEEP_SPACING, $sformatf(
            "items of the sweep in cycles %0d and %0d, more than %0d apart",
            item_times[i-1],
            item_times[i],
            SWEEP_SPACING
            ));
    end
    for (int i = 0; i < FLOOD_RESET_TAGS; i++) begin
      check(quar_count(reset_tag + i, start) == 1 && end_count(reset_tag + i, start) == 0,
            $sformatf(
            "reset-doomed tag %0d quarantined %0d times with %0d end items",
            reset_tag + i,
            quar_count(
                reset_tag + i, start
            ),
            end_count(
                reset_tag + i, start
            )
            ));
    end

    // The expiry waits for the abort-doomed tags only, then reissues
    reissue_at_out = -1;
    foreach (reissues[i]) begin
      if (reissues[i].cycle >= start && reissues[i].tag == expire_tag) begin
        reissue_at_out = reissues[i].cycle;
      end
    end
    check(reissue_at_out > 0 && reissue_at_out <= quar_times[$] + int'(SWEEP_SPACING) + 4,
          $sformatf(
          "expiry presented in cycle %0d reissued in cycle %0d, last end in cycle %0d",
          expire_at,
          reissue_at_out,
          quar_times[$]
          ));
    $display("[%0d] cancel %0d ended %0d, reset %0d fenced %0d, expiry %0d reissued %0d", cycle,
             cancel_at, cancel_end_at, reset_at, fence_at, expire_at, reissue_at_out);
    free_func(FUNC_RESET);

    // Let the ring's reads go
    for (int i = 0; i < FLOOD_RING; i++) begin
      tag_release_valid = 1'b1;
      tag_release_tag   = MAX_TAG_IDX_W'(ring_tag + i);
      step();
    end
    clear_halt(stream);
  endtask

  // A read of 512 bytes expires, and two copies of its completions that stop 4 bytes short of
  // their 64-byte boundary arrive late ahead of the real ones. The copies break the boundary rule,
  // so they leave the tag's count alone, and its quarantine lasts until the real last completion.
  task automatic case_late_short_of_boundary(input int tag);
    localparam int unsigned LENGTH = 512;
    localparam int unsigned HALF = LENGTH / 2;
    int           stream;
    int           start;
    int           late_before;
    gfr_cpl_hdr_t copy;
    stream = stream_of(FUNC_LATE, 3);
    stream_cfg[stream].policy = POLICY_REISSUE;
    start = cycle;
    $display("[%0d] case: late copies of tag %0d stop 4 bytes short of their boundary", cycle, tag);
    issue_read_at(tag, FUNC_LATE, stream, 0, LENGTH);
    run(4);
    present_expiry(tag);
    wait_expiry_taken();
    run(SETTLE_CYCLES);
    check(quar_count(tag, start) == 1, $sformatf("expired tag %0d not quarantined", tag));
    late_before = late_count;

    // Send the two short copies, each one DW short of the real completion
    for (int part = 0; part < 2; part++) begin
      copy = read_header(tag, FUNC_LATE, 0, LENGTH, part * HALF, (part + 1) * HALF);
      copy.length_dw = copy.length_dw - LEN_DW_W'(1);
      send_completion(copy);
      run(4);
    end
    run(SETTLE_CYCLES);
    check(late_count == late_before + 2, $sformatf(
          "%0d of 2 short copies counted late", late_count - late_before));
    check(qend_count(tag, start) == 0, $sformatf("short copies ended the quarantine of tag %0d", tag
          ));

    // The real completions, with other reads in between
    send_completion(read_header(tag, FUNC_LATE, 0, LENGTH, 0, HALF));
    run(SETTLE_CYCLES);
    check(qend_count(tag, start) == 0, $sformatf(
          "tag %0d left quarantine with %0d bytes still due", tag, HALF));
    send_completion(read_header(tag, FUNC_LATE, 0, LENGTH, HALF, LENGTH));
    run(SETTLE_CYCLES);
    check(qend_count(tag, start) == 1, $sformatf(
          "tag %0d left quarantine %0d times after its last completion", tag, qend_count(tag, start)
          ));
    check(late_count == late_before + 4, $sformatf(
          "%0d late completions counted, 4 sent", late_count - late_before));
  endtask

  // A stale quarantine end of an active tag leaves that tag in the event stage's tag register.
  // The tag's function is then reset, and a second function's reset a few cycles later puts its
  // doom and fence into the event stage, which do not load the tag register, while the stale
  // tag is swept. The sweep must go ahead as usual.
  task automatic case_stale_event_tag(input int offset, input int first_tag);
    int stream_reset;
    int stream_other;
    int start;
    int fences;
    stream_reset = stream_of(FUNC_RESET, 2);
    stream_other = stream_of(FUNC_CANCEL, 2);
    start = cycle;
    issue_read(first_tag, FUNC_RESET, stream_reset);
    issue_read(first_tag + 1, FUNC_CANCEL, stream_other);
    run(4);

    // Load the event stage's tag with a quarantine end that finds the tag active
    tmo_valid = 1'b1;
    tmo.kind  = TMO_QUAR_END;
    tmo.tag   = MAX_TAG_IDX_W'(first_tag);
    wait_expiry_taken();

    // Reset the tag's function, and the other function after the offset
    reset_evt_valid = 1'b1;
    reset_evt_func  = MAX_FUNC_W'(FUNC_RESET);
    step();
    run(offset);
    reset_evt_valid = 1'b1;
    reset_evt_func  = MAX_FUNC_W'(FUNC_CANCEL);
    step();
    run(SETTLE_CYCLES);
    fences = 0;
    foreach (event_items[i]) begin
      if (event_items[i].cycle >= start && event_items[i].item.kind == CW_FENCE) begin
        fences++;
      end
    end
    $display("[%0d] case: stale event tag %0d swept, second reset %0d cycles later: %0d fences",
             cycle, first_tag, offset, fences);
    check(fences == 2, $sformatf("%0d fences for two function resets", fences));
    check(quar_count(first_tag, start) == 1, $sformatf(
          "tag %0d of the reset function quarantined %0d times",
          first_tag,
          quar_count(
              first_tag, start
          )
          ));
    check(quar_count(first_tag + 1, start) == 1, $sformatf(
          "tag %0d of the second function quarantined %0d times",
          first_tag + 1,
          quar_count(
              first_tag + 1, start
          )
          ));
    free_func(FUNC_RESET);
    free_func(FUNC_CANCEL);

    // End both quarantines, so that the next round can take the tags again
    for (int i = 0; i < 2; i++) begin
      tmo_valid = 1'b1;
      tmo.kind  = TMO_QUAR_END;
      tmo.tag   = MAX_TAG_IDX_W'(first_tag + i);
      wait_expiry_taken();
    end
    run(4);
    check(qend_count(first_tag, start) == 1 && qend_count(first_tag + 1, start) == 1,
          "quarantine ends of the swept tags not taken");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------

  initial begin
    int next_tag;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_check_cases";
    end
    cycle = 0;
    errors = 0;
    checks = 0;
    late_count = 0;
    accepted_count = 0;
    tmo_taken_cycle = -1;
    busy_prev = '0;
    report_model_on = 1'b0;
    report_open = -1;
    foreach (busy_fall[f]) begin
      busy_fall[f] = -1;
    end
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f]            = '0;
      func_cfg[f].enable     = 1'b1;
      func_cfg[f].req_id     = REQ_ID_W'(16'h0100 + f);
      func_cfg[f].timeout_us = TIMEOUT_W'(1000);
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s]        = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func   = MAX_FUNC_W'(s % FUNCS);
      stream_cfg[s].policy = POLICY_REISSUE;
    end
    stream_cfg[stream_of(FUNC_ABORT, 0)].policy = POLICY_ABORT;
    tmo_valid = 1'b0;
    tmo = '0;
    rpt_hold = 1'b0;
    rpt_low = 1'b1;
    stream_halted = '0;
    idle_inputs();
    $display("%s: build %0d, %0d tags", test_name, BUILD, TAGS);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1 all_init_done = 1'b1;
    run(4);

    case_reset_sweep_under_hold();
    next_tag = RESET_TAGS + ABORT_TAGS;
    for (int offset = -2; offset <= 3; offset++) begin
      case_cancel_meets_reset(offset, next_tag, TAGS - 1 - (offset + 2));
      next_tag += CANCEL_DOOMED;
    end
    for (int offset = -3; offset <= 3; offset++) begin
      case_completion_meets_abort(offset, next_tag);
      next_tag += 2;
    end
    case_expiry_after_abort(next_tag);
    next_tag += 3;
    case_reset_after_abort(next_tag);
    next_tag += 3;
    for (int kind = 0; kind < MALFORMED_KINDS; kind++) begin
      case_malformed_late(kind, next_tag);
      next_tag++;
    end
    case_late_reverse(next_tag);
    next_tag++;
    case_reset_doom_without_slot(next_tag);
    next_tag += 3;
    case_late_short_of_boundary(next_tag);
    next_tag++;

    // The flood case needs its aborted reads in one pick group of 16 tags
    next_tag = (next_tag + 15) / 16 * 16;
    case_ends_under_flood(next_tag, next_tag + FLOOD_ABORTED, next_tag + FLOOD_ABORTED + FLOOD_RING,
                          next_tag + FLOOD_ABORTED + FLOOD_RING + FLOOD_RESET_TAGS, TAGS - 1);
    next_tag += FLOOD_ABORTED + FLOOD_RING + FLOOD_RESET_TAGS + 1;
    for (int offset = 0; offset < STALE_OFFSETS; offset++) begin
      case_stale_event_tag(offset, next_tag);
    end

    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s failed", test_name);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
