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
    input logic                  func_free_valid,
    input logic [MAX_FUNC_W-1:0] func_free_func,

    // Events
    output gfr_evt_t      evt,
    output gfr_evt_func_t evt_func,

    // Stream close and halt clear
    // verilator lint_off UNUSEDSIGNAL
    input  logic [STREAMS-1:0] stream_open,
    // verilator lint_on UNUSEDSIGNAL
    output logic [STREAMS-1:0] stream_reads_left,
    output logic [STREAMS-1:0] stream_closing
);

  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DB_W = $clog2(DB);
  localparam int unsigned BEATS_W = OUT_BEATS_W;
  localparam int unsigned SPAN_W = READ_LEN_W + 1;
  localparam int unsigned DEF_W = WEIGHT_W + 2;
  localparam int unsigned GROUP_SIZE = (STREAMS < 8) ? STREAMS : 8;
  localparam int unsigned GROUPS = STREAMS / GROUP_SIZE;
  localparam int unsigned MEMBER_W = clog2_min1(GROUP_SIZE);
  localparam int unsigned GROUP_W = clog2_min1(GROUPS);

  // Read waiting in a stream window, beats count what is left to grant
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]  func;
    logic               done;
    logic               early;
  } entry_t;

  // Link entry, describes the read that follows the addressed slot
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]  func;
  } link_t;

  localparam int unsigned LINK_W = $bits(link_t);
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

  // Round-robin pick within a group: the first request at or after the pointer, else the first
  function automatic logic [MEMBER_W:0] pick_member(input logic [GROUP_SIZE-1:0] request,
                                                    input logic [MEMBER_W-1:0] pointer);
    logic upper_found;
    logic lower_found;
    logic [MEMBER_W-1:0] upper_index;
    logic [MEMBER_W-1:0] lower_index;
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int unsigned k = 0; k < GROUP_SIZE; k++) begin
      if (request[k] && !lower_found) begin
        lower_found = 1'b1;
        lower_index = MEMBER_W'(k);
      end
      if (request[k] && !upper_found && (32'(pointer) <= k)) begin
        upper_found = 1'b1;
        upper_index = MEMBER_W'(k);
      end
    end
    return upper_found ? {1'b1, upper_index} : {lower_found, lower_index};
  endfunction

  // Round-robin pick among groups, in the same way
  function automatic logic [GROUP_W:0] pick_group(input logic [GROUPS-1:0] request,
                                                  input logic [GROUP_W-1:0] pointer);
    logic upper_found;
    logic lower_found;
    logic [GROUP_W-1:0] upper_index;
    logic [GROUP_W-1:0] lower_index;
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int unsigned k = 0; k < GROUPS; k++) begin
      if (request[k] && !lower_found) begin
        lower_found = 1'b1;
        lower_index = GROUP_W'(k);
      end
      if (request[k] && !upper_found && (32'(pointer) <= k)) begin
        upper_found = 1'b1;
        upper_index = GROUP_W'(k);
      end
    end
    return upper_found ? {1'b1, upper_index} : {lower_found, lower_index};
  endfunction

  // Output beats that a read completes, from its place in the descriptor, for the check of the
  // splitter's count
  function automatic logic [BEATS_W-1:0] read_out_beats(
      input logic desc_first, input logic desc_last, input logic [DB_W-1:0] desc_off,
      input logic [READ_LEN_W-1:0] length);
    logic [DB_W-1:0] start_lane;
    logic [SPAN_W-1:0] span;
    logic [BEATS_W-1:0] full_beats;
    start_lane = desc_first ? '0 : DB_W'(-desc_off);
    span = SPAN_W'(start_lane) + SPAN_W'(length);
    full_beats = BEATS_W'(span >> DB_W);
    return full_beats + BEATS_W'(desc_last && (span[DB_W-1:0] != '0));
  endfunction

  // A grant and the state it leaves behind
  typedef struct packed {
    logic [BEATS_W-1:0]  beats;
    logic                last;
    logic [BEATS_W-1:0]  left;
    logic [CREDIT_W-1:0] credits_after;
    logic                credits_left;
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
    sizing.credits_left = sizing.credits_after != '0;
    return sizing;
  endfunction

  // Per-stream window and list state
  logic       [ STREAMS-1:0]               hd_valid;
  entry_t     [ STREAMS-1:0]               hd;
  logic       [ STREAMS-1:0]               hd_first;
  logic       [ STREAMS-1:0]               nx_valid;
  entry_t     [ STREAMS-1:0]               nx;
  logic       [ STREAMS-1:0][  SLOT_W-1:0] tail;
  logic       [ STREAMS-1:0]               tail_in_window;
  logic       [ STREAMS-1:0]               busy;
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credits;
  logic       [ STREAMS-1:0]               has_credit;

  logic       [ STREAMS-1:0]               hd_valid_next;
  entry_t     [ STREAMS-1:0]               hd_next;
  logic       [ STREAMS-1:0]               hd_first_next;
  logic       [ STREAMS-1:0]               nx_valid_next;
  entry_t     [ STREAMS-1:0]               nx_next;
  logic       [ STREAMS-1:0][  SLOT_W-1:0] tail_next;
  logic       [ STREAMS-1:0]               tail_in_window_next;
  logic       [ STREAMS-1:0]               busy_next;
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credits_next;
  logic       [ STREAMS-1:0]               has_credit_next;

  // Registered done and credit returns
  logic                                    done_seen;
  logic       [  SLOT_W-1:0]               done_slot;
  logic                                    return_valid;
  logic       [STREAM_W-1:0]               return_stream;
  logic       [CREDIT_W-1:0]               return_count;

  // Per-slot flags
  logic       [   SLOTS-1:0]               slot_done;
  logic       [   SLOTS-1:0]               slot_early;

  // Link fetch pipeline
  logic                                    fetch_start;
  logic       [  SLOT_W-1:0]               fetch_addr;
  logic                                    fetch_wait_valid;
  logic       [STREAM_W-1:0]               fetch_wait_stream;
  logic                                    fetch_ret_valid;
  logic       [STREAM_W-1:0]               fetch_ret_stream;
  link_t                                   fetch_ret;
  logic       [  LINK_W-1:0]               link_rdata;
  logic                                    fetch_ret_done;
  logic                                    fetch_ret_early;

  // Appends
  logic                                    append;
  logic       [STREAM_W-1:0]               append_stream;
  logic       [ BEATS_W-1:0]               append_beats;
  link_t                                   append_link;
  logic                                    link_we;

  // Function reset
  logic       [ STREAMS-1:0]               kill;

  // Arbitration
  logic       [ STREAMS-1:0]               blocked;
  logic       [ STREAMS-1:0]               base_ok;
  logic       [ STREAMS-1:0]               hold;
  logic       [ STREAMS-1:0]               early_ok;
  logic       [ STREAMS-1:0]               in_use;
  logic       [ STREAMS-1:0]               tree_done;
  logic       [ STREAMS-1:0]               tree_early;

  logic       [  GROUPS-1:0]               member_valid;
  logic       [  GROUPS-1:0][MEMBER_W-1:0] member_index;
  logic       [  GROUPS-1:0][MEMBER_W-1:0] member_pointer;
  logic       [  GROUPS-1:0][   DEF_W-1:0] member_quantum;
  logic       [ STREAMS-1:0][   DEF_W-1:0] stream_quantum;
  logic                                    free_valid;
  logic       [  FUNC_W-1:0]               free_func;
  logic       [ GROUP_W-1:0]               group_pointer;

  logic       [  GROUPS-1:0]               offer_done;
  logic       [  GROUPS-1:0]               offer_early;
  logic                                    offer_valid;
  logic                                    offer_is_done;
  logic       [ GROUP_W-1:0]               offer_group;
  logic       [STREAM_W-1:0]               offer_stream;
  logic       [MEMBER_W-1:0]               offer_member;
  logic       [   DEF_W-1:0]               offer_quantum;

  logic                                    cur_valid;
  logic       [STREAM_W-1:0]               cur_stream;
  logic       [ STREAMS-1:0]               cur_onehot;
  logic       [   DEF_W-1:0]               cur_deficit;
  logic                                    cand_valid;
  logic       [STREAM_W-1:0]               cand_stream;
  logic       [ STREAMS-1:0]               cand_onehot;
  logic       [   DEF_W-1:0]               cand_quantum;

  entry_t                                  cur_head;
  logic                                    cur_ready;
  sizing_t                                 cur_size;
  entry_t                                  cand_head;
  logic                                    cand_ready;
  sizing_t                                 cand_size;
  logic                                    out_free;
  logic                                    out_push;
  logic                                    out_pop;
  logic                                    spare_valid;
  gfr_grant_t                              spare;
  gfr_grant_t                              grant_new;
  logic                                    cur_ok;
  logic                                    cur_wait;
  logic                                    cand_ok;
  logic                                    cand_keep;
  logic                                    cand_load;
  logic                                    fire_cur;
  logic                                    fire_cand;
  logic                                    grant_fire;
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

  // Register done and credit returns, which keeps the ports off the grant decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen     <= 1'b0;
      done_slot     <= '0;
      return_valid  <= 1'b0;
      return_stream <= '0;
      return_count  <= '0;
    end else begin
      done_seen     <= done_valid;
      done_slot     <= done.slot[SLOT_W-1:0];
      return_valid  <= credit_valid;
      return_stream <= credit_stream[STREAM_W-1:0];
      return_count  <= CREDIT_W'(credit_count);
    end
  end

  // Decode appends
  assign append = issue_valid && !issue.reissue;
  assign append_stream = issue.stream[STREAM_W-1:0];
  assign append_beats = issue.out_beats;
  assign append_link = '{
          slot: issue.slot[SLOT_W-1:0],
          beats: append_beats,
          func: issue.func[FUNC_W-1:0]
      };

  // Decode function reset, a cycle late, which is safe because the function is quiesced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_func  <= '0;
    end else begin
      free_valid <= func_free_valid;
      free_func  <= func_free_func[FUNC_W-1:0];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      kill[s] = free_valid && (stream_cfg[s].func[FUNC_W-1:0] == free_func);
    end
  end

  // Track done and early per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done  <= '0;
      slot_early <= '0;
    end else begin
      if (append) begin
        slot_done[issue.slot[SLOT_W-1:0]]  <= 1'b0;
        slot_early[issue.slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (done_seen) begin
        slot_done[done_slot] <= 1'b1;
      end
      if (early_valid) begin
        slot_early[early.slot[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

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

  // Register quiesce and halt per stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        blocked[s] <= func_quiesce[stream_cfg[s].func[FUNC_W-1:0]] || stream_halted[s];
      end
    end
  end

  // Classify streams
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      base_ok[s] = hd_valid[s] && !blocked[s] && (has_credit[s] || (hd[s].beats == '0));
      hold[s] = base_ok[s] && busy[s] && hd[s].done;
      early_ok[s] = base_ok[s] && !busy[s] && !hd[s].done && hd[s].early;
      in_use[s] = (cur_valid && cur_onehot[s]) || (cand_valid && cand_onehot[s]);
      tree_done[s] = base_ok[s] && !busy[s] && hd[s].done && !in_use[s];
      tree_early[s] = early_ok[s] && !in_use[s];
    end
  end

  // Pick one stream per group. The pointer moves only when the pick is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_valid   <= '0;
      member_index   <= '0;
      member_quantum <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        logic [  MEMBER_W:0] done_pick;
        logic [  MEMBER_W:0] early_pick;
        logic [  MEMBER_W:0] pick;
        logic [STREAM_W-1:0] member;
        done_pick = pick_member(tree_done[g*GROUP_SIZE+:GROUP_SIZE], member_pointer[g]);
        early_pick = pick_member(tree_early[g*GROUP_SIZE+:GROUP_SIZE], member_pointer[g]);
        pick = done_pick[MEMBER_W] ? done_pick : early_pick;
        member = STREAM_W'(g * GROUP_SIZE) + STREAM_W'(pick[MEMBER_W-1:0]);
        member_valid[g]   <= pick[MEMBER_W];
        member_index[g]   <= pick[MEMBER_W-1:0];
        member_quantum[g] <= stream_quantum[member];
      end
    end
  end

  // Offer one group pick, done reads first
  always_comb begin
    logic [GROUP_W:0] done_pick;
    logic [GROUP_W:0] early_pick;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [STREAM_W-1:0] member;
      member = STREAM_W'(g * GROUP_SIZE) + STREAM_W'(member_index[g]);
      offer_done[g] = member_valid[g] && tree_done[member];
      offer_early[g] = member_valid[g] && tree_early[member];
    end
    done_pick = pick_group(offer_done, group_pointer);
    early_pick = pick_group(offer_early, group_pointer);
    offer_is_done = done_pick[GROUP_W];
    offer_valid = done_pick[GROUP_W] || early_pick[GROUP_W];
    offer_group = done_pick[GROUP_W] ? done_pick[GROUP_W-1:0] : early_pick[GROUP_W-1:0];
    offer_member = '0;
    offer_quantum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (offer_group == GROUP_W'(g)) begin
        offer_member  = member_index[g];
        offer_quantum = member_quantum[g];
      end
    end
    offer_stream = STREAM_W'(32'(offer_group) * GROUP_SIZE) + STREAM_W'(offer_member);
  end

  // Size both possible grants before the choice. A done arriving in this cycle already counts,
  // which saves a cycle of latency.
  assign cur_head = select_entry(cur_onehot, hd);
  assign cur_ready = |(cur_onehot & base_ok & ~busy) &&
      (cur_head.done || (done_seen && (done_slot == cur_head.slot)));
  assign cur_size = size_grant(
      cur_head.beats,
      select_count(
          cur_onehot, credits
      ),
      (return_valid && (return_stream == cur_stream)) ? return_count : '0,
      cur_deficit
  );
  assign cand_head = select_entry(cand_onehot, hd);
  assign cand_ready = |(cand_onehot & base_ok & ~busy) &&
      (cand_head.done || (done_seen && (done_slot == cand_head.slot)));
  assign cand_size = size_grant(
      cand_head.beats,
      select_count(
          cand_onehot, credits
      ),
      (return_valid && (return_stream == cand_stream)) ? return_count : '0,
      cand_quantum
  );

  // Choose the grant. The two-entry output queue takes a grant whenever it is not full, so
  // the choice never waits on grant_ready.
  assign out_free = !spare_valid;
  assign cur_ok = cur_valid && (cur_deficit != '0) && cur_ready;
  assign cur_wait = cur_valid && (cur_deficit != '0) && !cur_ready && |(cur_onehot & hold);
  assign cand_ok = cand_valid && cand_ready;
  assign fire_cur = out_free && cur_ok;
  assign fire_cand = out_free && !cur_ok && !cur_wait && cand_ok;
  assign grant_fire = fire_cur || fire_cand;

  assign sel_stream = fire_cur ? cur_stream : cand_stream;
  assign grant_beats = fire_cur ? cur_size.beats : cand_size.beats;
  assign grant_last = fire_cur ? cur_size.last : cand_size.last;

  // Keep the candidate while it can still be granted soon
  assign cand_keep = cand_valid && !fire_cand && !(|(cand_onehot & kill)) &&
      (cand_ready || |(cand_onehot & hold) ||
       (|(cand_onehot & early_ok) && !(offer_valid && offer_is_done)));
  assign cand_load = !cand_keep;

  // Serve the current stream and load candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid      <= 1'b0;
      cur_stream     <= '0;
      cur_onehot     <= '0;
      cur_deficit    <= '0;
      cand_valid     <= 1'b0;
      cand_stream    <= '0;
      cand_onehot    <= '0;
      cand_quantum   <= '0;
      group_pointer  <= '0;
      member_pointer <= '0;
    end else begin
      if (fire_cand) begin
        cur_valid   <= 1'b1;
        cur_stream  <= cand_stream;
        cur_onehot  <= cand_onehot;
        cur_deficit <= cand_size.deficit_after;
      end else if (fire_cur) begin
        cur_deficit <= cur_size.deficit_after;
      end else if (out_free && !cur_wait) begin
        cur_valid <= 1'b0;
      end
      if (cur_valid && |(cur_onehot & kill)) begin
        cur_valid <= 1'b0;
      end

      if (cand_load) begin
        cand_valid   <= offer_valid && !kill[offer_stream];
        cand_stream  <= offer_stream;
        cand_onehot  <= onehot_of(offer_stream);
        cand_quantum <= offer_quantum;
        if (offer_valid) begin
          group_pointer <= (offer_group == GROUP_W'(GROUPS - 1)) ? '0 : offer_group + 1'b1;
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (offer_group == GROUP_W'(g)) begin
              member_pointer[g] <= (offer_member == MEMBER_W'(GROUP_SIZE - 1)) ? '0 :
                  offer_member + 1'b1;
            end
          end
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
    grant_new.read_first = fire_cur ? |(cur_onehot & hd_first) : |(cand_onehot & hd_first);
    grant_new.read_last = grant_last;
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

  // Start a link fetch when the head leaves and more reads sit in the RAM
  assign fetch_start =
      (fire_cur && cur_size.last && |(cur_onehot & nx_valid & ~tail_in_window & ~kill)) ||
      (fire_cand && cand_size.last && |(cand_onehot & nx_valid & ~tail_in_window & ~kill));
  assign fetch_addr = fire_cur ? select_entry(
      cur_onehot, nx
  ).slot : select_entry(
      cand_onehot, nx
  ).slot;
  assign link_we = append && hd_valid[append_stream];

  gfr_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(SLOTS)
  ) u_link_ram (
      .clk  (clk),
      .we   (link_we),
      .waddr(tail[append_stream]),
      .wdata(append_link),
      .re   (fetch_start),
      .raddr(fetch_addr),
      .rdata(link_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait_valid  <= 1'b0;
      fetch_wait_stream <= '0;
      fetch_ret_valid   <= 1'b0;
      fetch_ret_stream  <= '0;
      fetch_ret         <= '0;
    end else begin
      fetch_wait_valid  <= fetch_start;
      fetch_wait_stream <= sel_stream;
      fetch_ret_valid   <= fetch_wait_valid && !kill[fetch_wait_stream];
      fetch_ret_stream  <= fetch_wait_stream;
      fetch_ret         <= link_t'(link_rdata);
    end
  end

  assign fetch_ret_done = slot_done[fetch_ret.slot] || (done_seen && (done_slot == fetch_ret.slot));
  assign fetch_ret_early = slot_early[fetch_ret.slot] ||
      (early_valid && (early.slot[SLOT_W-1:0] == fetch_ret.slot));

  // Update stream windows
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic granted;
      logic returning;
      logic appended;
      logic returned;

      granted = (fire_cur && cur_onehot[s]) || (fire_cand && cand_onehot[s]);
      returning = return_valid && (return_stream == STREAM_W'(s));
      appended = append && (append_stream == STREAM_W'(s));
      returned = fetch_ret_valid && (fetch_ret_stream == STREAM_W'(s)) && !kill[s];

      hd_valid_next[s] = hd_valid[s];
      hd_next[s] = hd[s];
      hd_first_next[s] = hd_first[s];
      nx_valid_next[s] = nx_valid[s];
      nx_next[s] = nx[s];
      tail_next[s] = tail[s];
      tail_in_window_next[s] = tail_in_window[s];
      busy_next[s] = busy[s];

      // Mark done and early reads in the window
      if (done_seen && (done_slot == hd[s].slot)) begin
        hd_next[s].done = 1'b1;
      end
      if (early_valid && (early.slot[SLOT_W-1:0] == hd[s].slot)) begin
        hd_next[s].early = 1'b1;
      end
      if (done_seen && (done_slot == nx[s].slot)) begin
        nx_next[s].done = 1'b1;
      end
      if (early_valid && (early.slot[SLOT_W-1:0] == nx[s].slot)) begin
        nx_next[s].early = 1'b1;
      end

      // Consume granted beats and advance past a finished head
      if (granted) begin
        hd_next[s].beats = fire_cur ? cur_size.left : cand_size.left;
        hd_first_next[s] = 1'b0;
        if (grant_last) begin
          hd_valid_next[s] = nx_valid[s];
          hd_next[s] = nx_next[s];
          hd_first_next[s] = 1'b1;
          nx_valid_next[s] = 1'b0;
          busy_next[s] = nx_valid[s] && !tail_in_window[s];
        end
      end

      // Append behind the tail
      if (appended) begin
        tail_next[s] = issue.slot[SLOT_W-1:0];
        if (!hd_valid_next[s] && !busy_next[s]) begin
          hd_valid_next[s] = 1'b1;
          hd_next[s] = '{
              slot: append_link.slot,
              beats: append_link.beats,
              func: append_link.func,
              done: 1'b0,
              early: 1'b0
          };
          hd_first_next[s] = 1'b1;
          tail_in_window_next[s] = 1'b1;
        end else if (!nx_valid_next[s] && !busy_next[s]) begin
          nx_valid_next[s] = 1'b1;
          nx_next[s] = '{
              slot: append_link.slot,
              beats: append_link.beats,
              func: append_link.func,
              done: 1'b0,
              early: 1'b0
          };
          tail_in_window_next[s] = 1'b1;
        end else begin
          tail_in_window_next[s] = 1'b0;
        end
      end

      // Take a fetched link into the window
      if (returned) begin
        nx_valid_next[s] = 1'b1;
        nx_next[s] = '{
            slot: fetch_ret.slot,
            beats: fetch_ret.beats,
            func: fetch_ret.func,
            done: fetch_ret_done,
            early: fetch_ret_early
        };
        busy_next[s] = 1'b0;
        tail_in_window_next[s] = (fetch_ret.slot == tail_next[s]);
      end

      // Drop the lists of a function under reset
      if (kill[s]) begin
        hd_valid_next[s] = 1'b0;
        nx_valid_next[s] = 1'b0;
        busy_next[s] = 1'b0;
        tail_in_window_next[s] = 1'b1;
      end

      // Count credits
      if (granted) begin
        credits_next[s] = fire_cur ? cur_size.credits_after : cand_size.credits_after;
        has_credit_next[s] = fire_cur ? cur_size.credits_left : cand_size.credits_left;
      end else if (returning) begin
        credits_next[s] = credits[s] + return_count;
        has_credit_next[s] = 1'b1;
      end else begin
        credits_next[s] = credits[s];
        has_credit_next[s] = has_credit[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid       <= '0;
      hd             <= '0;
      hd_first       <= '0;
      nx_valid       <= '0;
      nx             <= '0;
      tail           <= '0;
      tail_in_window <= '1;
      busy           <= '0;
      credits        <= '0;
      has_credit     <= '0;
    end else begin
      hd_valid       <= hd_valid_next;
      hd             <= hd_next;
      hd_first       <= hd_first_next;
      nx_valid       <= nx_valid_next;
      nx             <= nx_next;
      tail           <= tail_next;
      tail_in_window <= tail_in_window_next;
      busy           <= busy_next;
      credits        <= credits_next;
      has_credit     <= has_credit_next;
    end
  end

  assign stream_credits = credits;

  // Free the slot and tag of a released read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      slot_free       <= '0;
      evt             <= '0;
      evt_func        <= '0;
    end else begin
      slot_free_valid             <= eg_done_valid;
      slot_free.slot              <= eg_done.slot;
      slot_free.func              <= eg_done.func;
      slot_free.stream            <= eg_done.stream;
      slot_free.flush             <= 1'b0;
      slot_free.free_tag          <= 1'b1;
      evt.read_released           <= eg_done_valid;
      evt_func[EVT_READ_RELEASED] <= eg_done.func;
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
      cur_head.early,
      cand_head.early,
      issue.tag,
      issue.addr_lo,
      issue.host_beats,
      issue.nblocks,
      issue.irq_on_done,
      issue.user,
      issue.timeout_us,
      issue.row,
      issue.flush,
      issue.slot,
      issue.stream,
      issue.func,
      early.tag,
      early.slot,
      done.err,
      done.err_off,
      done.poisoned,
      done.slot,
      eg_done.stream,
      eg_done.nblocks,
      eg_done.row,
      credit_stream,
      func_free_func,
      func_cfg,
      stream_cfg
  };

  // Null beat and halt clear, not built yet
  assign stream_reads_left = '0;
  assign stream_closing    = '0;

`ifndef SYNTHESIS
  // Grant handshake holds until taken
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(grant));
  // verilog_format: on

  // A granted read is done and its beats fit the stream credits
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> hd_valid[sel_stream] && !busy[sel_stream]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> slot_done[grant.slot[SLOT_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> CREDIT_W'(grant_beats) <= credits[sel_stream]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && (hd[sel_stream].beats != '0) |-> grant_beats != '0);

  // Credit counters never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> {1'b0, credits[return_stream]} + (CREDIT_W + 1)'(return_count) <
          (CREDIT_W + 1)'(1 << CREDIT_W));

  // Window and credit invariants
  for (genvar s = 0; s < STREAMS; s++) begin : g_window_checks
    assert property (@(posedge clk) disable iff (!rst_n) has_credit[s] == (credits[s] != '0));
    assert property (@(posedge clk) disable iff (!rst_n) busy[s] |-> hd_valid[s] && !nx_valid[s]);
    assert property (@(posedge clk) disable iff (!rst_n)
        nx_valid[s] |-> hd_valid[s] && (hd[s].slot != nx[s].slot));
    assert property (@(posedge clk) disable iff (!rst_n) !hd_valid[s] |-> tail_in_window[s]);
  end

  // Fetches return only to waiting streams
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ret_valid |-> busy[fetch_ret_stream]);

  // The splitter counts the output beats of each read from its offset in the descriptor
  assert property (@(posedge clk) disable iff (!rst_n) append |-> issue.out_beats == read_out_beats(
      issue.desc_first, issue.desc_last, issue.desc_off[DB_W-1:0], issue.length
  ));

  // A done never arrives in the cycle its slot is issued
  assert property (@(posedge clk) disable iff (!rst_n)
      append && done_seen |-> done_slot != issue.slot[SLOT_W-1:0]);

  // The output queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !spare_valid);
`endif

endmodule
