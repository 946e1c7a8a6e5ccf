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
    input logic      [1:0] done_valid,
    input gfr_done_t [1:0] done,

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

  // A grant and the state it leaves behind
  typedef struct packed {
    logic [BEATS_W-1:0]  beats;
    logic                last;
    logic [BEATS_W-1:0]  left;
    logic [CREDIT_W-1:0] credits_after;
    logic [DEF_W-1:0]    deficit_after;
  } sizing_t;

  // Size a grant as the least of remaining beats, credits and deficit. Every outcome and both
  // compares of the remaining beats are worked out in parallel, which keeps the subtractions and
  // the lesser of credits and deficit off the select path. A zero-beat read takes no credit.
  function automatic sizing_t size_grant(
      input logic [BEATS_W-1:0] remaining, input logic [CREDIT_W-1:0] available,
      input logic [CREDIT_W-1:0] returned, input logic [DEF_W-1:0] deficit);
    sizing_t sizing;
    logic credits_first;
    logic fits_credits;
    logic fits_deficit;
    logic [CREDIT_W-1:0] with_return;
    credits_first = available < CREDIT_W'(deficit);
    fits_credits = DEF_W'(remaining) <= DEF_W'(available);
    fits_deficit = DEF_W'(remaining) <= deficit;
    with_return = available + returned;
    if (credits_first ? fits_credits : fits_deficit) begin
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
  logic       [ STREAMS-1:0][CREDIT_W-1:0] credit_now;
  logic       [ STREAMS-1:0]               credit_any;
  logic                                    take_any;
  logic       [CREDIT_W-1:0]               take_result;
  logic       [CREDIT_W-1:0]               grant_credits;
  logic       [CREDIT_W-1:0]               cur_available;
  logic       [CREDIT_W-1:0]               cand_available;
  logic       [CREDIT_W-1:0]               cur_returned;
  logic       [CREDIT_W-1:0]               cand_returned;
  logic                                    return_valid;
  logic       [STREAM_W-1:0]               return_stream;
  logic       [CREDIT_W-1:0]               return_count;
  logic       [ STREAMS-1:0]               pending_close;
  logic       [ STREAMS-1:0]               close_taken;
  logic       [ STREAMS-1:0]               close_held;

  // Function reset
  logic       [ STREAMS-1:0]               kill;

  // Arbitration
  entry_t     [ STREAMS-1:0]               offer;
  logic       [ STREAMS-1:0]               base_ok;
  logic       [ STREAMS-1:0]               early_ok;
  logic                                    rivals;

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

  entry_t     [ STREAMS-1:0]               list_head;
  entry_t                                  cur_head;
  entry_t                                  cur_list;
  logic                                    cur_ready;
  logic                                    cur_close;
  sizing_t                                 cur_size;
  sizing_t                                 cur_list_size;
  sizing_t                                 cur_close_size;
  entry_t                                  cand_head;
  entry_t                                  cand_list;
  logic                                    cand_ready;
  logic                                    cand_close;
  sizing_t                                 cand_size;
  sizing_t                                 cand_list_size;
  sizing_t                                 cand_close_size;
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

  // Done lane 1, not taken yet
  logic unused_done_lane1;

  assign unused_done_lane1 = ^{done_valid[1], done[1]};

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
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
      .done_valid       (done_valid[0]),
      .done             (done[0]),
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

  // Offer every stream and pick the next turn
  gfr_release_pick #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .func_cfg          (func_cfg),
      .stream_cfg        (stream_cfg),
      .func_quiesce      (func_quiesce),
      .head_valid        (head_valid),
      .head_slot         (head_slot),
      .head_beats        (head_beats),
      .head_func         (head_func),
      .head_done         (head_done),
      .head_early        (head_early),
      .credit_any        (credit_any),
      .pending_close     (pending_close),
      .close_taken       (close_taken),
      .kill              (kill),
      .offer             (offer),
      .base_ok           (base_ok),
      .early_ok          (early_ok),
      .cur_valid         (cur_valid),
      .cur_onehot        (cur_onehot),
      .cand_valid        (cand_valid),
      .cand_onehot       (cand_onehot),
      .cand_load         (cand_load),
      .cur_stream_quantum(cur_stream_quantum),
      .rivals            (rivals),
      .no_waiters        (no_waiters),
      .offer_valid       (offer_valid),
      .offer_is_done     (offer_is_done),
      .offer_onehot      (offer_onehot),
      .offer_stream      (offer_stream),
      .offer_quantum     (offer_quantum)
  );

  // Size both possible grants before the choice. A done arriving in this cycle already counts,
  // which saves a cycle of latency. The current stream starts a new quantum when its deficit is
  // spent and no other stream waits for a turn, so a lone stream never waits for the candidate
  // pipeline.
  // Size the list head and the null beat apart, and choose between them by the stream's null-beat
  // flag after the sizing. The flag then meets the sizing only in the last select, rather than in
  // front of the stream select, the compares and the subtractions.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      list_head[s] = '{
          slot: head_slot[s],
          beats: head_beats[s],
          func: head_func[s],
          done: head_done[s],
          early: head_early[s]
      };
    end
  end

  assign cur_head = select_entry(cur_onehot, offer);
  assign cur_list = select_entry(cur_onehot, list_head);
  assign cur_close = |(cur_onehot & pending_close);
  assign cur_ready = |(cur_onehot & base_ok) &&
      (cur_close || cur_list.done || (done_seen && (done_slot == cur_list.slot)));

  // Take the beats of the last grant off the deficit here rather than at the grant, which keeps
  // the subtraction off the sizing path
  assign cur_deficit = cur_spend_from - DEF_W'(cur_spent);
  assign cur_spent_all = cur_spend_from == DEF_W'(cur_spent);
  assign cur_budget = cur_spent_all ? cur_quantum : cur_deficit;
  // Take the bypass for the current stream whenever a grant was made in the last cycle, because
  // that grant was always the current stream's. The candidate never holds the stream of the last
  // grant, so it reads the credit registers alone.
  assign cur_available = take_any ? take_result : select_count(cur_onehot, credits);
  assign cur_returned = (return_valid && (return_stream == cur_stream)) ? return_count : '0;
  assign cur_list_size = size_grant(cur_list.beats, cur_available, cur_returned, cur_budget);
  assign cur_close_size = size_grant(BEATS_W'(1), cur_available, cur_returned, cur_budget);
  assign cur_size = cur_close ? cur_close_size : cur_list_size;

  assign cand_head = select_entry(cand_onehot, offer);
  assign cand_list = select_entry(cand_onehot, list_head);
  assign cand_close = |(cand_onehot & pending_close);
  assign cand_ready = |(cand_onehot & base_ok) &&
      (cand_close || cand_list.done || (done_seen && (done_slot == cand_list.slot)));
  assign cand_available = select_count(cand_onehot, credits);
  assign cand_returned = (return_valid && (return_stream == cand_stream)) ? return_count : '0;
  assign cand_list_size = size_grant(cand_list.beats, cand_available, cand_returned, cand_quantum);
  assign cand_close_size = size_grant(BEATS_W'(1), cand_available, cand_returned, cand_quantum);
  assign cand_size = cand_close ? cand_close_size : cand_list_size;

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
  assign cur_rejoin = fire_cand && cur_valid && cur_ready && no_waiters;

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

  // Count credits and null beats
  assign grant_credits = fire_cur ? cur_size.credits_after : cand_size.credits_after;

  gfr_release_credits #(
      .CFG(CFG)
  ) u_credits (
      .clk             (clk),
      .rst_n           (rst_n),
      .credit_valid    (credit_valid),
      .credit_stream   (credit_stream),
      .credit_count    (credit_count),
      .return_valid    (return_valid),
      .return_stream   (return_stream),
      .return_count    (return_count),
      .grant_fire      (grant_fire),
      .grant_close     (grant_close),
      .grant_onehot    (pop_onehot),
      .grant_credits   (grant_credits),
      .credits         (credits),
      .credit_now      (credit_now),
      .credit_any      (credit_any),
      .take_any        (take_any),
      .take_result     (take_result),
      .kill            (kill),
      .stream_open     (stream_open),
      .close_pop       (out_pop && grant.close),
      .close_pop_stream(grant.stream[STREAM_W-1:0]),
      .pending_close   (pending_close),
      .close_taken     (close_taken),
      .close_held      (close_held),
      .stream_closing  (stream_closing)
  );

  assign stream_credits = credit_now;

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
    cur_head.beats,
    cur_head.done,
    cur_head.early,
    cur_list.func,
    cur_list.early,
    cand_head.beats,
    cand_head.done,
    cand_head.early,
    cand_list.func,
    cand_list.early,
    eg_done,
    func_free_func,
    stream_halted
  };

