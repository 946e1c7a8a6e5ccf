// Two-level picker test case

module pick_tree_case #(
    parameter  int unsigned N            = 16,
    parameter  int unsigned GROUP        = 4,
    parameter  bit          MEMBER_STAGE = 1'b0,
    parameter  int unsigned CYCLES       = 6000,
    localparam int unsigned GROUPS       = N / GROUP,
    localparam int unsigned IDX_W        = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned PHASES = 7;
  localparam int unsigned PHASE_CYCLES = 250;

  logic                    rst_n;
  logic        [    N-1:0] req;
  logic                    take;
  logic                    valid;
  logic        [IDX_W-1:0] index;

  // Reference model. Each cycle the group summary holds which groups requested in the cycle
  // before, a pointer search over it picks the group offered in the next cycle, and every group
  // keeps a member pointer that moves past each taken member. With the member stage each group
  // also holds the member it picked from the last cycle's requests, leaving out a member taken
  // in that cycle.
  bit                      summary             [GROUPS];
  int                      group_pointer;
  int                      group_offered;
  bit                      group_offered_valid;
  int                      member_pointer      [GROUPS];
  int                      member_pick         [GROUPS];
  bit                      model_valid;
  int                      model_member;

  // Requests, takes and the rules of the ports
  logic        [    N-1:0] req_before;
  logic        [    N-1:0] req_two_before;
  logic        [    N-1:0] taken_last;
  bit                      taken_flag          [     N];
  bit                      waiting             [     N];
  int                      wait_start          [     N];
  int                      wait_untaken        [     N];
  int                      wait_withdrawn      [     N];
  int                      untaken_count       [GROUPS];
  int                      withdrawn_count     [GROUPS];
  int                      since_reset;
  int                      now;

  // Random requesters
  bit                      lingering           [     N];
  int                      active_group;

  // Counts for the end of the run
  int unsigned             wins                [     N];
  int unsigned             offers;
  int unsigned             takes;
  int unsigned             untaken;
  int unsigned             stale_turns;
  int unsigned             lingers;
  int unsigned             repeats;
  int unsigned             withdrawals;
  int unsigned             resets;
  int                      longest_wait;
  int                      least_slack;
  int unsigned             directed;

  gfr_pick_tree #(
      .N           (N),
      .GROUP       (GROUP),
      .MEMBER_STAGE(MEMBER_STAGE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .take (take),
      .valid(valid),
      .index(index)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t pick_tree N=%0d GROUP=%0d stage=%0d cycle %0d: %s", $time, N, GROUP,
                 MEMBER_STAGE, now, what);
      end
    end
  endtask

  // Find the first requesting member of a group at or after a place, wrapping, with one left out
  function automatic int first_member(input logic [N-1:0] bits, input int group, input int start,
                                      input int skip);
    int place;
    for (int step = 0; step < int'(GROUP); step++) begin
      place = (start + step) % GROUP;
      if (place != skip && bits[group*GROUP+place] === 1'b1) begin
        return place;
      end
    end
    return -1;
  endfunction

  function automatic bit group_requests(input logic [N-1:0] bits, input int group);
    return first_member(bits, group, 0, -1) >= 0;
  endfunction

  task automatic model_reset();
    group_pointer       = 0;
    group_offered       = 0;
    group_offered_valid = 1'b0;
    for (int g = 0; g < int'(GROUPS); g++) begin
      summary[g]        = 1'b0;
      member_pointer[g] = 0;
      member_pick[g]    = -1;
    end
  endtask

  // Work out the offer of this cycle from the live requests
  task automatic model_offer(output bit stale);
    model_valid  = 1'b0;
    model_member = -1;
    stale        = 1'b0;
    if (group_offered_valid) begin
      if (MEMBER_STAGE) begin
        model_member = member_pick[group_offered];
        if (model_member >= 0) begin
          model_valid = req[group_offered*GROUP+model_member] === 1'b1;
          stale       = !model_valid;
        end
      end else begin
        model_member = first_member(req, group_offered, member_pointer[group_offered], -1);
        model_valid  = model_member >= 0;
      end
    end
  endtask

  // Move the model across a clock edge
  task automatic model_clock();
    bit taken_here;
    int skip;

    // Move the member pointers and pick every group's member
    for (int g = 0; g < int'(GROUPS); g++) begin
      taken_here = take && model_valid && (group_offered == g);
      skip = -1;
      if (taken_here) begin
        member_pointer[g] = (model_member + 1) % GROUP;
        skip = model_member;
      end
      if (MEMBER_STAGE) begin
        member_pick[g] = first_member(req, g, member_pointer[g], skip);
      end
    end

    // Register the group picked from the summary, then summarize this cycle
    group_offered_valid = 1'b0;
    group_offered = 0;
    for (int step = 0; step < int'(GROUPS); step++) begin
      if (!group_offered_valid && summary[(group_pointer+step)%GROUPS]) begin
        group_offered_valid = 1'b1;
        group_offered = (group_pointer + step) % GROUPS;
      end
    end
    if (group_offered_valid) begin
      group_pointer = (group_offered + 1) % GROUPS;
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      summary[g] = group_requests(req, g);
    end
  endtask

  task automatic forget_requests();
    for (int i = 0; i < int'(N); i++) begin
      taken_flag[i] = 1'b0;
      waiting[i]    = 1'b0;
      lingering[i]  = 1'b0;
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      untaken_count[g]   = 0;
      withdrawn_count[g] = 0;
    end
    taken_last = '0;
  endtask

  // Longest wait for an offer of a requester that holds its request. Its group is offered at
  // least every GROUPS cycles from the second cycle of the request on, and each turn offers it
  // unless the turn goes to one of the at most GROUP-1 members ahead of it, which are then
  // passed once taken, to a member that is not taken, or to a stale pick, which needs a member
  // that dropped without a take.
  function automatic int wait_bound(input int i);
    int group;
    group = i / GROUP;
    return 1 + GROUPS * (GROUP + (untaken_count[group] - wait_untaken[i]) +
                         (withdrawn_count[group] - wait_withdrawn[i]));
  endfunction

  // Run one cycle from the falling edge: drive requests, check the offer, take it or not
  task automatic run_cycle(input logic [N-1:0] next_req, input int take_percent,
                           output bit seen_valid, output int seen_index, output bit taken);
    logic [N-1:0] starts;
    logic [N-1:0] withdrawn;
    bit           stale;
    int           group;
    int           elapsed;
    int           bound;

    req  = next_req;
    take = 1'b0;
    #1;

    // Follow resets
    if (!rst_n) begin
      model_reset();
      forget_requests();
      since_reset = -1;
    end else begin
      since_reset++;
    end

    // Sort the edges of every request
    starts    = '0;
    withdrawn = '0;
    if (since_reset == 0) begin
      for (int i = 0; i < int'(N); i++) begin
        taken_flag[i] = 1'b0;
      end
      starts = req;
    end else if (rst_n) begin
      for (int i = 0; i < int'(N); i++) begin
        if (req[i] && !req_before[i]) begin
          starts[i] = 1'b1;
        end else if (req[i] && taken_last[i]) begin
          if (MEMBER_STAGE) begin
            lingers++;
          end else begin
            repeats++;
            starts[i] = 1'b1;
          end
        end else if (req[i] && taken_flag[i]) begin
          check(1'b0, $sformatf("requester %0d still requests two cycles after its take", i));
        end else if (!req[i] && req_before[i] && !taken_flag[i]) begin
          withdrawn[i] = 1'b1;
          withdrawals++;
        end
        if (!req[i] || starts[i]) begin
          taken_flag[i] = 1'b0;
          waiting[i]    = 1'b0;
        end
      end
    end

    // Compare the offer with the model
    model_offer(stale);
    if (stale) begin
      stale_turns++;
    end
    check(valid === model_valid, $sformatf("valid %b, model %b (req %h)", valid, model_valid, req));
    if (model_valid) begin
      check(index === IDX_W'(group_offered * GROUP + model_member), $sformatf(
            "index %0d, model %0d (req %h)", index, group_offered * GROUP + model_member, req));
    end
    seen_valid = valid === 1'b1;
    seen_index = int'(index);

    // Check the rules that hold whatever the model says
    if (!rst_n || since_reset < 2) begin
      check(!seen_valid, $sformatf("offer of %0d in reset or in the two cycles after", seen_index));
    end
    if (seen_valid) begin
      group = seen_index / GROUP;
      check(req[seen_index] === 1'b1, $sformatf("offer of idle requester %0d", seen_index));
      check(taken_flag[seen_index] == 1'b0, $sformatf(
            "requester %0d offered again in the request it was taken in", seen_index));
      if (since_reset >= 2) begin
        check(group_requests(req_two_before, group), $sformatf(
              "group %0d offered without a request two cycles before", group));
      end
      if (MEMBER_STAGE && since_reset >= 1) begin
        check(req_before[seen_index] === 1'b1, $sformatf(
              "requester %0d offered without a request in the cycle before", seen_index));
      end
      offers++;
    end
    for (int i = 0; i < int'(N); i++) begin
      if (waiting[i]) begin
        elapsed = now - wait_start[i];
        bound   = wait_bound(i);
        if (seen_valid && seen_index == i) begin
          waiting[i] = 1'b0;
          if (elapsed > longest_wait) begin
            longest_wait = elapsed;
          end
          if (bound - elapsed < least_slack) begin
            least_slack = bound - elapsed;
          end
        end else if (elapsed > bound) begin
          check(1'b0, $sformatf(
                "requester %0d waited %0d cycles for an offer, bound %0d", i, elapsed, bound));
          waiting[i] = 1'b0;
        end
      end
    end

    // Take the offer or leave it
    taken = 1'b0;
    if (seen_valid && $urandom_range(99) < take_percent) begin
      take  = 1'b1;
      taken = 1'b1;
    end
    if (rst_n) begin
      model_clock();
    end

    // Count takes, untaken offers and withdrawals, then start the new waits
    taken_last = '0;
    if (seen_valid) begin
      group = seen_index / GROUP;
      if (taken) begin
        takes++;
        wins[seen_index]++;
        taken_last[seen_index] = 1'b1;
        taken_flag[seen_index] = 1'b1;
      end else begin
        untaken++;
        untaken_count[group]++;
        starts[seen_index] = 1'b1;
      end
    end
    for (int i = 0; i < int'(N); i++) begin
      if (withdrawn[i]) begin
        withdrawn_count[i/GROUP]++;
      end
    end
    for (int i = 0; i < int'(N); i++) begin
      if (starts[i] && rst_n) begin
        waiting[i]        = 1'b1;
        wait_start[i]     = now;
        wait_untaken[i]   = untaken_count[i/GROUP];
        wait_withdrawn[i] = withdrawn_count[i/GROUP];
      end
    end

    req_two_before = req_before;
    req_before = req;
    now++;
    @(negedge clk);
  endtask

  task automatic cycle(input logic [N-1:0] next_req, input int take_percent);
    bit seen_valid;
    int seen_index;
    bit taken;
    run_cycle(next_req, take_percent, seen_valid, seen_index, taken);
  endtask

  // Run a cycle and compare its offer with a value worked out by hand
  task automatic expect_cycle(input logic [N-1:0] next_req, input int take_percent,
                              input bit want_valid, input int want_index, input string what);
    bit seen_valid;
    int seen_index;
    bit taken;
    run_cycle(next_req, take_percent, seen_valid, seen_index, taken);
    directed++;
    if (want_valid) begin
      check(seen_valid && seen_index == want_index, $sformatf(
            "%s: offer %b %0d, expected %0d", what, seen_valid, seen_index, want_index));
    end else begin
      check(!seen_valid, $sformatf("%s: offer of %0d, expected none", what, seen_index));
    end
  endtask

  task automatic enter_reset(input logic [N-1:0] held, input int cycles);
    rst_n = 1'b0;
    resets++;
    for (int c = 0; c < cycles; c++) begin
      cycle(held, 0);
    end
    rst_n = 1'b1;
  endtask

  // Requests held from reset, taken in turn: the groups rotate every cycle and each group gives
  // its members in order, so the k-th offer is member k / GROUPS of group k % GROUPS
  task automatic directed_held_from_reset();
    logic [N-1:0] held;
    bit           seen_valid;
    int           seen_index;
    bit           taken;
    held = '1;
    enter_reset(held, 3);
    for (int c = 0; c < int'(N) + 4; c++) begin
      run_cycle(held, 100, seen_valid, seen_index, taken);
      directed++;
      if (c < 2 || c >= int'(N) + 2) begin
        check(!seen_valid, $sformatf(
              "held from reset, cycle %0d: offer of %0d, expected none", c, seen_index));
      end else begin
        check(seen_valid && seen_index == ((c - 2) % GROUPS) * GROUP + (c - 2) / GROUPS, $sformatf(
              "held from reset, cycle %0d: offer %b %0d, expected %0d",
              c,
              seen_valid,
              seen_index,
              ((c - 2) % GROUPS) * GROUP + (c - 2) / GROUPS
              ));
      end
      if (taken) begin
        held[seen_index] = 1'b0;
      end
    end
  endtask

  // A single request raised in the first cycle after reset
  task automatic directed_first_cycle(input int requester);
    logic [N-1:0] one;
    one = '0;
    one[requester] = 1'b1;
    enter_reset('0, 2);
    expect_cycle(one, 100, 1'b0, 0, "raised after reset, cycle 0");
    expect_cycle(one, 100, 1'b0, 0, "raised after reset, cycle 1");
    expect_cycle(one, 100, 1'b1, requester, "raised after reset, cycle 2");
    expect_cycle('0, 100, 1'b0, 0, "raised after reset, cycle 3");
    expect_cycle('0, 100, 1'b0, 0, "raised after reset, cycle 4");
  endtask

  // A reset in mid-traffic puts both turns back to the first place
  task automatic directed_reset_in_traffic();
    logic [N-1:0] held;
    bit           seen_valid;
    int           seen_index;
    bit           taken;
    held = '1;
    enter_reset(held, 1);
    for (int c = 0; c < int'(GROUPS) + 4; c++) begin
      run_cycle(held, 100, seen_valid, seen_index, taken);
      held = '1;
      if (taken) begin
        held[seen_index] = 1'b0;
      end
    end
    rst_n = 1'b0;
    resets++;
    expect_cycle('1, 0, 1'b0, 0, "reset in traffic, first reset cycle");
    expect_cycle('1, 0, 1'b0, 0, "reset in traffic, second reset cycle");
    rst_n = 1'b1;
    expect_cycle('1, 0, 1'b0, 0, "reset in traffic, cycle 0");
    expect_cycle('1, 0, 1'b0, 0, "reset in traffic, cycle 1");
    expect_cycle('1, 0, 1'b1, 0, "reset in traffic, cycle 2");
    expect_cycle('1, 0, 1'b1, (GROUPS > 1) ? GROUP : 0, "reset in traffic, cycle 3");
  endtask

  // Members 0 and 1 of group 0 hold and member 0 drops without a take. With the member stage the
  // turn of its registered pick is then lost; without it the live request of member 1 is offered.
  task automatic directed_stale_pick();
    logic [N-1:0] both;
    logic [N-1:0] second;
    both = '0;
    both[0] = 1'b1;
    both[1] = 1'b1;
    second = '0;
    second[1] = 1'b1;
    enter_reset('0, 2);
    expect_cycle(both, 0, 1'b0, 0, "stale pick, cycle 0");
    expect_cycle(both, 0, 1'b0, 0, "stale pick, cycle 1");
    for (int c = 2; c < 6; c++) begin
      expect_cycle(both, 0, 1'b1, 0, $sformatf("stale pick, cycle %0d", c));
    end
    expect_cycle(second, 0, !MEMBER_STAGE, 1, "stale pick, member 0 dropped");
    expect_cycle(second, 0, 1'b1, 1, "stale pick, cycle after the drop");
    expect_cycle('0, 0, 1'b0, 0, "stale pick, member 1 dropped");
    expect_cycle('0, 0, 1'b0, 0, "stale pick, idle");
  endtask

  // A taken member that still requests in the next cycle. With the member stage it lingers and
  // is offered once; without it, it requests again, as a counter of owed items does.
  task automatic directed_after_take();
    logic [N-1:0] first;
    logic [N-1:0] both;
    logic [N-1:0] second;
    first = '0;
    first[0] = 1'b1;
    both = first;
    both[1] = 1'b1;
    second = '0;
    second[1] = 1'b1;
    if (MEMBER_STAGE) begin
      enter_reset('0, 2);
      expect_cycle(both, 0, 1'b0, 0, "linger, cycle 0");
      expect_cycle(both, 0, 1'b0, 0, "linger, cycle 1");
      expect_cycle(both, 100, 1'b1, 0, "linger, member 0 taken");
      expect_cycle(both, 0, 1'b1, 1, "linger, member 0 lingers");
      expect_cycle(second, 0, 1'b1, 1, "linger, member 0 gone");
      expect_cycle(second, 100, 1'b1, 1, "linger, member 1 taken");
      expect_cycle('0, 0, 1'b0, 0, "linger, member 1 gone");
      expect_cycle(first, 0, 1'b0, 0, "lone linger, raised");
      expect_cycle(first, 0, 1'b0, 0, "lone linger, cycle 1");
      expect_cycle(first, 100, 1'b1, 0, "lone linger, taken");
      expect_cycle(first, 0, 1'b0, 0, "lone linger, lingers");
      expect_cycle('0, 0, 1'b0, 0, "lone linger, stale pick");
      expect_cycle('0, 0, 1'b0, 0, "lone linger, idle");
    end else begin
      enter_reset('0, 2);
      expect_cycle(first, 100, 1'b0, 0, "repeat, cycle 0");
      expect_cycle(first, 100, 1'b0, 0, "repeat, cycle 1");
      for (int c = 2; c < 7; c++) begin
        expect_cycle(first, 100, 1'b1, 0, $sformatf("repeat, take %0d", c - 1));
      end
      expect_cycle('0, 100, 1'b0, 0, "repeat, dropped");
    end
  endtask

  // Draw the next requests of the random phases
  function automatic logic [N-1:0] random_requests(input int phase);
    int           raise_percent;
    int           withdraw_percent;
    int           after_percent;
    logic [N-1:0] bits;
    case (phase)
      0: begin
        raise_percent = 5;
        withdraw_percent = 0;
        after_percent = 30;
      end
      1: begin
        raise_percent = 40;
        withdraw_percent = 0;
        after_percent = 50;
      end
      2: begin
        raise_percent = 100;
        withdraw_percent = 0;
        after_percent = 0;
      end
      3: begin
        raise_percent = 60;
        withdraw_percent = 0;
        after_percent = 50;
      end
      4: begin
        raise_percent = 30;
        withdraw_percent = 20;
        after_percent = 30;
      end
      5: begin
        raise_percent = 50;
        withdraw_percent = 5;
        after_percent = 50;
      end
      default: begin
        raise_percent = 100;
        withdraw_percent = 0;
        after_percent = 100;
      end
    endcase

    bits = req;
    for (int i = 0; i < int'(N); i++) begin
      if (taken_last[i]) begin
        bits[i]      = $urandom_range(99) < after_percent;
        lingering[i] = MEMBER_STAGE && bits[i];
      end else if (lingering[i]) begin
        bits[i]      = 1'b0;
        lingering[i] = 1'b0;
      end else if (req[i]) begin
        bits[i] = !($urandom_range(99) < withdraw_percent);
      end else if (phase != 3 || i / GROUP == active_group) begin
        bits[i] = $urandom_range(99) < raise_percent;
      end
    end
    return bits;
  endfunction

  function automatic int take_percent_of(input int phase);
    case (phase)
      0: return 60;
      1: return 100;
      2: return 20;
      3: return 100;
      4: return 50;
      5: return 70;
      default: return 100;
    endcase
  endfunction

  initial begin
    int phase;
    done         = 1'b0;
    errors       = 0;
    checks       = 0;
    offers       = 0;
    takes        = 0;
    untaken      = 0;
    stale_turns  = 0;
    lingers      = 0;
    repeats      = 0;
    withdrawals  = 0;
    resets       = 0;
    directed     = 0;
    longest_wait = 0;
    least_slack  = 1 << 30;
    now          = 0;
    since_reset  = -1;
    active_group = 0;
    for (int i = 0; i < int'(N); i++) begin
      wins[i] = 0;
    end
    rst_n          = 1'b0;
    req            = '0;
    take           = 1'b0;
    req_before     = '0;
    req_two_before = '0;
    model_reset();
    forget_requests();
    repeat (2) @(negedge clk);

    // Directed cases
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: directed cases", N, GROUP, MEMBER_STAGE);
    directed_held_from_reset();
    directed_first_cycle(0);
    directed_first_cycle(N - 1);
    directed_first_cycle((N / 2 + 1) % N);
    directed_reset_in_traffic();
    directed_stale_pick();
    directed_after_take();

    // Random requests and takes in phases, with resets now and then
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: running %0d random cycles", N, GROUP,
             MEMBER_STAGE, CYCLES);
    forget_requests();
    for (int c = 0; c < int'(CYCLES); c++) begin
      phase = (c / PHASE_CYCLES) % PHASES;
      if (c % PHASE_CYCLES == 0) begin
        active_group = $urandom_range(GROUPS - 1);
      end
      if ($urandom_range(699) == 0) begin
        enter_reset(req, $urandom_range(3, 1));
        forget_requests();
      end
      cycle(random_requests(phase), take_percent_of(phase));
    end

    // Every requester must have been taken, and every kind of event seen
    for (int i = 0; i < int'(N); i++) begin
      check(wins[i] > 0, $sformatf("requester %0d never taken", i));
    end
    check(untaken > 0, "no offer was left untaken");
    check(withdrawals > 0, "no request dropped without a take");
    check(resets > 0, "no reset");
    if (MEMBER_STAGE) begin
      check(stale_turns > 0, "no stale pick");
      check(lingers > 0, "no taken requester lingered");
    end else begin
      check(repeats > 0, "no taken requester requested again");
    end
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: %0d offers, %0d takes, %0d untaken, %0d stale",
             N, GROUP, MEMBER_STAGE, offers, takes, untaken, stale_turns);
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: %0d lingered, %0d repeated, %0d withdrawn", N,
             GROUP, MEMBER_STAGE, lingers, repeats, withdrawals);
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: %0d resets, %0d directed cycles", N, GROUP,
             MEMBER_STAGE, resets, directed);
    $display("pick_tree N=%0d GROUP=%0d stage=%0d: longest wait %0d, least slack %0d, %0d errors",
             N, GROUP, MEMBER_STAGE, longest_wait, least_slack, errors);
    done = 1'b1;
  end

endmodule
