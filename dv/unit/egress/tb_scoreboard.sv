// Scoreboard unit testbench

module tb_scoreboard;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned FUNCS = CFG.funcs;

  // Planned life of one read
  typedef struct packed {
    bit     active;
    bit     flush;
    int     func;
    int     length;
    int     remaining;
    bit     poisoned;
    bit     due;
    int     err;
    int     err_off;
    bit     due_poisoned;
    longint due_cycle;
    longint issue_cycle;
  } slot_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  logic                         init_done;
  logic                         issue_valid;
  gfr_issue_t                   issue;
  logic                         rpt_valid;
  gfr_sb_rpt_t                  rpt;
  logic                         rpte_valid;
  gfr_sb_rpt_t                  rpte;
  logic                         done_valid;
  gfr_done_t                    done;
  logic        [1:0] done_lane_valid;
  gfr_done_t   [1:0] done_lane;

  assign done_valid = done_lane_valid[0];
  assign done = done_lane[0];

  logic                         func_free_valid;
  logic        [MAX_FUNC_W-1:0] func_free_func;

  gfr_scoreboard #(
      .CFG(CFG)
  ) u_scoreboard (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .issue_valid    (issue_valid),
      .issue          (issue),
      .rpt_valid      ({rpte_valid, rpt_valid}),
      .rpt            ({rpte, rpt}),
      .done_valid     (done_lane_valid),
      .done           (done_lane),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func)
  );

  // Model state
  longint cycle;
  int errors;
  string test_name;
  slot_t model[SLOTS];
  int free_slots[$];
  int dones;
  int flush_dones;
  int abort_dones;
  int worst_flush_wait;

  // Stimulus of the next cycle
  bit next_issue;
  gfr_issue_t next_issue_msg;
  bit next_rpt;
  gfr_sb_rpt_t next_rpt_msg;
  bit next_rpte;
  gfr_sb_rpt_t next_rpte_msg;
  bit next_free;
  int next_free_func;
  int issue_func;
  int freed_reads;

  // Knobs
  int knob_issue_pct;
  int knob_flush_pct;
  int knob_rpt_pct;
  int knob_end_pct;
  int knob_reset_pct;
  int knob_dead_pct;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Build an issue broadcast
  function automatic gfr_issue_t issue_of(input int slot, input int length, input bit flush,
                                          input bit has_tag, input bit reissue);
    gfr_issue_t msg;
    msg = '0;
    msg.reissue = reissue;
    msg.flush = flush;
    msg.has_tag = has_tag;
    msg.tag = MAX_TAG_IDX_W'($urandom);
    msg.slot = MAX_SLOT_W'(slot);
    msg.stream = MAX_STREAM_W'($urandom % STREAMS);
    msg.func = MAX_FUNC_W'((issue_func >= 0) ? issue_func : $urandom % FUNCS);
    msg.length = READ_LEN_W'(length);
    msg.nblocks = (flush && !has_tag) ? '0 : READ_BLOCKS_W'(1 + $urandom % 4);
    return msg;
  endfunction

  // Plan a new read in a free slot, a random one unless named
  task automatic plan_issue(input bit flush, input bit has_tag, input int length,
                            input int slot = -1);
    int pick;
    if (slot < 0) begin
      pick = $urandom % free_slots.size();
      slot = free_slots[pick];
      free_slots.delete(pick);
    end else begin
      for (int k = 0; k < free_slots.size(); k++) begin
        if (free_slots[k] == slot) begin
          free_slots.delete(k);
          break;
        end
      end
    end
    model[slot] = '0;
    model[slot].active = 1'b1;
    model[slot].flush = flush;
    model[slot].length = length;
    model[slot].remaining = length;
    model[slot].issue_cycle = cycle;
    if (flush) begin
      model[slot].due = 1'b1;
      model[slot].err = ERR_ABORT;
      model[slot].err_off = 0;
      model[slot].due_cycle = cycle;
    end
    next_issue = 1'b1;
    next_issue_msg = issue_of(slot, length, flush, has_tag, 1'b0);
    model[slot].func = int'(next_issue_msg.func);
  endtask

  // Plan a report for an active read. The model applies it at once, since the unit keeps the
  // order of reports.
  task automatic plan_report(input int slot, input int kind, input int bytes, input int err,
                             input bit poisoned);
    next_rpt = 1'b1;
    next_rpt_msg = '0;
    next_rpt_msg.kind = 2'(kind);
    next_rpt_msg.slot = MAX_SLOT_W'(slot);
    next_rpt_msg.bytes = READ_LEN_W'(bytes);
    next_rpt_msg.poisoned = poisoned;
    next_rpt_msg.err = ERR_W'(err);
    if (kind == RPT_BYTES) begin
      model[slot].remaining -= bytes;
      model[slot].poisoned |= poisoned;
      if (model[slot].remaining == 0) begin
        model[slot].due = 1'b1;
        model[slot].err = ERR_NONE;
        model[slot].err_off = 0;
        model[slot].due_poisoned = model[slot].poisoned;
        model[slot].due_cycle = cycle;
      end
    end else begin
      model[slot].due = 1'b1;
      model[slot].err = err;
      model[slot].err_off = model[slot].length - model[slot].remaining;
      model[slot].due_poisoned = model[slot].poisoned;
      model[slot].due_cycle = cycle;
    end
  endtask

  // Plan a restart of a reissued read on the event lane
  task automatic plan_restart(input int slot);
    next_rpte = 1'b1;
    next_rpte_msg = '0;
    next_rpte_msg.kind = 2'(RPT_RESET);
    next_rpte_msg.slot = MAX_SLOT_W'(slot);
    model[slot].remaining = model[slot].length;
    model[slot].poisoned = 1'b0;
  endtask

  // A read that still waits for bytes, other than one slot. The unit takes no report for a read
  // in its issue cycle or the next, so one planned two cycles after its issue is the first.
  function automatic int waiting_slot(input int other);
    int start;
    start = $urandom % SLOTS;
    for (int k = 0; k < SLOTS; k++) begin
      int t;
      t = (start + k) % SLOTS;
      if (t != other && model[t].active && !model[t].flush && !model[t].due &&
          cycle >= model[t].issue_cycle + 2) begin
        return t;
      end
    end
    return -1;
  endfunction

  // Drive the planned stimulus and check done
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      rpt_valid <= 1'b0;
      rpte_valid <= 1'b0;
      func_free_valid <= 1'b0;
      func_free_func <= '0;
    end else begin
      cycle++;
      if (done_valid) begin
        int slot;
        slot = int'(done.slot);
        dones++;
        if (slot >= SLOTS || !model[slot].active) begin
          fail($sformatf("done for slot %0d that holds no read", slot));
        end else if (!model[slot].due) begin
          fail($sformatf("done for slot %0d before its last byte or end", slot));
        end else begin
          if (int'(done.err) != model[slot].err || int'(done.err_off) != model[slot].err_off ||
              done.poisoned != model[slot].due_poisoned) begin
            fail($sformatf(
                 "slot %0d done with err %0d at %0d poisoned %0d, expected err %0d at %0d",
                 slot,
                 done.err,
                 done.err_off,
                 done.poisoned,
                 model[slot].err,
                 model[slot].err_off
                 ));
          end
          if (model[slot].flush) begin
            flush_dones++;
            if (cycle - model[slot].due_cycle > worst_flush_wait) begin
              worst_flush_wait = int'(cycle - model[slot].due_cycle);
            end
          end else if (cycle - model[slot].due_cycle > 4) begin
            fail($sformatf(
                 "slot %0d done %0d cycles after its last report",
                 slot,
                 cycle - model[slot].due_cycle
                 ));
          end
          if (model[slot].err == ERR_ABORT) abort_dones++;
          model[slot].active = 1'b0;
          free_slots.push_back(slot);
        end
      end

      // Drop the reads of a function at its free step, after the dones of that cycle
      if (func_free_valid) begin
        for (int t = 0; t < SLOTS; t++) begin
          if (model[t].active && model[t].func == int'(func_free_func)) begin
            model[t].active = 1'b0;
            free_slots.push_back(t);
            freed_reads++;
          end
        end
      end
      issue_valid     <= next_issue;
      issue           <= next_issue_msg;
      rpt_valid       <= next_rpt;
      rpt             <= next_rpt_msg;
      rpte_valid      <= next_rpte;
      rpte            <= next_rpte_msg;
      func_free_valid <= next_free;
      func_free_func  <= MAX_FUNC_W'(next_free_func);
      next_issue = 1'b0;
      next_rpt   = 1'b0;
      next_rpte  = 1'b0;
      next_free  = 1'b0;
    end
  end

  // Random traffic: reads finish by bytes or end early, flush reads and dead reissues mix in
  task automatic random_step();
    int slot;
    if (chance(knob_issue_pct) && free_slots.size() > 0) begin
      if (chance(knob_flush_pct)) begin
        plan_issue(1'b1, chance(50), 1 + $urandom % 4096);
      end else begin
        plan_issue(1'b0, 1'b1, 1 + $urandom % 4096);
      end
    end else if (chance(knob_dead_pct)) begin
      // A dead reissue of a function in reset names a waiting or a free slot and is ignored
      slot = waiting_slot(-1);
      if (slot < 0 || chance(30)) slot = $urandom % SLOTS;
      if (!model[slot].active || !model[slot].flush) begin
        next_issue = 1'b1;
        next_issue_msg = issue_of(slot, 1 + $urandom % 4096, 1'b1, 1'b1, 1'b1);
      end
    end
    slot = waiting_slot(next_issue ? int'(next_issue_msg.slot) : -1);
    if (slot >= 0 && chance(knob_rpt_pct)) begin
      if (chance(knob_end_pct)) begin
        int pick;
        pick = $urandom % 3;
        plan_report(slot, RPT_END, 0, (pick == 0) ? ERR_ABORT : ((pick == 1) ? ERR_UR : ERR_CA),
                    1'b0);
      end else begin
        int bytes;
        bytes = 1 + $urandom % model[slot].remaining;
        if (chance(40)) bytes = model[slot].remaining;
        plan_report(slot, RPT_BYTES, bytes, ERR_NONE, chance(10));
      end

      // A restart rides beside a report of another read that it does not finish
      if (chance(knob_reset_pct)) begin
        int other;
        other = waiting_slot(slot);
        if (other >= 0 && !(next_issue && int'(next_issue_msg.slot) == other)) begin
          plan_restart(other);
        end
      end
    end
  endtask

  // Wait until every planned done has arrived
  task automatic drain(input string phase);
    int waited;
    bit pending;
    waited = 0;
    do begin
      @(negedge clk);
      pending = 1'b0;
      for (int t = 0; t < SLOTS; t++) begin
        if (model[t].active && model[t].due) pending = 1'b1;
      end
      waited++;
    end while (pending && waited < 2000);
    if (pending) begin
      fail($sformatf("%s: a done never arrived", phase));
    end
  endtask

  // Abort ends from the checker's sweep, at offsets from the bytes already reported
  task automatic abort_end_case();
    int slot;
    int cases;
    $display("phase abort ends");
    cases = 0;

    // Ended before any byte, after some bytes, right behind a report, and after a restart
    for (int i = 0; i < 4 && free_slots.size() > 0; i++) begin
      plan_issue(1'b0, 1'b1, 512 + 64 * i);
      slot = int'(next_issue_msg.slot);
      @(negedge clk);
      @(negedge clk);
      if (i >= 1) begin
        plan_report(slot, RPT_BYTES, 128, ERR_NONE, i == 2);
        @(negedge clk);
      end
      if (i == 3) begin
        plan_report(slot, RPT_BYTES, 64, ERR_NONE, 1'b0);
        plan_restart(slot);
        @(negedge clk);
        plan_report(slot, RPT_BYTES, 192, ERR_NONE, 1'b0);
        @(negedge clk);
      end
      plan_report(slot, RPT_END, 0, ERR_ABORT, 1'b0);
      @(negedge clk);
      cases++;
    end
    drain("abort ends");
    if (abort_dones < cases) fail("abort ends made too few dones");
  endtask

  // Flush reads of both kinds behind a run of finishing reports that delays them
  task automatic flush_case();
    int filled[$];
    int burst;
    int flush_before;
    $display("phase flush reads");
    flush_before = flush_dones;
    burst = (SLOTS / 2 < 2 * STREAMS) ? SLOTS / 2 : 2 * STREAMS;

    // Reads of one byte each, finished one a cycle later
    for (int i = 0; i < SLOTS / 2; i++) begin
      plan_issue(1'b0, 1'b1, 1);
      filled.push_back(int'(next_issue_msg.slot));
      @(negedge clk);
    end
    @(negedge clk);
    @(negedge clk);
    for (int i = 0; i < filled.size(); i++) begin
      plan_report(filled[i], RPT_BYTES, 1, ERR_NONE, 1'b0);
      if (i < burst && free_slots.size() > 0) begin
        plan_issue(1'b1, i % 2, 256);
      end else if (i % 3 == 0) begin
        // A dead reissue of a waiting read is ignored
        int slot;
        slot = filled[filled.size()-1];
        next_issue = 1'b1;
        next_issue_msg = issue_of(slot, 77, 1'b1, 1'b1, 1'b1);
      end
      @(negedge clk);
    end
    drain("flush reads");
    if (flush_dones - flush_before < burst) fail("flush reads made too few dones");
    $display("phase flush reads: %0d flush dones, the longest %0d cycles after issue",
             flush_dones - flush_before, worst_flush_wait);
  endtask

  // Free a function while its flush dones wait behind a run of finishing reports, then issue its
  // slots again to another function. No done of the freed reads may reach the new ones.
  task automatic func_free_case();
    int freed_func;
    int other_func;
    int filled[$];
    int flushes;
    int doomed[$];
    int reused[$];
    int free_at;
    // Eight slots cannot hold the run of dones that keeps the flush dones waiting
    if (SLOTS < 16) begin
      $display("phase function free: skipped with %0d slots", SLOTS);
      return;
    end
    $display("phase function free");
    freed_func = 1 % FUNCS;
    other_func = 0;
    flushes = (SLOTS / 8 > 1) ? SLOTS / 8 : 1;
    freed_reads = 0;

    // One-byte reads of another function, to be finished one a cycle
    issue_func = other_func;
    for (int i = 0; i < SLOTS / 2; i++) begin
      plan_issue(1'b0, 1'b1, 1);
      filled.push_back(int'(next_issue_msg.slot));
      @(negedge clk);
    end

    // A read of the function that still waits for bytes
    issue_func = freed_func;
    plan_issue(1'b0, 1'b1, 100);
    doomed.push_back(int'(next_issue_msg.slot));
    @(negedge clk);

    // Flush reads of both functions wait while every cycle scores a done
    free_at = flushes + 3;
    for (int i = 0; i < filled.size(); i++) begin
      plan_report(filled[i], RPT_BYTES, 1, ERR_NONE, 1'b0);
      if (i < flushes) begin
        issue_func = freed_func;
        plan_issue(1'b1, i % 2, 256);
        doomed.push_back(int'(next_issue_msg.slot));
      end else if (i == flushes) begin
        issue_func = other_func;
        plan_issue(1'b1, 1'b1, 256);
      end else if (i == free_at) begin
        next_free = 1'b1;
        next_free_func = freed_func;
      end else if (i > free_at + 2 && reused.size() < doomed.size()) begin
        issue_func = other_func;
        plan_issue(1'b0, 1'b1, 64, doomed[reused.size()]);
        reused.push_back(doomed[reused.size()]);
      end
      @(negedge clk);
    end
    if (reused.size() != doomed.size()) begin
      fail("function free: run of reports too short to issue every freed slot again");
    end
    if (freed_reads != doomed.size()) begin
      fail($sformatf(
           "function free: model dropped %0d reads, expected %0d", freed_reads, doomed.size()));
    end

    // Give a late done time to land on the new reads, then finish them
    repeat (40) @(negedge clk);
    foreach (reused[i]) begin
      plan_report(reused[i], RPT_BYTES, 64, ERR_NONE, 1'b0);
      @(negedge clk);
    end
    drain("function free");
    issue_func = -1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_scoreboard";
    end
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    dones = 0;
    flush_dones = 0;
    abort_dones = 0;
    worst_flush_wait = 0;
    issue = '0;
    rpt = '0;
    rpte = '0;
    next_issue = 1'b0;
    next_rpt = 1'b0;
    next_rpte = 1'b0;
    next_free = 1'b0;
    next_free_func = 0;
    issue_func = -1;
    freed_reads = 0;
    for (int t = 0; t < SLOTS; t++) begin
      model[t] = '0;
      free_slots.push_back(t);
    end
    $display("tb_scoreboard: build %0d, %0d slots", BUILD, SLOTS);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (!init_done) fail("init_done low after reset");

    abort_end_case();
    flush_case();
    func_free_case();

    $display("phase random: %0d cycles", RANDOM_CYCLES);
    knob_issue_pct = 40;
    knob_flush_pct = 20;
    knob_rpt_pct   = 90;
    knob_end_pct   = 10;
    knob_reset_pct = 5;
    knob_dead_pct  = 10;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      random_step();
      @(negedge clk);
    end

    // Finish every read still waiting
    for (int t = 0; t < SLOTS; t++) begin
      if (model[t].active && !model[t].flush && !model[t].due) begin
        plan_report(t, RPT_BYTES, model[t].remaining, ERR_NONE, 1'b0);
        @(negedge clk);
      end
    end
    drain("random");

    $display("%s: %0d dones, %0d flush, %0d abort, %0d errors", test_name, dones, flush_dones,
             abort_dones, errors);
    if (flush_dones == 0 || abort_dones == 0) begin
      fail("a cover point was never reached");
    end
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