`ifndef SYNTHESIS
  function automatic logic [STREAMS-1:0] onehot_of(input logic [STREAM_W-1:0] stream);
    logic [STREAMS-1:0] onehot;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      onehot[s] = (stream == STREAM_W'(s));
    end
    return onehot;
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
  end

  // Every queued null beat is in the output register or the spare
  int unsigned closes_held;
  assign closes_held = 32'(grant_valid && grant.close) + 32'(spare_valid && spare.close);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(close_held) == closes_held);

  // A turn never starts a new quantum while a candidate is ready
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_cur && (cur_deficit == '0) |-> !cand_ok);

  // A stream rejoins only when the pick has nothing to offer, and comes back as the candidate
  // behind the stream that took the turn
  assert property (@(posedge clk) disable iff (!rst_n) cur_rejoin |-> cand_load && !offer_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_rejoin |=> cand_valid && (cand_stream == $past(
      cur_stream
  )));

  // A stream starts a new quantum in place only while no other stream waits with a done read
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_cur && cur_spent_all |-> !rivals && !cand_ok);

  // The last grant went to the current stream, never to the candidate, and left the credits
  // that it was sized to leave
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && take_any |-> |(cur_onehot & $past(
      pop_onehot
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && take_any |-> !(|(cand_onehot & $past(
      pop_onehot
  ))));
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |=> credit_now[$past(
      sel_stream
  )] == $past(
      grant_credits
  ));

  // A grant never spends more than the deficit it was sized from
  assert property (@(posedge clk) disable iff (!rst_n) DEF_W'(cur_spent) <= cur_spend_from);
  assert property (@(posedge clk) disable iff (!rst_n) fire_cur |=> cur_deficit == $past(
      cur_size.deficit_after
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fire_cand |=> cur_deficit == $past(
      cand_size.deficit_after
  ));


  // The output queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !spare_valid);

  // Lane 1 is not taken yet
  a_done_lane1_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid[1])
  else $error("gfr_release_seq: done on lane 1");
`endif

endmodule
