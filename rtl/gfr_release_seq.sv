// Release sequencer

module gfr_release_seq
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Live settings and control
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    input logic            [  FUNCS-1:0] func_quiesce,
    input logic            [STREAMS-1:0] stream_halted,

    // Read life cycle
    input logic       issue_valid,
    input gfr_issue_t issue,
    input logic       early_valid,
    input gfr_early_t early,
    input logic       done_valid,
    input gfr_done_t  done,

    // Consumer credits
    input  logic                                  credit_valid,
    input  logic [     TDEST_W-1:0]               credit_stream,
    input  logic [CREDIT_RET_W-1:0]               credit_count,
    output logic [     STREAMS-1:0][CREDIT_W-1:0] stream_credits,

    // Grants to the egress
    output logic       grant_valid,
    input  logic       grant_ready,
    output gfr_grant_t grant,

    // Release of finished reads
    input  logic           eg_done_valid,
    input  gfr_eg_done_t   eg_done,
    output logic           slot_free_valid,
    output gfr_slot_free_t slot_free,

    // Function reset
    input  logic                  func_free_valid,
    input  logic [MAX_FUNC_W-1:0] func_free_func,
    output logic [     FUNCS-1:0] grant_func_queued,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,

    // Stream close and halt clear
    input  logic [STREAMS-1:0] stream_open,
    output logic [STREAMS-1:0] stream_reads_left,
    output logic [STREAMS-1:0] stream_closing
);

  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned BEATS_W = OUT_BEATS_W;
  localparam int unsigned DEF_W = WEIGHT_W + 2;
  localparam int unsigned GROUP_SIZE = (STREAMS < 8) ? STREAMS : 8;
  localparam int unsigned GROUPS = STREAMS / GROUP_SIZE;
  localparam int unsigned MEMBER_W = clog2_min1(GROUP_SIZE);
  localparam int unsigned GROUP_W = clog2_min1(GROUPS);

  // What a stream offers to the arbiter, its head read or its null beat
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]  func;
    logic               done;
    logic               early;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Select by a one-hot vector, as an AND-OR tree that needs no decoder on the way
  function automatic entry_t select_entry(input logic [STREAMS-1:0] onehot,
                                          input entry_t [STREAMS-1:0] entries);
    logic [ENTRY_W-1:0] picked;
    picked = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      picked = picked | (entries[s] & {ENTRY_W{onehot[s]}});
    end
    return entry_t'(picked);
  endfunction

  function automatic logic [CREDIT_W-1:0] select_count(
      input logic [STREAMS-1:0] onehot, input logic [STREAMS-1:0][CREDIT_W-1:0] counts);
    logic [CREDIT_W-1:0] picked;
    picked = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      picked = picked | (counts[s] & {CREDIT_W{onehot[s]}});
    end
    return picked;
  endfunction

  function automatic logic [STREAMS-1:0] onehot_of(input logic [STREAM_W-1:0] stream);
    logic [STREAMS-1:0] onehot;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      onehot[s] = (stream == STREAM_W'(s));
    end
    return onehot;
  endfunction

  // Lowest request of a vector, one-hot
  function automatic logic [GROUP_SIZE-1:0] lowest_member(input logic [GROUP_SIZE-1:0] request);
    logic [GROUP_SIZE-1:0] lowest;
    logic seen;
    seen = 1'b0;
    for (int unsigned k = 0; k < GROUP_SIZE; k++) begin
      lowest[k] = request[k] && !seen;
      seen = seen || request[k];
    end
    return lowest;
  endfunction

  function automatic logic [GROUPS-1:0] lowest_group(input logic [GROUPS-1:0] request);
    logic [GROUPS-1:0] lowest;
    logic seen;
    seen = 1'b0;
    for (int unsigned k = 0; k < GROUPS; k++) begin
      lowest[k] = request[k] && !seen;
      seen = seen || request[k];
    end
    return lowest;
  endfunction

  function automatic logic [STREAM_W-1:0] index_of(input logic [STREAMS-1:0] onehot);
    logic [STREAM_W-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      index = index | (STREAM_W'(s) & {STREAM_W{onehot[s]}});
    end
    return index;
  endfunction

  // Round-robin pick over every stream, as one rotation, one-hot. The tree looks in the
  // pointer's group at or after the pointer, then in the later groups, and else wraps to the
  // first request. Each group needs only the OR and the lowest of its requests.
  function automatic logic [STREAMS-1:0] pick_stream(input logic [STREAMS-1:0] request,
                                                     input logic [STREAM_W-1:0] pointer);
    logic [ GROUP_W-1:0] pointer_group;
    logic [MEMBER_W-1:0] pointer_member;
    logic [  GROUPS-1:0] group_any;
    logic [  GROUPS-1:0] group_own;
    logic [  GROUPS-1:0] group_later;
    logic [  GROUPS-1:0] later_pick;
    logic [  GROUPS-1:0] wrap_pick;
    logic [ STREAMS-1:0] first_of_group;
    logic [ STREAMS-1:0] own_first;
    logic [ STREAMS-1:0] pick;
    pointer_group  = GROUP_W'(32'(pointer) >> MEMBER_W);
    pointer_member = MEMBER_W'(pointer);

    // Summarize each group, and the pointer's group at or after the pointer
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [GROUP_SIZE-1:0] own_request;
      for (int unsigned k = 0; k < GROUP_SIZE; k++) begin
        own_request[k] = request[g*GROUP_SIZE+k] && (32'(pointer_group) == g) &&
            (32'(pointer_member) <= k);
      end
      group_any[g] = |request[g*GROUP_SIZE+:GROUP_SIZE];
      group_own[g] = |own_request;
      group_later[g] = group_any[g] && (32'(pointer_group) < g);
      first_of_group[g*GROUP_SIZE+:GROUP_SIZE] = lowest_member(request[g*GROUP_SIZE+:GROUP_SIZE]);
      own_first[g*GROUP_SIZE+:GROUP_SIZE] = lowest_member(own_request);
    end
    later_pick = lowest_group(group_later);
    wrap_pick  = lowest_group(group_any);

    // Take the first of the three
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (|group_own) begin
        pick[g*GROUP_SIZE+:GROUP_SIZE] = own_first[g*GROUP_SIZE+:GROUP_SIZE];
      end else if (|group_later) begin
        pick[g*GROUP_SIZE+:GROUP_SIZE] = first_of_group[g*GROUP_SIZE+:GROUP_SIZE] &
            {GROUP_SIZE{later_pick[g]}};
      end else begin
        pick[g*GROUP_SIZE+:GROUP_SIZE] = first_of_group[g*GROUP_SIZE+:GROUP_SIZE] &
            {GROUP_SIZE{wrap_pick[g]}};
      end
    end
    return pick;
  endfunction

  function automatic logic [DEF_W-1:0] select_quantum(input logic [STREAMS-1:0] onehot,
                                                      input logic [STREAMS-1:0][DEF_W-1:0] quanta);
    logic [DEF_W-1:0] picked;
    picked = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      picked = picked | (quanta[s] & {DEF_W{onehot[s]}});
    end
    return picked;
  endfunction

  // A grant and the state it leaves behind
  typedef struct packed {
    logic [BEATS_W-1:0]  beats;
    logic                last;
    logic [BEATS_W-1:0]  left;
    logic [CREDIT_W-1:0] credits_after;
    logic [DEF_W-1:0]    deficit_after;
  } sizing_t;

  // Size a grant as the least of remaining beats, credits and deficit. Every outcome is worked
  // out in parallel with the comparisons, which keeps the subtractions off the select path. A
  // zero-beat read takes no credit.
  function automatic sizing_t size_grant(
      input logic [BEATS_W-1:0] remaining, input logic [CREDIT_W-1:0] available,
      input logic [CREDIT_W-1:0] returned, input logic [DEF_W-1:0] deficit);
    sizing_t sizing;
    logic credits_first;
    logic [DEF_W-1:0] budget;
    logic [CREDIT_W-1:0] with_return;
    credits_first = available < CREDIT_W'(deficit);
    budget = credits_first ? DEF_W'(available) : deficit;
    with_return = available + returned;
    if (DEF_W'(remaining) <= budget) begin
      sizing.beats = remaining;
      sizing.last = 1'b1;
      sizing.left = '0;
      sizing.credits_after = with_return - CREDIT_W'(remaining);
      sizing.deficit_after = deficit - DEF_W'(remaining);
    end else if (credits_first) begin
      sizing.beats = BEATS_W'(available);
      sizing.last = 1'b0;
      sizing.left = remaining - BEATS_W'(available);
      sizing.credits_after = returned;
      sizing.deficit_after = deficit - DEF_W'(available);
    end else begin
      sizing.beats = BEATS_W'(deficit);
      sizing.last = 1'b0;
      sizing.left = remaining - BEATS_W'(deficit);
      sizing.credits_after = with_return - CREDIT_W'(deficit);
      sizing.deficit_after = '0;
    end
    return sizing;
  endfunction

  // Stream lists as seen by the arbiter
  logic       [ STREAMS-1:0]               head_valid;
  logic       [ STREAMS-1:0][  SLOT_W-1:0] head_slot;
  logic       [ STREAMS-1:0][ BEATS_W-1:0] head_beats;
  logic       [ STREAMS-1:0][  FUNC_W-1:0] head_func;
  logic       [ STREAMS-1:0]               head_done;
  logic       [ STREAMS-1:0]               head_early;
  logic       [ STREAMS-1:0]               head_first;
  logic                                    done_seen;
  logic       [  SLOT_W-1:0]               done_slot;
  logic                                    pop_valid;
  logic       [ STREAMS-1:0]               pop_onehot;
  logic       [ BEATS_W-1:0]               pop_left;

  // Credits and null beats
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credits;
  logic       [ STREAMS-1:0]               has_credit;
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credits_next;
  logic       [ STREAMS-1:0]               has_credit_next;
  logic       [ STREAMS-1:0]               take_hit;
  logic                                    take_any;
  logic       [CREDIT_W-1:0]               take_result;
  logic                                    take_left;
  logic                                    take_close;
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credit_now;
  logic       [ STREAMS-1:0]               credit_any;
  logic       [CREDIT_W-1:0]               cur_available;
  logic       [CREDIT_W-1:0]               cand_available;
  logic                                    return_valid;
  logic       [STREAM_W-1:0]               return_stream;
  logic       [ STREAMS-1:0]               return_hit;
  logic       [CREDIT_W-1:0]               return_count;
  logic       [ STREAMS-1:0]               pending_close;
  logic       [ STREAMS-1:0]               close_queued;
  logic       [ STREAMS-1:0]               close_taken;
  logic       [ STREAMS-1:0]               close_owed;
  logic       [ STREAMS-1:0]               close_held;

  // Function reset
  logic       [ STREAMS-1:0]               kill;

  // Arbitration
  logic       [ STREAMS-1:0]               blocked;
  entry_t     [ STREAMS-1:0]               offer;
  logic       [ STREAMS-1:0]               offer_ok;
  logic       [ STREAMS-1:0]               base_ok;
  logic       [ STREAMS-1:0]               early_ok;
  logic       [ STREAMS-1:0]               in_use;
  logic       [ STREAMS-1:0]               tree_done;
  logic       [ STREAMS-1:0]               tree_early;

  logic       [ STREAMS-1:0]               done_request;
  logic       [ STREAMS-1:0]               early_request;
  logic       [ STREAMS-1:0]               done_waiting;
  logic       [ STREAMS-1:0]               early_waiting;
  logic       [STREAM_W-1:0]               turn_pointer;
  logic       [ STREAMS-1:0]               done_pick;
  logic       [ STREAMS-1:0]               early_pick;
  logic                                    done_live;
  logic                                    early_live;
  logic                                    rivals;
  logic       [ STREAMS-1:0][   DEF_W-1:0] stream_quantum;

  logic                                    offer_valid;
  logic                                    offer_is_done;
  logic       [   DEF_W-1:0]               offer_quantum;
  logic       [STREAM_W-1:0]               offer_stream;
  logic       [ STREAMS-1:0]               offer_onehot;

  logic                                    cur_valid;
  logic       [STREAM_W-1:0]               cur_stream;
  logic       [ STREAMS-1:0]               cur_onehot;
  logic       [   DEF_W-1:0]               cur_deficit;
  logic       [   DEF_W-1:0]               cur_spend_from;
  logic       [ BEATS_W-1:0]               cur_spent;
  logic                                    cur_spent_all;
  logic       [   DEF_W-1:0]               cur_quantum;
  logic       [   DEF_W-1:0]               cur_budget;
  logic                                    cand_valid;
  logic       [STREAM_W-1:0]               cand_stream;
  logic       [ STREAMS-1:0]               cand_onehot;
  logic       [   DEF_W-1:0]               cand_quantum;

  entry_t                                  cur_head;
  logic                                    cur_ready;
  logic                                    cur_close;
  sizing_t                                 cur_size;
  entry_t                                  cand_head;
  logic                                    cand_ready;
  logic                                    cand_close;
  sizing_t                                 cand_size;
  logic                                    out_free;
  logic                                    out_push;
  logic                                    out_pop;
  logic                                    spare_valid;
  gfr_grant_t                              spare;
  gfr_grant_t                              grant_new;
  logic                                    cur_ok;
  logic                                    cand_ok;
  logic                                    cand_keep;
  logic                                    cand_load;
  logic                                    no_waiters;
  logic                                    cur_rejoin;
  logic       [   DEF_W-1:0]               cur_stream_quantum;
  logic                                    fire_cur;
  logic                                    fire_cand;
  logic                                    grant_fire;
  logic                                    grant_close;
  logic       [STREAM_W-1:0]               sel_stream;
  logic       [ BEATS_W-1:0]               grant_beats;
  logic                                    grant_last;

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Register credit returns and their stream decode, which keeps the port off the grant decision
  // and the decode off the credit adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid  <= 1'b0;
      return_stream <= '0;
      return_hit    <= '0;
      return_count  <= '0;
    end else begin
      return_valid  <= credit_valid;
      return_stream <= credit_stream[STREAM_W-1:0];
      return_hit    <= credit_valid ? onehot_of(credit_stream[STREAM_W-1:0]) : '0;
      return_count  <= CREDIT_W'(credit_count);
    end
  end

  // Decode function reset into the streams it drops, a cycle late, which is safe because the
  // function is quiesced. The decode is registered because the grant choice depends on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        kill[s] <= func_free_valid &&
            (stream_cfg[s].func[FUNC_W-1:0] == func_free_func[FUNC_W-1:0]);
      end
    end
  end

  // Keep the stream lists
  gfr_release_list #(
      .CFG(CFG)
  ) u_list (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       (done_valid),
      .done             (done),
      .done_seen        (done_seen),
      .done_slot        (done_slot),
      .head_valid       (head_valid),
      .head_slot        (head_slot),
      .head_beats       (head_beats),
      .head_func        (head_func),
      .head_done        (head_done),
      .head_early       (head_early),
      .head_first       (head_first),
      .pop_valid        (pop_valid),
      .pop_onehot       (pop_onehot),
      .pop_stream       (sel_stream),
      .pop_last         (grant_last),
      .pop_left         (pop_left),
      .kill             (kill),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .stream_reads_left(stream_reads_left)
  );

  // Register the quantum of each stream, the function weight times four beats. A weight of zero
  // counts as one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_quantum <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        logic [WEIGHT_W-1:0] weight;
        weight = func_cfg[stream_cfg[s].func[FUNC_W-1:0]].weight;
        if (weight == '0) begin
          weight = WEIGHT_W'(1);
        end
        stream_quantum[s] <= {weight, 2'b00};
      end
    end
  end

  // Register quiesce per stream. A halted stream is granted as usual, because its reads come
  // done with the abort code.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        blocked[s] <= func_quiesce[stream_cfg[s].func[FUNC_W-1:0]];
      end
    end
  end

  // Offer the null beat ahead of the list. It needs one credit and nothing else.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (pending_close[s]) begin
        offer_ok[s] = 1'b1;
        offer[s] = '{
            slot: '0,
            beats: BEATS_W'(1),
            func: stream_cfg[s].func[FUNC_W-1:0],
            done: 1'b1,
            early: 1'b0
        };
      end else begin
        offer_ok[s] = head_valid[s] && !blocked[s];
        offer[s] = '{
            slot: head_slot[s],
            beats: head_beats[s],
            func: head_func[s],
            done: head_done[s],
            early: head_early[s]
        };
      end
    end
  end

  // Classify streams
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      base_ok[s] = offer_ok[s] && !kill[s] && (credit_any[s] || (offer[s].beats == '0));
      early_ok[s] = base_ok[s] && !offer[s].done && offer[s].early;
      in_use[s] = (cur_valid && cur_onehot[s]) || (cand_valid && cand_onehot[s]);
      tree_done[s] = base_ok[s] && offer[s].done && !in_use[s] && !close_taken[s];
      tree_early[s] = early_ok[s] && !in_use[s];
    end
  end

  // Register the streams that could take a turn. Streams in a turn are kept, because the
  // pick below leaves out the turn and candidate of its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_request  <= '0;
      early_request <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        done_request[s]  <= base_ok[s] && offer[s].done && !close_taken[s];
        early_request[s] <= early_ok[s];
      end
    end
  end

  // Pick the next turn in one rotation over all streams, done reads first. The pick is offered
  // only if its stream is still ready in this cycle, and never falls back to a later stream, so
  // no stream is served out of its turn.
  assign done_waiting = done_request & ~in_use;
  assign early_waiting = early_request & ~in_use;
  assign done_pick = pick_stream(done_waiting, turn_pointer);
  assign early_pick = pick_stream(early_waiting, turn_pointer);

  assign done_live = |(done_pick & tree_done);
  assign early_live = |(early_pick & tree_early);

  assign offer_is_done = |done_waiting;
  assign offer_valid = offer_is_done ? done_live : early_live;
  assign offer_onehot = offer_is_done ? done_pick : early_pick;
  assign offer_stream = index_of(offer_onehot);
  assign offer_quantum = select_quantum(offer_onehot, stream_quantum);

  // Streams other than the current one that waited with a done read in the last cycle
  assign rivals = |(done_request & ~cur_onehot & ~(cand_onehot &{STREAMS{cand_valid}}));

  // Size both possible grants before the choice. A done arriving in this cycle already counts,
  // which saves a cycle of latency. The current stream starts a new quantum when its deficit is
  // spent and no other stream waits for a turn, so a lone stream never waits for the candidate
  // pipeline.
  assign cur_head = select_entry(cur_onehot, offer);
  assign cur_close = |(cur_onehot & pending_close);
  assign cur_ready = |(cur_onehot & base_ok) &&
      (cur_head.done || (done_seen && (done_slot == cur_head.slot)));

  // Take the beats of the last grant off the deficit here rather than at the grant, which keeps
  // the subtraction off the sizing path
  assign cur_deficit = cur_spend_from - DEF_W'(cur_spent);
  assign cur_spent_all = cur_spend_from == DEF_W'(cur_spent);
  assign cur_budget = cur_spent_all ? cur_quantum : cur_deficit;
  // Take the bypass for the current stream whenever a grant was made in the last cycle, because
  // that grant was always the current stream's. The candidate never holds the stream of the last
  // grant, so it reads the credit registers alone.
  assign cur_available = take_any ? take_result : select_count(cur_onehot, credits);
  assign cur_size = size_grant(
      cur_head.beats,
      cur_available,
      (return_valid && (return_stream == cur_stream)) ? return_count : '0,
      cur_budget
  );
  assign cand_head = select_entry(cand_onehot, offer);
  assign cand_close = |(cand_onehot & pending_close);
  assign cand_ready = |(cand_onehot & base_ok) &&
      (cand_head.done || (done_seen && (done_slot == cand_head.slot)));
  assign cand_available = select_count(cand_onehot, credits);
  assign cand_size = size_grant(
      cand_head.beats,
      cand_available,
      (return_valid && (return_stream == cand_stream)) ? return_count : '0,
      cand_quantum
  );

  // Choose the grant. The two-entry output queue takes a grant whenever it is not full, so
  // the choice never waits on grant_ready.
  assign out_free = !spare_valid;
  assign cand_ok = cand_valid && cand_ready;
  assign cur_ok = cur_valid && cur_ready && (!cur_spent_all || (!cand_ok && !rivals));
  assign fire_cur = out_free && cur_ok;
  assign fire_cand = out_free && !cur_ok && cand_ok;
  assign grant_fire = fire_cur || fire_cand;
  assign grant_close = fire_cur ? cur_close : cand_close;

  assign sel_stream = fire_cur ? cur_stream : cand_stream;
  assign grant_beats = fire_cur ? cur_size.beats : cand_size.beats;
  assign grant_last = fire_cur ? cur_size.last : cand_size.last;

  // Take granted beats from the list, null beats aside
  assign pop_valid = grant_fire && !grant_close;
  assign pop_onehot = fire_cur ? cur_onehot : cand_onehot;
  assign pop_left = fire_cur ? cur_size.left : cand_size.left;

  // Keep the candidate while it can still be granted soon
  assign cand_keep = cand_valid && !fire_cand && !(|(cand_onehot & kill)) &&
      (cand_ready || (|(cand_onehot & early_ok) && !(offer_valid && offer_is_done)));
  assign cand_load = !cand_keep;

  // Load the stream that hands over its turn as the next candidate when no other stream waits.
  // Without this, two ready streams whose turns are single grants would leave a cycle without a
  // grant at every change of turn, because the pick leaves out both of them. The turn pointer
  // stays, since the rotation picked nothing. The candidate's stream, quantum and one-hot are
  // selected by the registered wait flags alone, because they count only while the candidate is
  // valid.
  assign no_waiters = !(|done_waiting) && !(|early_waiting);
  assign cur_rejoin = fire_cand && cur_valid && cur_ready && no_waiters;
  assign cur_stream_quantum = select_quantum(cur_onehot, stream_quantum);

  // Serve the current stream and load candidates. A null beat is not a turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid      <= 1'b0;
      cur_stream     <= '0;
      cur_onehot     <= '0;
      cur_spend_from <= '0;
      cur_spent      <= '0;
      cur_quantum    <= '0;
      cand_valid     <= 1'b0;
      cand_stream    <= '0;
      cand_onehot    <= '0;
      cand_quantum   <= '0;
      turn_pointer   <= '0;
    end else begin
      if (fire_cand) begin
        cur_valid      <= !cand_close;
        cur_stream     <= cand_stream;
        cur_onehot     <= cand_onehot;
        cur_spend_from <= cand_quantum;
        cur_spent      <= cand_size.beats;
        cur_quantum    <= cand_quantum;
      end else if (fire_cur) begin
        cur_spend_from <= cur_budget;
        cur_spent      <= cur_size.beats;
      end else if (out_free) begin
        cur_valid <= 1'b0;
      end
      if (cur_valid && |(cur_onehot & kill)) begin
        cur_valid <= 1'b0;
      end

      if (cand_load) begin
        cand_valid <= cur_rejoin || (offer_valid && !(|(offer_onehot & kill)));
        if (no_waiters) begin
          cand_stream  <= cur_stream;
          cand_onehot  <= cur_onehot;
          cand_quantum <= cur_stream_quantum;
        end else begin
          cand_stream  <= offer_stream;
          cand_onehot  <= offer_onehot;
          cand_quantum <= offer_quantum;
        end
        if (offer_valid) begin
          turn_pointer <= offer_stream + 1'b1;
        end
      end
    end
  end

  // Queue the grant
  always_comb begin
    grant_new = '0;
    grant_new.stream = MAX_STREAM_W'(sel_stream);
    grant_new.slot = MAX_SLOT_W'(fire_cur ? cur_head.slot : cand_head.slot);
    grant_new.func = MAX_FUNC_W'(fire_cur ? cur_head.func : cand_head.func);
    grant_new.beats = grant_beats;
    grant_new.read_first = !grant_close && |(pop_onehot & head_first);
    grant_new.read_last = !grant_close && grant_last;
    grant_new.close = grant_close;
  end

  assign out_push = grant_fire;
  assign out_pop  = grant_valid && grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      grant       <= '0;
      spare_valid <= 1'b0;
      spare       <= '0;
    end else begin
      if (!grant_valid || out_pop) begin
        grant_valid <= spare_valid || out_push;
        grant       <= spare_valid ? spare : grant_new;
        spare_valid <= 1'b0;
      end else if (out_push) begin
        spare_valid <= 1'b1;
        spare       <= grant_new;
      end
    end
  end

  // Flag each function with a grant still waiting for the egress
  // A function reset counts these as egress work, because the egress counts a grant only once
  // it has taken it, and a grant made just before the reset can wait here for many cycles.
  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      grant_func_queued[f] = (grant_valid && !grant.close && (grant.func == MAX_FUNC_W'(f))) ||
          (spare_valid && !spare.close && (spare.func == MAX_FUNC_W'(f)));
    end
  end

  // Count credits. A grant's stream takes the credits that the sizing left in the next cycle,
  // which keeps the fan-out to every stream off the sizing path. Until then the stream's credits
  // are shown from the registered take, which holds the result rather than the operands, so no
  // subtraction sits in front of the next sizing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_hit    <= '0;
      take_any    <= 1'b0;
      take_result <= '0;
      take_close  <= 1'b0;
    end else begin
      take_hit    <= grant_fire ? pop_onehot : '0;
      take_any    <= grant_fire;
      take_result <= fire_cur ? cur_size.credits_after : cand_size.credits_after;
      take_close  <= grant_fire && grant_close;
    end
  end

  assign take_left = take_result != '0;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      credit_now[s] = take_hit[s] ? take_result : credits[s];
      credit_any[s] = take_hit[s] ? take_left : has_credit[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (return_hit[s]) begin
        credits_next[s] = credit_now[s] + return_count;
        has_credit_next[s] = 1'b1;
      end else begin
        credits_next[s] = credit_now[s];
        has_credit_next[s] = credit_any[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits    <= '0;
      has_credit <= '0;
    end else begin
      credits    <= credits_next;
      has_credit <= has_credit_next;
    end
  end

  assign stream_credits = credit_now;

  // Track null beats granted but not yet taken by the egress. The egress still shows such a
  // stream open, so a second reset in that time must not owe it another null beat. The flags
  // move one cycle after the grant, from the registered take, which keeps the grant decision
  // off the per-stream registers. In that cycle the stream is neither the current one nor the
  // candidate, so only the candidate pick must skip it.
  assign close_taken = take_close ? take_hit : '0;
  assign close_owed = pending_close & ~close_taken;
  assign close_held = close_queued | close_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_queued <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (out_pop && grant.close && (grant.stream[STREAM_W-1:0] == STREAM_W'(s))) begin
          close_queued[s] <= 1'b0;
        end else if (close_taken[s]) begin
          close_queued[s] <= 1'b1;
        end
      end
    end
  end

  // Owe a null beat to every open stream of a function under reset. No stream is granted in
  // the cycle of its reset, so none of them can take a null beat then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_close <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (kill[s]) begin
          pending_close[s] <= stream_open[s] && !close_held[s];
        end else if (close_taken[s]) begin
          pending_close[s] <= 1'b0;
        end
      end
    end
  end

  // Keep the stream closing until the egress has taken its null beat
  assign stream_closing = close_owed | close_held;

  // Count released reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt      <= '0;
      evt_func <= '0;
    end else begin
      evt.read_released           <= eg_done_valid;
      evt_func[EVT_READ_RELEASED] <= eg_done.func;
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
      cur_head.early,
      cand_head.early,
      eg_done,
      credit_stream,
      func_free_func,
      stream_halted
  };

`ifndef SYNTHESIS
  // First request in rotation from a pointer, stream by stream
  function automatic logic [STREAM_W:0] rotation_first(input logic [STREAMS-1:0] request,
                                                       input logic [STREAM_W-1:0] pointer);
    for (int unsigned k = 0; k < STREAMS; k++) begin
      logic [STREAM_W-1:0] stream;
      stream = pointer + STREAM_W'(k);
      if (request[stream]) begin
        return {1'b1, stream};
      end
    end
    return '0;
  endfunction

  // Grant handshake holds until taken
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(grant));
  // verilog_format: on

  // A granted stream was ready and its beats fit the stream credits
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> base_ok[sel_stream]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> CREDIT_W'(grant_beats) <= credit_now[sel_stream]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && (offer[sel_stream].beats != '0) |-> grant_beats != '0);
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> pop_onehot == onehot_of(
      sel_stream
  ));

  // A null beat is one beat on an empty list, taken from a credit
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && grant.close |-> grant.beats == BEATS_W'(1));
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && grant_close |-> credit_now[sel_stream] != '0);
  for (genvar s = 0; s < STREAMS; s++) begin : g_close_checks
    assert property (@(posedge clk) disable iff (!rst_n) pending_close[s] |-> !head_valid[s]);

    // A stream never owes a null beat while one is on its way to the egress
    assert property (@(posedge clk) disable iff (!rst_n) !(close_owed[s] && close_held[s]));
  end

  // Every queued null beat is in the output register or the spare
  int unsigned closes_held;
  assign closes_held = 32'(grant_valid && grant.close) + 32'(spare_valid && spare.close);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(close_held) == closes_held);

  // A turn never starts a new quantum while a candidate is ready
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_cur && (cur_deficit == '0) |-> !cand_ok);

  // The tree picks the first waiting stream in rotation from the pointer, and the pointer moves
  // to the stream after the one loaded
  assert property (@(posedge clk) disable iff (!rst_n) (done_waiting != '0) |-> $onehot(
      done_pick
  ) && ({1'b1, index_of(
      done_pick
  )} == rotation_first(
      done_waiting, turn_pointer
  )));
  assert property (@(posedge clk) disable iff (!rst_n) (early_waiting != '0) |-> $onehot(
      early_pick
  ) && ({1'b1, index_of(
      early_pick
  )} == rotation_first(
      early_waiting, turn_pointer
  )));
  assert property (@(posedge clk) disable iff (!rst_n) (done_waiting == '0) |-> (done_pick == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_load && offer_valid |=> turn_pointer == $past(
      offer_stream
  ) + 1'b1);

  // A stream rejoins only when the pick has nothing to offer, and comes back as the candidate
  // behind the stream that took the turn, with the pointer left where it was
  assert property (@(posedge clk) disable iff (!rst_n) cur_rejoin |-> cand_load && !offer_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_rejoin |=> cand_valid && (cand_stream == $past(
      cur_stream
  )) && $stable(
      turn_pointer
  ));

  // A stream is loaded only when it is in no turn, and starts a new quantum in place only while
  // no other stream waits with a done read
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> !in_use[offer_stream]);
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_cur && cur_spent_all |-> !rivals && !cand_ok);

  // The streams fill whole groups, so the pointer splits into group and member
  assert property (@(posedge clk) (GROUPS * GROUP_SIZE == STREAMS) && (STREAMS == (1 << STREAM_W)));

  // The registered take names at most one stream and leaves the credits that the grant was
  // sized to leave
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_hit));
  assert property (@(posedge clk) disable iff (!rst_n) take_any == (take_hit != '0));

  // The last grant went to the current stream, never to the candidate
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && take_any |-> |(cur_onehot & take_hit));
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> !(|(cand_onehot & take_hit)));
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |=> credit_now[$past(
      sel_stream
  )] == $past(
      fire_cur ? cur_size.credits_after : cand_size.credits_after
  ));

  // A grant never spends more than the deficit it was sized from
  assert property (@(posedge clk) disable iff (!rst_n) DEF_W'(cur_spent) <= cur_spend_from);
  assert property (@(posedge clk) disable iff (!rst_n) fire_cur |=> cur_deficit == $past(
      cur_size.deficit_after
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fire_cand |=> cur_deficit == $past(
      cand_size.deficit_after
  ));

  // Credit counters never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> {1'b0, credit_now[return_stream]} + (CREDIT_W + 1)'(return_count) <
          (CREDIT_W + 1)'(1 << CREDIT_W));
  for (genvar s = 0; s < STREAMS; s++) begin : g_credit_checks
    assert property (@(posedge clk) disable iff (!rst_n) has_credit[s] == (credits[s] != '0));
    assert property (@(posedge clk) disable iff (!rst_n) credit_any[s] == (credit_now[s] != '0));
  end

  // The output queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !spare_valid);
`endif

endmodule
