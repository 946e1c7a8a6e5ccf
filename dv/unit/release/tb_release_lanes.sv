// Release done lanes testbench

module tb_release_lanes;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned LINK_W = SLOT_W + OUT_BEATS_W + FUNC_W + 1;
  localparam int unsigned RANDOM_STREAMS = (STREAMS < 8) ? STREAMS : 8;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // A done head of a current or candidate stream is granted two cycles after its done is on
  // the port: the done is registered, the grant is decided, and the grant register is loaded
  localparam int unsigned DONE_TO_GRANT = 2;

  // One read as the bench issued it
  typedef struct {
    bit     live;
    int     stream;
    int     func;
    int     beats;
    int     left;
    bit     flush;
    bit     has_tag;
    int     err;
    bit     granted;
    bit     last_granted;
    bit     early_sent;
    bit     done_sent;
    longint issue_cycle;
    longint done_cycle;
    longint due;
    longint grant_cycle;
  } read_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  gfr_func_cfg_t   [       FUNCS-1:0]               func_cfg;
  gfr_stream_cfg_t [     STREAMS-1:0]               stream_cfg;
  logic            [       FUNCS-1:0]               func_quiesce;
  logic            [     STREAMS-1:0]               stream_halted;
  logic                                             issue_valid;
  gfr_issue_t                                       issue;
  logic                                             early_valid;
  gfr_early_t                                       early;
  logic            [             1:0]               done_valid;
  gfr_done_t       [             1:0]               done;
  logic                                             credit_valid;
  logic            [     TDEST_W-1:0]               credit_stream;
  logic            [CREDIT_RET_W-1:0]               credit_count;
  logic            [     STREAMS-1:0][CREDIT_W-1:0] stream_credits;
  logic                                             grant_valid;
  logic                                             grant_ready;
  gfr_grant_t                                       grant;
  logic                                             eg_done_valid;
  gfr_eg_done_t                                     eg_done;
  logic                                             slot_free_valid;
  gfr_slot_free_t                                   slot_free;
  logic                                             func_free_valid;
  logic            [  MAX_FUNC_W-1:0]               func_free_func;
  logic            [       FUNCS-1:0]               grant_func_queued;
  gfr_evt_t                                         evt;
  gfr_evt_func_t                                    evt_func;
  logic                                             init_done;
  logic            [     STREAMS-1:0]               stream_open;
  logic            [     STREAMS-1:0]               stream_reads_left;
  logic            [     STREAMS-1:0]               stream_closing;

  gfr_release_seq #(
      .CFG(CFG)
  ) u_release_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    (stream_halted),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       (done_valid),
      .done             (done),
      .credit_valid     (credit_valid),
      .credit_stream    (credit_stream),
      .credit_count     (credit_count),
      .stream_credits   (stream_credits),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .grant_func_queued(grant_func_queued),
      .evt              (evt),
      .evt_func         (evt_func),
      .stream_open      (stream_open),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing)
  );

  // Check the sequencer against the release properties, with both done lanes. A done head with
  // credit may wait 48 cycles in the random phase, where up to eight streams of weight one take
  // turns of at most four grants each.
  bind gfr_release_seq gfr_release_props #(
      .STREAMS   (STREAMS),
      .SLOTS     (SLOTS),
      .FUNCS     (FUNCS),
      .GRANT_WAIT(48)
  ) u_release_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .stream_cfg     (stream_cfg),
      .func_quiesce   (func_quiesce),
      .issue_valid    (issue_valid),
      .issue          (issue),
      .early_valid    (early_valid),
      .early          (early),
      .done_valid     (done_valid),
      .done           (done),
      .credit_valid   (credit_valid),
      .credit_stream  (credit_stream),
      .credit_count   (credit_count),
      .stream_credits (stream_credits),
      .grant_valid    (grant_valid),
      .grant_ready    (grant_ready),
      .grant          (grant),
      .eg_done_valid  (eg_done_valid),
      .eg_done        (eg_done),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func),
      .head_valid     (head_valid),
      .head_slot      (head_slot),
      .kill           (kill),
      .grant_fire     (grant_fire),
      .grant_new      (grant_new)
  );

  // Model state
  string test_name;
  int errors;
  longint cycle;
  read_t reads[SLOTS];
  int list_q[STREAMS][$];
  int free_slots[$];
  int release_q[$];
  longint release_due[$];
  int free_expect[$];
  int grants;
  int grants_of_slot[SLOTS];
  longint returned[STREAMS];
  longint consumed[STREAMS];
  int owed[STREAMS];
  int knob_ready_pct;
  int knob_lane1_only_pct;
  int knob_err_pct;
  int knob_flush_pct;
  int knob_early_pct;
  int knob_credit_pct;

  // Cover points
  int cov_two_dones;
  int cov_lane1_alone;
  int cov_fetch_race[2];
  int cov_fetch_wait_race[2];
  int cov_seen_head[2];
  int cov_seen_behind[2];
  int cov_err_lane[2];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic seen_on(input int lane, input logic [SLOT_W-1:0] slot);
    return u_release_seq.u_list.done_seen[lane] && (u_release_seq.u_list.done_slot[lane] == slot);
  endfunction

  // Check every grant, slot return and credit at the clock edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Dones of this cycle
      if (done_valid == 2'b11) cov_two_dones++;
      if (done_valid == 2'b10) cov_lane1_alone++;
      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          int slot;
          slot = int'(done[lane].slot);
          if (done[lane].err != ERR_W'(ERR_NONE)) cov_err_lane[lane]++;
          reads[slot].done_cycle = cycle;
        end
      end

      // Registered dones that meet a fetch return, a fetch in flight, or a window place
      for (int lane = 0; lane < 2; lane++) begin
        if (u_release_seq.u_list.fetch_ret_valid && seen_on(
                lane, u_release_seq.u_list.fetch_ret.slot
            )) begin
          cov_fetch_race[lane]++;
        end
        if (u_release_seq.u_list.fetch_wait_valid && seen_on(
                lane, u_release_seq.u_list.link_rdata[LINK_W-1-:SLOT_W]
            )) begin
          cov_fetch_wait_race[lane]++;
        end
        for (int s = 0; s < STREAMS; s++) begin
          for (int k = 0; k < 4; k++) begin
            if (u_release_seq.u_list.filled[s][k] && seen_on(
                    lane, u_release_seq.u_list.ring[s][k].slot
                )) begin
              if (u_release_seq.u_list.head_pick[s][k]) cov_seen_head[lane]++;
              else cov_seen_behind[lane]++;
            end
          end
        end
      end

      // Grants taken by the egress
      if (grant_valid && grant_ready) begin
        int slot;
        int stream;
        slot   = int'(grant.slot);
        stream = int'(grant.stream);
        if (grant.close) begin
          fail("null beat granted although no function was reset");
        end else if (stream >= STREAMS || list_q[stream].size() == 0) begin
          fail($sformatf("grant of slot %0d on stream %0d, which lists no read", slot, stream));
        end else if (list_q[stream][0] != slot) begin
          fail($sformatf(
               "grant of slot %0d on stream %0d, whose head is slot %0d",
               slot,
               stream,
               list_q[stream][0]
               ));
        end else begin
          read_t read;
          read = reads[slot];
          if (!read.done_sent || cycle < read.done_cycle + DONE_TO_GRANT) begin
            fail($sformatf("slot %0d granted before its done took effect", slot));
          end
          if (int'(grant.beats) > read.left || grant.read_last != (int'(grant.beats) == read.left)
              || grant.read_first != !read.granted || int'(grant.func) != read.func) begin
            fail($sformatf(
                 "grant of slot %0d: %0d beats of %0d left, first %0d, last %0d, func %0d",
                 slot,
                 grant.beats,
                 read.left,
                 grant.read_first,
                 grant.read_last,
                 grant.func
                 ));
          end
          if (longint'(grant.beats) > returned[stream] - consumed[stream]) begin
            fail($sformatf(
                 "grant of %0d beats on stream %0d beyond its credits", grant.beats, stream));
          end
          consumed[stream] += longint'(grant.beats);
          owed[stream] += int'(grant.beats);
          reads[slot].left -= int'(grant.beats);
          if (!read.granted) reads[slot].grant_cycle = cycle;
          reads[slot].granted = 1'b1;
          grants_of_slot[slot]++;
          grants++;
          if (grant.read_last) begin
            void'(list_q[stream].pop_front());
            reads[slot].last_granted = 1'b1;
            release_q.push_back(slot);
            release_due.push_back(cycle + 1 + ($urandom % 4));
          end
        end
      end

      // Slot returns, one cycle after the release
      if (slot_free_valid) begin
        if (free_expect.size() == 0) begin
          fail("slot_free without a release");
        end else begin
          int slot;
          bit tag_expected;
          slot = free_expect.pop_front();
          tag_expected = reads[slot].has_tag &&
              !(reads[slot].err == ERR_ABORT && !reads[slot].flush);
          if (int'(slot_free.slot) != slot || int'(slot_free.stream) != reads[slot].stream ||
              slot_free.flush != reads[slot].flush || slot_free.free_tag != tag_expected) begin
            fail($sformatf(
                 "slot_free of slot %0d, flush %0d, free_tag %0d, expected slot %0d, %0d, %0d",
                 slot_free.slot,
                 slot_free.flush,
                 slot_free.free_tag,
                 slot,
                 reads[slot].flush,
                 tag_expected
                 ));
          end
          reads[slot].live = 1'b0;
          free_slots.push_back(slot);
        end
      end
      if (eg_done_valid) begin
        free_expect.push_back(int'(eg_done.slot));
      end
    end
  end

  // Drive the release of finished reads, and return the credits that the egress took
  always @(negedge clk) begin
    eg_done_valid = 1'b0;
    eg_done = '0;
    credit_valid = 1'b0;
    if (rst_n && release_q.size() != 0 && release_due[0] <= cycle) begin
      int slot;
      slot = release_q.pop_front();
      void'(release_due.pop_front());
      eg_done_valid  = 1'b1;
      eg_done.slot   = MAX_SLOT_W'(slot);
      eg_done.stream = MAX_STREAM_W'(reads[slot].stream);
      eg_done.func   = MAX_FUNC_W'(reads[slot].func);
    end
    if (rst_n && chance(knob_credit_pct)) begin
      int start;
      start = $urandom % STREAMS;
      for (int k = 0; k < STREAMS; k++) begin
        int s;
        s = (start + k) % STREAMS;
        if (owed[s] > 0) begin
          int count;
          count = 1 + ($urandom % owed[s]);
          if (count > 255) count = 255;
          credit_valid  = 1'b1;
          credit_stream = TDEST_W'(s);
          credit_count  = CREDIT_RET_W'(count);
          returned[s] += count;
          owed[s] -= count;
          break;
        end
      end
    end
    if (rst_n) begin
      grant_ready = chance(knob_ready_pct);
    end
  end

  // Issue a read of a stream as a whole one-read descriptor, and list it
  task automatic issue_read(input int stream, input int beats, input bit flush, output int slot);
    int pick;
    pick = $urandom % free_slots.size();
    slot = free_slots[pick];
    free_slots.delete(pick);
    reads[slot] = '{
        live: 1'b1,
        stream: stream,
        func: int'(stream_cfg[stream].func),
        beats: beats,
        left: beats,
        flush: flush,
        has_tag: !flush || chance(50),
        err: flush ? ERR_ABORT : ERR_NONE,
        granted: 1'b0,
        last_granted: 1'b0,
        early_sent: 1'b0,
        done_sent: 1'b0,
        issue_cycle: cycle,
        done_cycle: NEVER,
        due: NEVER,
        grant_cycle: NEVER
    };
    list_q[stream].push_back(slot);
    issue = '0;
    issue.flush = flush;
    issue.has_tag = reads[slot].has_tag;
    issue.slot = MAX_SLOT_W'(slot);
    issue.tag = MAX_TAG_IDX_W'(slot);
    issue.stream = MAX_STREAM_W'(stream);
    issue.func = stream_cfg[stream].func;
    issue.length = READ_LEN_W'(beats * DB);
    issue.out_beats = OUT_BEATS_W'(beats);
    issue.desc_first = 1'b1;
    issue.desc_last = 1'b1;
    issue_valid = 1'b1;
  endtask

  // Drive one cycle of early notice and up to two dones, then clear them. A slot of -1 sends
  // nothing on its lane.
  task automatic send(input int early_slot, input int lane0_slot, input int lane1_slot);
    int slots[2];
    slots = '{lane0_slot, lane1_slot};
    if (early_slot >= 0) begin
      early_valid = 1'b1;
      early = '{slot: MAX_SLOT_W'(early_slot), tag: MAX_TAG_IDX_W'(early_slot)};
      reads[early_slot].early_sent = 1'b1;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (slots[lane] >= 0) begin
        int slot;
        slot = slots[lane];
        done_valid[lane] = 1'b1;
        done[lane] = '{
            slot: MAX_SLOT_W'(slot),
            err: ERR_W'(reads[slot].err),
            err_off: '0,
            poisoned: 1'b0
        };
        reads[slot].done_sent = 1'b1;
      end
    end
  endtask

  task automatic clear_inputs();
    issue_valid = 1'b0;
    early_valid = 1'b0;
    done_valid  = '0;
  endtask

  // Wait for the next cycle's inputs
  task automatic step(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      clear_inputs();
    end
  endtask

  task automatic wait_granted(input string name, input int slot, input int limit);
    int waited;
    waited = 0;
    while (!reads[slot].granted && waited < limit) begin
      step();
      waited++;
    end
    if (!reads[slot].granted) begin
      fail($sformatf("%s: slot %0d not granted within %0d cycles of its done", name, slot, limit));
    end
  endtask

  // Wait until every listed read has been granted and released
  task automatic wait_drained(input string name, input int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = release_q.size() != 0 || free_expect.size() != 0;
      for (int s = 0; s < STREAMS; s++) begin
        if (list_q[s].size() != 0) busy = 1'b1;
      end
      if (busy) begin
        step();
        waited++;
      end
    end while (busy && waited < limit);
    if (busy) begin
      fail($sformatf("%s did not drain in %0d cycles", name, limit));
      for (int s = 0; s < STREAMS; s++) begin
        if (list_q[s].size() != 0) begin
          $display("  stream %0d: %0d reads listed, head slot %0d done %0d, credits %0d", s,
                   list_q[s].size(), list_q[s][0], reads[list_q[s][0]].done_sent,
                   stream_credits[s]);
        end
      end
    end
    step(3);
  endtask

  // Check that a read was granted exactly a given number of cycles after a reference cycle
  task automatic expect_grant(input string name, input int slot, input longint at);
    if (reads[slot].grant_cycle != at) begin
      fail(
          $sformatf(
          "%s: slot %0d granted at cycle %0d, expected %0d", name, slot, reads[slot].grant_cycle, at
          ));
    end
  endtask

  // Issue reads of one beat on a stream, each in its own cycle
  task automatic issue_reads(input int stream, input int count, output int slots[$]);
    slots.delete();
    for (int k = 0; k < count; k++) begin
      int slot;
      issue_read(stream, 1, 1'b0, slot);
      slots.push_back(slot);
      step();
    end
  endtask

  // A read done on lane 1 alone is granted as fast as one done on lane 0
  task automatic lane1_alone_case();
    int slots[$];
    longint done_at;
    $display("phase lane 1 alone: done of a head read on one lane, latency of each lane");
    for (int k = 0; k < 6; k++) begin
      int lane;
      lane = (k < 4) ? 1 : 0;
      issue_reads(0, 1, slots);
      step(2);
      send(slots[0], -1, -1);
      step(8);
      if (lane == 1) send(-1, -1, slots[0]);
      else send(-1, slots[0], -1);
      done_at = cycle + 1;
      step();
      wait_granted("lane 1 alone", slots[0], 20);
      expect_grant($sformatf("lane %0d alone", lane), slots[0], done_at + DONE_TO_GRANT);
      wait_drained("lane 1 alone", 200);
    end
  endtask

  // Two dones of one stream window in one cycle: the head with the read behind it, then two
  // reads behind a head that is done later
  task automatic same_window_case();
    int slots[$];
    longint done_at;
    $display("phase same window: two dones of one stream in one cycle");
    issue_reads(0, 4, slots);
    step(2);
    send(slots[0], -1, -1);
    step(8);
    send(-1, slots[1], slots[0]);
    done_at = cycle + 1;
    step();
    wait_granted("same window", slots[1], 20);
    expect_grant("same window head", slots[0], done_at + DONE_TO_GRANT);
    expect_grant("same window second", slots[1], done_at + DONE_TO_GRANT + 1);
    send(-1, slots[3], slots[2]);
    step();
    wait_drained("same window", 200);

    // Mark two reads behind the head, then finish the head alone on lane 1
    issue_reads(0, 4, slots);
    step(2);
    send(slots[0], -1, -1);
    step(8);
    send(-1, slots[2], slots[1]);
    step(6);
    if (reads[slots[0]].granted || reads[slots[1]].granted) begin
      fail("same window: a read behind a head that is not done was granted");
    end
    send(-1, -1, slots[0]);
    done_at = cycle + 1;
    step();
    wait_granted("same window behind", slots[2], 20);
    expect_grant("same window behind, head", slots[0], done_at + DONE_TO_GRANT);
    expect_grant("same window behind, second", slots[1], done_at + DONE_TO_GRANT + 1);
    expect_grant("same window behind, third", slots[2], done_at + DONE_TO_GRANT + 2);
    send(-1, slots[3], -1);
    step();
    wait_drained("same window behind", 200);
  endtask

  // The heads of two streams done in one cycle, in both lane orders. One of them is the
  // candidate and is granted at once, and the other follows through the pick.
  task automatic two_streams_case();
    int first[$];
    int second[$];
    longint done_at;
    if (STREAMS < 2) return;
    $display("phase two streams: the heads of two streams done in one cycle");
    for (int order = 0; order < 2; order++) begin
      longint earliest;
      longint latest;
      issue_reads(0, 2, first);
      issue_reads(1, 2, second);
      step(2);
      send(first[0], -1, -1);
      step();
      send(second[0], -1, -1);
      step(8);
      if (order == 0) send(-1, first[0], second[0]);
      else send(-1, second[0], first[0]);
      done_at = cycle + 1;
      step();
      wait_granted("two streams", first[0], 20);
      wait_granted("two streams", second[0], 20);
      earliest = (reads[first[0]].grant_cycle < reads[second[0]].grant_cycle) ?
          reads[first[0]].grant_cycle : reads[second[0]].grant_cycle;
      latest = (reads[first[0]].grant_cycle > reads[second[0]].grant_cycle) ?
          reads[first[0]].grant_cycle : reads[second[0]].grant_cycle;
      if (earliest != done_at + DONE_TO_GRANT || latest > done_at + DONE_TO_GRANT + 4) begin
        fail($sformatf(
             "two streams: heads granted %0d and %0d cycles after their dones",
             earliest - done_at,
             latest - done_at
             ));
      end
      send(-1, first[1], second[1]);
      step();
      wait_drained("two streams", 200);
    end
  endtask

  // One done at the head of the candidate stream and one behind the head of another stream, in
  // one cycle. The read behind keeps its mark until its own head is done.
  task automatic head_and_behind_case();
    int ahead[$];
    int behind[$];
    longint done_at;
    if (STREAMS < 2) return;
    $display("phase head and behind: a done at one stream's head and one behind another's");
    for (int order = 0; order < 2; order++) begin
      issue_reads(0, 2, behind);
      issue_reads(1, 1, ahead);
      step(2);
      send(ahead[0], -1, -1);
      step(8);
      if (order == 0) send(-1, behind[1], ahead[0]);
      else send(-1, ahead[0], behind[1]);
      done_at = cycle + 1;
      step();
      wait_granted("head and behind", ahead[0], 20);
      expect_grant("head and behind, head", ahead[0], done_at + DONE_TO_GRANT);
      step(10);
      if (reads[behind[0]].granted || reads[behind[1]].granted) begin
        fail("head and behind: a read of a stream whose head is not done was granted");
      end

      // Finish the head of the other stream, which then takes both reads in a row
      send(behind[0], -1, -1);
      step(8);
      send(-1, (order == 0) ? -1 : behind[0], (order == 0) ? behind[0] : -1);
      done_at = cycle + 1;
      step();
      wait_granted("head and behind", behind[1], 20);
      expect_grant("head and behind, later head", behind[0], done_at + DONE_TO_GRANT);
      expect_grant("head and behind, read behind", behind[1], done_at + DONE_TO_GRANT + 1);
      wait_drained("head and behind", 200);
    end
  endtask

  // A read fetched from the link RAM is done in a cycle around its fetch, on either lane, with
  // the next fetched read's done on the other lane. The head is granted two cycles after its
  // done, its registered grant reads the link RAM in the next cycle, and the read lands three
  // cycles after the grant. The offset sweeps the fetched reads' dones from the cycle of that
  // RAM read to two cycles after the landing, so a done meets the fetch in flight and its
  // return. None may be lost, and a fetched read whose done took effect before the read ahead
  // of it left follows that read at once.
  task automatic fetch_race_case();
    int count;
    count = (SLOTS < 8) ? SLOTS : 8;
    if (count < 6) return;
    $display("phase fetch race: dones of fetched reads around their fetch, %0d reads", count);
    for (int offset = 1; offset <= 6; offset++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int slots[$];
        longint head_at;
        longint done_at;
        issue_reads(0, count, slots);
        step(2);
        send(slots[0], -1, -1);
        step();
        send(slots[4], -1, -1);
        step();
        send(slots[5], -1, -1);
        step(6);

        // Finish the window behind the head, then the head, then the fetched reads
        send(-1, slots[2], slots[3]);
        step();
        send(-1, slots[0], slots[1]);
        head_at = cycle + 1 + DONE_TO_GRANT;
        step(offset);
        if (lane == 1) send(-1, slots[5], slots[4]);
        else send(-1, slots[4], slots[5]);
        done_at = cycle + 1;
        step();
        for (int k = 6; k < count; k++) begin
          send(-1, slots[k], -1);
          step();
        end
        wait_granted("fetch race", slots[5], 40);
        for (int k = 0; k < 4; k++) begin
          expect_grant($sformatf("fetch race offset %0d lane %0d window", offset, lane), slots[k],
                       head_at + k);
        end
        if (done_at + DONE_TO_GRANT <= head_at + 4) begin
          expect_grant($sformatf("fetch race offset %0d lane %0d first fetched", offset, lane),
                       slots[4], head_at + 4);
        end else if (reads[slots[4]].grant_cycle > done_at + DONE_TO_GRANT + 4) begin
          fail($sformatf(
               "fetch race offset %0d lane %0d: first fetched read granted %0d cycles after its done",
               offset,
               lane,
               reads[slots[4]].grant_cycle - done_at
               ));
        end
        if (reads[slots[4]].granted) begin
          expect_grant($sformatf("fetch race offset %0d lane %0d second fetched", offset, lane),
                       slots[5], reads[slots[4]].grant_cycle + 1);
        end
        wait_drained("fetch race", 400);
      end
    end
  endtask

  // Random traffic on a few streams, with up to two dones a cycle on random lanes, any error
  // code on either lane, flush reads, and an egress that stalls
  task automatic random_case(input string name, input int cycles);
    int pending_done[$];
    longint start_grants;
    $display("phase %s: %0d cycles on %0d streams", name, cycles, RANDOM_STREAMS);
    start_grants = grants;
    for (int c = 0; c < cycles; c++) begin
      int lanes[2];
      int early_slot;
      int taken;
      // Issue
      if (free_slots.size() > 0 && chance(60)) begin
        int slot;
        int stream;
        bit flush;
        stream = $urandom % RANDOM_STREAMS;
        flush  = chance(knob_flush_pct);
        issue_read(stream, 1 + (chance(70) ? 0 : ($urandom % 8)), flush, slot);
        if (!flush && chance(knob_err_pct)) begin
          case ($urandom % 3)
            0: reads[slot].err = ERR_UR;
            1: reads[slot].err = ERR_CA;
            default: reads[slot].err = ERR_ABORT;
          endcase
        end
        reads[slot].due = cycle + 2 + (flush ? ($urandom % 3) : ($urandom % 40));
        pending_done.push_back(slot);
      end

      // Send up to two dones that are due, and an early notice
      lanes = '{-1, -1};
      taken = 0;
      early_slot = -1;
      for (int k = 0; k < pending_done.size() && taken < 2; k++) begin
        int slot;
        slot = pending_done[k];
        if (reads[slot].due <= cycle && reads[slot].issue_cycle + 2 <= cycle) begin
          lanes[taken] = slot;
          taken++;
          pending_done.delete(k);
          k--;
        end else if (early_slot < 0 && !reads[slot].early_sent && !reads[slot].flush &&
                     reads[slot].issue_cycle + 2 <= cycle && reads[slot].due <= cycle + 4 &&
                     chance(
                knob_early_pct
            )) begin
          early_slot = slot;
        end
      end
      if (taken == 1 && (chance(50) || chance(knob_lane1_only_pct))) begin
        lanes[1] = lanes[0];
        lanes[0] = -1;
      end else if (taken == 2 && chance(50)) begin
        int held;
        held = lanes[0];
        lanes[0] = lanes[1];
        lanes[1] = held;
      end
      send(early_slot, lanes[0], lanes[1]);
      step();
    end
    foreach (pending_done[k]) begin
      send(-1, -1, pending_done[k]);
      step();
    end
    wait_drained(name, 5000);
    $display("phase %s: %0d grants", name, grants - start_grants);
  endtask

  // Give every stream a window of credits and wait until all are returned
  task automatic fill_windows(input int size);
    bit owing;
    for (int s = 0; s < STREAMS; s++) begin
      owed[s] += size;
    end
    do begin
      step();
      owing = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (owed[s] != 0) owing = 1'b1;
      end
    end while (owing);
    step(2);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_release_lanes";
    errors = 0;
    cycle = 0;
    grants = 0;
    rst_n = 1'b0;
    func_cfg = '0;
    stream_cfg = '0;
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f].enable = 1'b1;
      func_cfg[f].weight = WEIGHT_W'(1);
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      returned[s] = 0;
      consumed[s] = 0;
      owed[s] = 0;
    end
    for (int t = 0; t < SLOTS; t++) begin
      free_slots.push_back(t);
      reads[t].live = 1'b0;
      grants_of_slot[t] = 0;
    end
    func_quiesce = '0;
    stream_halted = '0;
    stream_open = '0;
    func_free_valid = 1'b0;
    func_free_func = '0;
    issue = '0;
    early = '0;
    done = '0;
    credit_stream = '0;
    credit_count = '0;
    grant_ready = 1'b1;
    knob_ready_pct = 100;
    knob_credit_pct = 100;
    knob_lane1_only_pct = 0;
    knob_err_pct = 0;
    knob_flush_pct = 0;
    knob_early_pct = 80;
    cov_two_dones = 0;
    cov_lane1_alone = 0;
    cov_fetch_race = '{0, 0};
    cov_fetch_wait_race = '{0, 0};
    cov_seen_head = '{0, 0};
    cov_seen_behind = '{0, 0};
    cov_err_lane = '{0, 0};
    clear_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    $display("%s: build %0d, %0d streams, %0d slots", test_name, BUILD, STREAMS, SLOTS);

    fill_windows(64);

    lane1_alone_case();
    same_window_case();
    two_streams_case();
    head_and_behind_case();
    fetch_race_case();

    // Random traffic, plain, then with errors, flush reads, stalls and lane 1 alone
    random_case("random", RANDOM_CYCLES / 2);
    knob_err_pct = 20;
    knob_flush_pct = 5;
    knob_ready_pct = 70;
    knob_credit_pct = 30;
    knob_lane1_only_pct = 50;
    random_case("random with errors", RANDOM_CYCLES / 2);

    $display("cover: two dones %0d, lane 1 alone %0d, errors on lanes 0 and 1 %0d %0d",
             cov_two_dones, cov_lane1_alone, cov_err_lane[0], cov_err_lane[1]);
    $display("cover: registered done at a fetch return, lanes 0 and 1: %0d %0d", cov_fetch_race[0],
             cov_fetch_race[1]);
    $display("cover: registered done at a fetch read, lanes 0 and 1: %0d %0d",
             cov_fetch_wait_race[0], cov_fetch_wait_race[1]);
    $display("cover: registered done at a head %0d %0d, behind a head %0d %0d", cov_seen_head[0],
             cov_seen_head[1], cov_seen_behind[0], cov_seen_behind[1]);
    if (cov_two_dones == 0 || cov_lane1_alone == 0 || cov_err_lane[0] == 0 ||
        cov_err_lane[1] == 0 || cov_seen_head[0] == 0 || cov_seen_head[1] == 0 ||
        cov_seen_behind[0] == 0 || cov_seen_behind[1] == 0) begin
      fail("a cover point was never reached");
    end
    if (SLOTS >= 8 && (cov_fetch_race[0] == 0 || cov_fetch_race[1] == 0 ||
                       cov_fetch_wait_race[0] == 0 || cov_fetch_wait_race[1] == 0)) begin
      fail("a done never met a fetch on one of the lanes");
    end

    $display("%s: %0d grants, %0d errors", test_name, grants, errors);
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
