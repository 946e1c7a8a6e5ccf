// Scoreboard unit testbench

module tb_scoreboard;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned LANES = 2;

  // A report planned in one cycle is driven in the next, scored in the one after, and its done
  // is seen one cycle after that, always on the lane of its report
  localparam int unsigned DONE_LATENCY = 4;

  // Read issued in the cycle before a free step, still in the unit's issue register at the step
  localparam int FREE_ALONE = 0;
  localparam int FREE_BEHIND_OWN = 1;
  localparam int FREE_BEHIND_OTHER = 2;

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
    int     due_lane;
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
  logic        [     LANES-1:0] rpt_valid;
  gfr_sb_rpt_t [     LANES-1:0] rpt;
  logic        [     LANES-1:0] done_valid;
  gfr_done_t   [     LANES-1:0] done;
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
      .rpt_valid      (rpt_valid),
      .rpt            (rpt),
      .done_valid     (done_valid),
      .done           (done),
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

  // Coverage
  int pair_kinds[4][4];
  int two_dones;
  int flush_lane_dones[LANES];
  int frees_behind_own;
  int frees_behind_other;
  int forward_hits[LANES][2*LANES];
  int recent_slots[$];

  // Stimulus of the next cycle
  bit next_issue;
  gfr_issue_t next_issue_msg;
  bit next_rpt[LANES];
  gfr_sb_rpt_t next_rpt_msg[LANES];
  bit next_free;
  int next_free_func;
  int issue_func;
  int freed_reads;
  bit held_issue_valid;
  gfr_issue_t held_issue;

  // Knobs
  int knob_issue_pct;
  int knob_flush_pct;
  int knob_rpt_pct;
  int knob_pair_pct;
  int knob_end_pct;
  int knob_reset_pct;
  int knob_fence_pct;
  int knob_dead_pct;
  int knob_recent_pct;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      RPT_BYTES: return "bytes";
      RPT_END:   return "end";
      RPT_RESET: return "reset";
      default:   return "fence";
    endcase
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

  // Put a report on a lane, keeping the rules of the report port
  task automatic put_report(input int lane, input gfr_sb_rpt_t msg);
    if (next_rpt[lane]) begin
      $fatal(1, "testbench: lane %0d planned twice in cycle %0d", lane, cycle);
    end
    if (lane == 1 && !next_rpt[0]) begin
      $fatal(1, "testbench: lane 1 planned without lane 0 in cycle %0d", cycle);
    end
    if (lane == 1 && msg.kind != RPT_FENCE && next_rpt_msg[0].kind != RPT_FENCE &&
        msg.slot == next_rpt_msg[0].slot) begin
      $fatal(1, "testbench: both lanes planned for slot %0d in cycle %0d", msg.slot, cycle);
    end
    next_rpt[lane] = 1'b1;
    next_rpt_msg[lane] = msg;
    if (msg.kind != RPT_FENCE) begin
      recent_slots.push_front(int'(msg.slot));
      if (recent_slots.size() > 4) void'(recent_slots.pop_back());
    end
    if (lane == 1) begin
      pair_kinds[next_rpt_msg[0].kind][msg.kind]++;
    end
  endtask

  // Plan a report for an active read. The model applies it at once, since the unit keeps the
  // order of reports.
  task automatic plan_report(input int lane, input int slot, input int kind, input int bytes,
                             input int err, input bit poisoned);
    gfr_sb_rpt_t msg;
    msg = '0;
    msg.kind = 2'(kind);
    msg.slot = MAX_SLOT_W'(slot);
    msg.func = MAX_FUNC_W'(model[slot].func);
    msg.bytes = READ_LEN_W'(bytes);
    msg.poisoned = poisoned;
    msg.err = ERR_W'(err);
    put_report(lane, msg);
    if (kind == RPT_BYTES) begin
      model[slot].remaining -= bytes;
      model[slot].poisoned |= poisoned;
      if (model[slot].remaining == 0) begin
        model[slot].due = 1'b1;
        model[slot].err = ERR_NONE;
        model[slot].err_off = 0;
        model[slot].due_poisoned = model[slot].poisoned;
        model[slot].due_lane = lane;
        model[slot].due_cycle = cycle;
      end
    end else begin
      model[slot].due = 1'b1;
      model[slot].err = err;
      model[slot].err_off = model[slot].length - model[slot].remaining;
      model[slot].due_poisoned = model[slot].poisoned;
      model[slot].due_lane = lane;
      model[slot].due_cycle = cycle;
    end
  endtask

  // Plan a restart of a reissued read
  task automatic plan_restart(input int lane, input int slot);
    gfr_sb_rpt_t msg;
    msg = '0;
    msg.kind = 2'(RPT_RESET);
    msg.slot = MAX_SLOT_W'(slot);
    msg.func = MAX_FUNC_W'(model[slot].func);
    put_report(lane, msg);
    model[slot].remaining = model[slot].length;
    model[slot].poisoned  = 1'b0;
  endtask

  // Plan a fence, which names no slot; the slot field carries whatever is given
  task automatic plan_fence(input int lane, input int slot);
    gfr_sb_rpt_t msg;
    msg = '0;
    msg.kind = 2'(RPT_FENCE);
    msg.slot = MAX_SLOT_W'(slot);
    msg.func = MAX_FUNC_W'($urandom % FUNCS);
    put_report(lane, msg);
  endtask

  // Plan a report of the given kind, a finishing one for bytes unless told how many
  task automatic plan_kind(input int lane, input int slot, input int kind, input int bytes = -1,
                           input bit poisoned = 1'b0);
    case (kind)
      RPT_BYTES:
      plan_report(lane, slot, RPT_BYTES, (bytes < 0) ? model[slot].remaining : bytes, ERR_NONE,
                  poisoned);
      RPT_END: plan_report(lane, slot, RPT_END, 0, chance(50) ? ERR_UR : ERR_CA, 1'b0);
      RPT_RESET: plan_restart(lane, slot);
      default: plan_fence(lane, slot);
    endcase
  endtask

  // A read that may take a report now. The unit takes no report for a read in its issue cycle or
  // the next, so one planned two cycles after its issue is the first.
  function automatic bit can_report(input int slot);
    return model[slot].active && !model[slot].flush && !model[slot].due &&
        cycle >= model[slot].issue_cycle + 2;
  endfunction

  // A read that still waits for bytes, other than two slots
  function automatic int waiting_slot(input int other, input int other2 = -1);
    int start;
    if (chance(knob_recent_pct)) begin
      foreach (recent_slots[k]) begin
        if (recent_slots[k] != other && recent_slots[k] != other2 && can_report(
                recent_slots[k]
            )) begin
          return recent_slots[k];
        end
      end
    end
    start = $urandom % SLOTS;
    for (int k = 0; k < SLOTS; k++) begin
      int t;
      t = (start + k) % SLOTS;
      if (t != other && t != other2 && can_report(t)) begin
        return t;
      end
    end
    return -1;
  endfunction

  // Check one done lane against the model
  task automatic check_done(input int lane, input gfr_done_t msg, input bit lane0_scored);
    int slot;
    slot = int'(msg.slot);
    dones++;
    if (slot >= SLOTS || !model[slot].active) begin
      fail($sformatf("lane %0d done for slot %0d that holds no read", lane, slot));
      return;
    end
    if (!model[slot].due) begin
      fail($sformatf("lane %0d done for slot %0d before its last byte or end", lane, slot));
      return;
    end
    if (int'(msg.err) != model[slot].err || int'(msg.err_off) != model[slot].err_off ||
        msg.poisoned != model[slot].due_poisoned) begin
      fail($sformatf(
           "lane %0d slot %0d done with err %0d at %0d poisoned %0d, expected err %0d at %0d poisoned %0d",
           lane,
           slot,
           msg.err,
           msg.err_off,
           msg.poisoned,
           model[slot].err,
           model[slot].err_off,
           model[slot].due_poisoned
           ));
    end
    if (model[slot].flush) begin
      flush_dones++;
      flush_lane_dones[lane]++;
      if (lane == 1 && !lane0_scored) begin
        fail($sformatf("flush done of slot %0d on lane 1 while lane 0 had no scored done", slot));
      end
      if (cycle - model[slot].due_cycle > worst_flush_wait) begin
        worst_flush_wait = int'(cycle - model[slot].due_cycle);
      end
    end else begin
      if (lane != model[slot].due_lane) begin
        fail($sformatf(
             "slot %0d done on lane %0d, its report was on lane %0d",
             slot,
             lane,
             model[slot].due_lane
             ));
      end
      if (cycle - model[slot].due_cycle != DONE_LATENCY) begin
        fail($sformatf(
             "slot %0d done %0d cycles after its report, expected %0d",
             slot,
             cycle - model[slot].due_cycle,
             DONE_LATENCY
             ));
      end
    end
    if (model[slot].err == ERR_ABORT) abort_dones++;
    model[slot].active = 1'b0;
    free_slots.push_back(slot);
  endtask

  // Count the forwarding paths that the score stage uses on a slot that is not fresh
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < LANES; i++) begin
        if (u_scoreboard.sc_valid[i] && !u_scoreboard.sc_fresh[i] &&
            u_scoreboard.sc_rpt[i].kind != RPT_FENCE) begin
          for (int k = 0; k < LANES; k++) begin
            if (u_scoreboard.sc_forward[i].write[k]) forward_hits[i][k]++;
            if (u_scoreboard.sc_forward[i].past[k]) forward_hits[i][LANES+k]++;
          end
        end
      end
    end
  end

  // Drive the planned stimulus and check done
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      rpt_valid <= '0;
      func_free_valid <= 1'b0;
      func_free_func <= '0;
    end else begin
      bit lane0_scored;
      cycle++;
      lane0_scored = done_valid[0] && int'(done[0].slot) < SLOTS &&
          model[int'(done[0].slot)].active && !model[int'(done[0].slot)].flush;
      if (done_valid[0] && done_valid[1] && lane0_scored && int'(done[1].slot) < SLOTS &&
          model[int'(done[1].slot)].active && !model[int'(done[1].slot)].flush) begin
        two_dones++;
      end
      for (int i = 0; i < LANES; i++) begin
        if (done_valid[i]) begin
          check_done(i, done[i], lane0_scored);
        end
      end

      // Count free steps that meet a new read sent in the cycle before
      if (func_free_valid && held_issue_valid && !held_issue.reissue) begin
        if (held_issue.func == func_free_func) begin
          frees_behind_own++;
        end else begin
          frees_behind_other++;
        end
      end
      held_issue_valid = issue_valid;
      held_issue = issue;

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
      issue_valid <= next_issue;
      issue <= next_issue_msg;
      for (int i = 0; i < LANES; i++) begin
        rpt_valid[i] <= next_rpt[i];
        rpt[i] <= next_rpt_msg[i];
        next_rpt[i] = 1'b0;
        next_rpt_msg[i] = '0;
      end
      func_free_valid <= next_free;
      func_free_func  <= MAX_FUNC_W'(next_free_func);
      next_issue = 1'b0;
      next_free  = 1'b0;
    end
  end

  // Plan a random report on a lane, away from one slot
  task automatic random_report(input int lane, input int other);
    int slot;
    int bytes;
    if (chance(knob_fence_pct) && !(lane == 1 && next_rpt_msg[0].kind == RPT_FENCE)) begin
      // A fence may carry the slot of the other lane, which the unit must not take for a meeting
      plan_fence(lane, chance(50) && other >= 0 ? other : $urandom % SLOTS);
      return;
    end
    slot = waiting_slot(other, next_issue ? int'(next_issue_msg.slot) : -1);
    if (slot < 0) begin
      if (lane == 0) plan_fence(lane, $urandom % SLOTS);
      return;
    end
    if (chance(knob_end_pct)) begin
      int pick;
      pick = $urandom % 3;
      plan_report(lane, slot, RPT_END, 0, (pick == 0) ? ERR_ABORT : ((pick == 1) ? ERR_UR : ERR_CA),
                  1'b0);
    end else if (chance(knob_reset_pct)) begin
      plan_restart(lane, slot);
    end else begin
      bytes = 1 + $urandom % model[slot].remaining;
      if (chance(40)) bytes = model[slot].remaining;
      plan_report(lane, slot, RPT_BYTES, bytes, ERR_NONE, chance(10));
    end
  endtask

  // Random traffic: reads finish by bytes or end early on either lane, with restarts, fences,
  // flush reads and dead reissues mixed in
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
    if (chance(knob_rpt_pct)) begin
      random_report(0, -1);
      if (next_rpt[0] && chance(knob_pair_pct)) begin
        random_report(1, (next_rpt_msg[0].kind == RPT_FENCE) ? -1 : int'(next_rpt_msg[0].slot));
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

  // Finish every read that still waits, two a cycle
  task automatic finish_all();
    int lane;
    lane = 0;
    for (int t = 0; t < SLOTS; t++) begin
      if (model[t].active && !model[t].flush && !model[t].due &&
          cycle >= model[t].issue_cycle + 2) begin
        plan_report(lane, t, RPT_BYTES, model[t].remaining, ERR_NONE, 1'b0);
        lane++;
        if (lane == LANES) begin
          @(negedge clk);
          lane = 0;
        end
      end
    end
    @(negedge clk);
  endtask

  // Issue a read and return its slot
  task automatic new_read(input int length, output int slot);
    plan_issue(1'b0, 1'b1, length);
    slot = int'(next_issue_msg.slot);
    @(negedge clk);
  endtask

  // Abort ends from the checker's sweep, at offsets from the bytes already reported
  task automatic abort_end_case();
    int slot;
    int cases;
    $display("phase abort ends");
    cases = 0;

    // Ended before any byte, after some bytes, right behind a report, and after a restart
    for (int i = 0; i < 4 && free_slots.size() > 0; i++) begin
      new_read(512 + 64 * i, slot);
      @(negedge clk);
      if (i >= 1) begin
        plan_report(0, slot, RPT_BYTES, 128, ERR_NONE, i == 2);
        @(negedge clk);
      end
      if (i == 3) begin
        plan_report(0, slot, RPT_BYTES, 64, ERR_NONE, 1'b0);
        @(negedge clk);
        plan_restart(0, slot);
        @(negedge clk);
        plan_report(0, slot, RPT_BYTES, 192, ERR_NONE, 1'b0);
        @(negedge clk);
      end
      plan_report(0, slot, RPT_END, 0, ERR_ABORT, 1'b0);
      @(negedge clk);
      cases++;
    end
    drain("abort ends");
    if (abort_dones < cases) fail("abort ends made too few dones");
  endtask

  // Two reports in one cycle, of every pair of kinds but two fences, which the writer never
  // sends together. Each read has taken bytes before, some of them poisoned.
  task automatic pair_case();
    int first;
    int second;
    $display("phase report pairs");
    for (int k0 = RPT_BYTES; k0 <= RPT_FENCE; k0++) begin
      for (int k1 = RPT_BYTES; k1 <= RPT_FENCE; k1++) begin
        if (k0 == RPT_FENCE && k1 == RPT_FENCE) continue;
        new_read(300 + $urandom % 200, first);
        new_read(300 + $urandom % 200, second);
        @(negedge clk);
        plan_report(0, first, RPT_BYTES, 100, ERR_NONE, 1'b1);
        plan_report(1, second, RPT_BYTES, 60, ERR_NONE, 1'b0);
        @(negedge clk);
        plan_kind(0, first, k0, -1, 1'b0);
        if (k1 == RPT_FENCE) begin
          plan_kind(1, first, k1);
        end else begin
          plan_kind(1, second, k1, -1, 1'b1);
        end
        @(negedge clk);
        finish_all();
      end
    end
    drain("report pairs");
  endtask

  // Reports of one slot in back-to-back cycles, alternating lanes, with a restart among them
  // and another read on the other lane
  task automatic alternate_case();
    int slot;
    int others[LANES];
    $display("phase alternating lanes");
    for (int round = 0; round < 4; round++) begin
      new_read(4000, slot);
      new_read(4000, others[0]);
      new_read(4000, others[1]);
      @(negedge clk);
      for (int c = 0; c < 12; c++) begin
        int lane;
        lane = (c + round) % LANES;
        if (lane == 1) begin
          plan_report(0, others[c%2], RPT_BYTES, 1 + $urandom % 8, ERR_NONE, 1'b0);
        end
        if (c == 6 && round >= 2) begin
          plan_restart(lane, slot);
        end else begin
          plan_report(lane, slot, RPT_BYTES, 1 + $urandom % 40, ERR_NONE, c == 3);
        end
        if (lane == 0 && c % 3 != 0) begin
          plan_report(1, others[c%2], RPT_BYTES, 1 + $urandom % 8, ERR_NONE, 1'b0);
        end
        @(negedge clk);
      end
      if (round % 2 == 0) begin
        plan_report(round % LANES, slot, RPT_END, 0, ERR_UR, 1'b0);
      end else begin
        plan_report(0, others[0], RPT_BYTES, 1, ERR_NONE, 1'b0);
        plan_report(1, slot, RPT_BYTES, model[slot].remaining, ERR_NONE, 1'b0);
      end
      @(negedge clk);
      finish_all();
    end
    drain("alternating lanes");
  endtask

  // A report one or two cycles after one of the same slot, from either lane to either lane. The
  // second ends the read, so its offset or count shows the forwarded progress.
  task automatic forward_case();
    int slot;
    int filler;
    int extra;
    $display("phase forwarding across lanes");
    for (int distance = 1; distance <= 2; distance++) begin
      for (int first_lane = 0; first_lane < LANES; first_lane++) begin
        for (int second_lane = 0; second_lane < LANES; second_lane++) begin
          for (int ending = 0; ending < 2; ending++) begin
            new_read(1024, slot);
            new_read(4000, filler);
            new_read(4000, extra);
            @(negedge clk);
            if (first_lane == 1) plan_report(0, filler, RPT_BYTES, 3, ERR_NONE, 1'b0);
            plan_report(first_lane, slot, RPT_BYTES, 100 + $urandom % 200, ERR_NONE, ending == 1);
            @(negedge clk);
            if (distance == 2) begin
              // Other slots in between, on both lanes
              plan_report(0, extra, RPT_BYTES, 5, ERR_NONE, 1'b0);
              plan_report(1, filler, RPT_BYTES, 7, ERR_NONE, 1'b0);
              @(negedge clk);
            end
            if (second_lane == 1) plan_report(0, filler, RPT_BYTES, 2, ERR_NONE, 1'b0);
            if (ending == 0) begin
              plan_report(second_lane, slot, RPT_END, 0, ERR_CA, 1'b0);
            end else begin
              plan_report(second_lane, slot, RPT_BYTES, model[slot].remaining, ERR_NONE, 1'b0);
            end
            @(negedge clk);
            finish_all();
          end
        end
      end
    end
    drain("forwarding across lanes");
  endtask

  // A restart beside a report of another slot, on either lane, then reports of the restarted
  // slot one and two cycles later
  task automatic reset_beside_case();
    int restarted;
    int other;
    $display("phase restart beside a report");
    for (int reset_lane = 0; reset_lane < LANES; reset_lane++) begin
      for (int other_kind = RPT_BYTES; other_kind <= RPT_FENCE; other_kind++) begin
        new_read(700, restarted);
        new_read(700, other);
        @(negedge clk);
        plan_report(0, restarted, RPT_BYTES, 200, ERR_NONE, 1'b1);
        plan_report(1, other, RPT_BYTES, 100, ERR_NONE, 1'b0);
        @(negedge clk);
        if (reset_lane == 0) begin
          plan_restart(0, restarted);
          plan_kind(1, (other_kind == RPT_FENCE) ? restarted : other, other_kind);
        end else begin
          plan_kind(0, (other_kind == RPT_FENCE) ? restarted : other, other_kind);
          plan_restart(1, restarted);
        end
        @(negedge clk);
        plan_report(0, restarted, RPT_BYTES, 50, ERR_NONE, 1'b0);
        @(negedge clk);
        plan_report(0, restarted, RPT_END, 0, ERR_ABORT, 1'b0);
        @(negedge clk);
        finish_all();
      end
    end
    drain("restart beside a report");
  endtask

  // Flush reads of both kinds behind a run of finishing reports that delays them. Two dones a
  // cycle hold every flush done, one a cycle sends them on lane 1, none sends them on lane 0.
  task automatic flush_case();
    int filled[$];
    int burst;
    int issued;
    int flush_before;
    int lane1_before;
    int lane;
    $display("phase flush reads");
    flush_before = flush_dones;
    lane1_before = flush_lane_dones[1];
    burst = (SLOTS / 2 < 2 * STREAMS) ? SLOTS / 2 : 2 * STREAMS;

    // Reads of one byte each
    for (int i = 0; i < SLOTS / 2; i++) begin
      plan_issue(1'b0, 1'b1, 1);
      filled.push_back(int'(next_issue_msg.slot));
      @(negedge clk);
    end
    @(negedge clk);
    @(negedge clk);

    // Finish the first half two a cycle and the rest one a cycle, with a flush read in every
    // cycle until the burst is issued
    issued = 0;
    lane   = 0;
    for (int i = 0; i < filled.size(); i++) begin
      plan_report(lane, filled[i], RPT_BYTES, 1, ERR_NONE, 1'b0);
      if (lane == 0) begin
        if (issued < burst && free_slots.size() > 0) begin
          plan_issue(1'b1, issued % 2, 256);
          issued++;
        end else if (i % 3 == 0) begin
          // A dead reissue of a waiting read is ignored
          next_issue = 1'b1;
          next_issue_msg = issue_of(filled[filled.size()-1], 77, 1'b1, 1'b1, 1'b1);
        end
      end
      if (lane == 0 && i < filled.size() / 2) begin
        lane = 1;
      end else begin
        lane = 0;
        @(negedge clk);
      end
    end
    while (issued < burst && free_slots.size() > 0) begin
      plan_issue(1'b1, issued % 2, 256);
      issued++;
      @(negedge clk);
    end
    drain("flush reads");
    if (flush_dones - flush_before < burst) fail("flush reads made too few dones");

    // Eight slots leave too short a run of single dones for the flush picks to reach it
    if (SLOTS >= 16 && flush_lane_dones[1] == lane1_before) begin
      fail("no flush done beside a scored done");
    end
    $display("phase flush reads: %0d flush dones, %0d on lane 1, the longest %0d cycles after %s",
             flush_dones - flush_before, flush_lane_dones[1] - lane1_before, worst_flush_wait,
             "issue");
  endtask

  // Free a function while its flush dones wait behind a run of finishing reports, then issue its
  // slots again to another function. No done of the freed reads may reach the new ones. A flush
  // read sent in the cycle before the free step meets the step in the unit's issue register. One
  // of the freed function is dropped with the others, and one of another function must still be
  // done, as must every other function's read.
  task automatic func_free_case(input int behind);
    int freed_func;
    int other_func;
    int filled[$];
    int flushes;
    int doomed[$];
    int reused[$];
    int free_at;
    int next;
    // Eight slots cannot hold the run of dones that keeps the flush dones waiting
    if (SLOTS < 16) begin
      $display("phase function free: skipped with %0d slots", SLOTS);
      return;
    end
    case (behind)
      FREE_BEHIND_OWN: $display("phase function free: a read of the function one cycle ahead");
      FREE_BEHIND_OTHER:
      $display("phase function free: a read of another function one cycle ahead");
      default: $display("phase function free");
    endcase
    freed_func = 1 % FUNCS;
    other_func = 0;
    flushes = (SLOTS / 8 > 1) ? SLOTS / 8 : 1;
    freed_reads = 0;

    // One-byte reads of another function, to be finished two a cycle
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

    // Flush reads of both functions wait while both lanes score a done in every cycle, until
    // just after the free step
    free_at = flushes + 3;
    next = 0;
    for (int i = 0; next < filled.size(); i++) begin
      plan_report(0, filled[next], RPT_BYTES, 1, ERR_NONE, 1'b0);
      next++;
      if (i <= free_at + 2 && next < filled.size()) begin
        plan_report(1, filled[next], RPT_BYTES, 1, ERR_NONE, 1'b0);
        next++;
      end
      if (i < flushes) begin
        issue_func = freed_func;
        plan_issue(1'b1, i % 2, 256);
        doomed.push_back(int'(next_issue_msg.slot));
      end else if (i == flushes) begin
        issue_func = other_func;
        plan_issue(1'b1, 1'b1, 256);
      end else if (i == free_at - 1 && behind == FREE_BEHIND_OWN) begin
        issue_func = freed_func;
        plan_issue(1'b1, 1'b1, 256);
        doomed.push_back(int'(next_issue_msg.slot));
      end else if (i == free_at - 1 && behind == FREE_BEHIND_OTHER) begin
        issue_func = other_func;
        plan_issue(1'b1, 1'b0, 256);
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
      plan_report(0, reused[i], RPT_BYTES, 64, ERR_NONE, 1'b0);
      @(negedge clk);
    end
    drain("function free");
    issue_func = -1;
  endtask

  // Fail unless a case was reached
  task automatic need(input bit hit, input string what);
    if (!hit) fail($sformatf("case not reached: %s", what));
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
    two_dones = 0;
    issue = '0;
    rpt = '0;
    next_issue = 1'b0;
    next_free = 1'b0;
    next_free_func = 0;
    issue_func = -1;
    freed_reads = 0;
    frees_behind_own = 0;
    frees_behind_other = 0;
    held_issue_valid = 1'b0;
    held_issue = '0;
    knob_recent_pct = 0;
    for (int i = 0; i < LANES; i++) begin
      next_rpt[i] = 1'b0;
      next_rpt_msg[i] = '0;
      flush_lane_dones[i] = 0;
      for (int k = 0; k < 2 * LANES; k++) forward_hits[i][k] = 0;
    end
    for (int k0 = 0; k0 < 4; k0++) begin
      for (int k1 = 0; k1 < 4; k1++) pair_kinds[k0][k1] = 0;
    end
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
    pair_case();
    alternate_case();
    forward_case();
    reset_beside_case();
    flush_case();
    func_free_case(FREE_ALONE);
    func_free_case(FREE_BEHIND_OWN);
    func_free_case(FREE_BEHIND_OTHER);

    $display("phase random: %0d cycles", RANDOM_CYCLES);
    knob_issue_pct  = 40;
    knob_flush_pct  = 20;
    knob_rpt_pct    = 90;
    knob_pair_pct   = 60;
    knob_end_pct    = 10;
    knob_reset_pct  = 6;
    knob_fence_pct  = 4;
    knob_dead_pct   = 10;
    knob_recent_pct = 50;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      random_step();
      @(negedge clk);
    end
    knob_recent_pct = 0;
    @(negedge clk);
    @(negedge clk);
    finish_all();
    drain("random");
    for (int t = 0; t < SLOTS; t++) begin
      if (model[t].active) fail($sformatf("slot %0d still open at the end", t));
    end

    $display(
        "%s: %0d dones, %0d flush (%0d on lane 1), %0d abort, %0d cycles with two scored dones",
        test_name, dones, flush_dones, flush_lane_dones[1], abort_dones, two_dones);
    for (int i = 0; i < LANES; i++) begin
      $display("lane %0d forwarded from write registers %0d %0d, past registers %0d %0d", i,
               forward_hits[i][0], forward_hits[i][1], forward_hits[i][2], forward_hits[i][3]);
    end
    need(flush_lane_dones[0] > 0 && flush_lane_dones[1] > 0, "flush dones on both lanes");
    need(abort_dones > 0, "abort end");
    if (SLOTS >= 16) begin
      need(frees_behind_own > 0, "free step one cycle after a read of its function");
      need(frees_behind_other > 0, "free step one cycle after a read of another function");
    end
    need(two_dones > 0, "two scored dones in one cycle");
    for (int k0 = 0; k0 < 4; k0++) begin
      for (int k1 = 0; k1 < 4; k1++) begin
        if (k0 != RPT_FENCE || k1 != RPT_FENCE) begin
          need(pair_kinds[k0][k1] > 0, $sformatf(
               "%s on lane 0 beside %s on lane 1", kind_name(k0), kind_name(k1)));
        end
      end
    end
    for (int i = 0; i < LANES; i++) begin
      for (int k = 0; k < 2 * LANES; k++) begin
        need(forward_hits[i][k] > 0, $sformatf(
             "lane %0d forwarded from the %s register of lane %0d",
             i,
             (k < LANES) ? "write" : "past",
             k % LANES
             ));
      end
    end
    $display("%s: %0d errors", test_name, errors);
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
