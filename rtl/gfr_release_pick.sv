// Release turn pick

module gfr_release_pick
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type entry_t = logic,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned SLOT_W = clog2_min1(CFG.tags),
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(FUNCS),
    localparam int unsigned BEATS_W = OUT_BEATS_W,
    localparam int unsigned DEF_W = WEIGHT_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Live settings and control
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    input logic            [  FUNCS-1:0] func_quiesce,

    // Stream lists
    input logic [STREAMS-1:0]              head_valid,
    input logic [STREAMS-1:0][ SLOT_W-1:0] head_slot,
    input logic [STREAMS-1:0][BEATS_W-1:0] head_beats,
    input logic [STREAMS-1:0][ FUNC_W-1:0] head_func,
    input logic [STREAMS-1:0]              head_done,
    input logic [STREAMS-1:0]              head_early,

    // Credits, null beats and function reset
    input logic [STREAMS-1:0] credit_any,
    input logic [STREAMS-1:0] pending_close,
    input logic [STREAMS-1:0] close_taken,
    input logic [STREAMS-1:0] kill,

    // What every stream offers
    output entry_t [STREAMS-1:0] offer,
    output logic   [STREAMS-1:0] base_ok,
    output logic   [STREAMS-1:0] early_ok,

    // Current turn and candidate
    input  logic               cur_valid,
    input  logic [STREAMS-1:0] cur_onehot,
    input  logic               cand_valid,
    input  logic [STREAMS-1:0] cand_onehot,
    input  logic               cand_load,
    output logic [  DEF_W-1:0] cur_stream_quantum,
    output logic               rivals,
    output logic               no_waiters,

    // Next turn
    output logic                offer_valid,
    output logic                offer_is_done,
    output logic [ STREAMS-1:0] offer_onehot,
    output logic [STREAM_W-1:0] offer_stream,
    output logic [   DEF_W-1:0] offer_quantum
);

  function automatic logic [STREAM_W-1:0] index_of(input logic [STREAMS-1:0] onehot);
    logic [STREAM_W-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      index = index | (STREAM_W'(s) & {STREAM_W{onehot[s]}});
    end
    return index;
  endfunction

  // Find the requests below each stream
  function automatic logic [STREAMS-1:0] below_or(input logic [STREAMS-1:0] bits);
    logic [STREAMS:0] span;
    span = {bits, 1'b0};
    for (int unsigned step = 1; step < STREAMS; step = step * 2) begin
      span = span | (span << step);
    end
    return span[STREAMS-1:0];
  endfunction

  // Round-robin pick over every stream, as one rotation, one-hot, with the turn kept as a mask
  // of the streams at or after the pointer. The pick is the first request inside the mask, else
  // the first request. Both come from prefix ORs, so the depth grows with the log of the stream
  // count. The second half of the result is the mask after the pick, which is empty after the
  // last stream and then picks as a full mask does.
  function automatic logic [2*STREAMS-1:0] pick_stream(input logic [STREAMS-1:0] request,
                                                       input logic [STREAMS-1:0] mask);
    logic [STREAMS-1:0] upper;
    logic [STREAMS-1:0] upper_below;
    logic [STREAMS-1:0] all_below;
    logic               upper_any;
    upper       = request & mask;
    upper_below = below_or(upper);
    all_below   = below_or(request);
    upper_any   = upper_below[STREAMS-1] || upper[STREAMS-1];
    return upper_any ? {upper_below, upper & ~upper_below} : {all_below, request & ~all_below};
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

  logic [ STREAMS-1:0]            blocked;
  logic [ STREAMS-1:0]            offer_ok;
  logic [ STREAMS-1:0]            in_use;
  logic [ STREAMS-1:0]            tree_done;
  logic [ STREAMS-1:0]            tree_early;
  logic [ STREAMS-1:0]            done_request;
  logic [ STREAMS-1:0]            early_request;
  logic [ STREAMS-1:0]            done_waiting;
  logic [ STREAMS-1:0]            early_waiting;
  logic [ STREAMS-1:0]            turn_mask;
  logic [ STREAMS-1:0]            turn_mask_q;
  logic [ STREAMS-1:0]            turn_after_q;
  logic                           turn_moved_q;
  logic [ STREAMS-1:0]            done_pick;
  logic [ STREAMS-1:0]            done_after;
  logic [ STREAMS-1:0]            early_pick;
  logic [ STREAMS-1:0]            early_after;
  logic                           done_live;
  logic                           early_live;
  logic [ STREAMS-1:0][DEF_W-1:0] stream_quantum;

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
  assign {done_after, done_pick} = pick_stream(done_waiting, turn_mask);
  assign {early_after, early_pick} = pick_stream(early_waiting, turn_mask);

  assign done_live = |(done_pick & tree_done);
  assign early_live = |(early_pick & tree_early);

  assign offer_is_done = |done_waiting;
  assign offer_valid = offer_is_done ? done_live : early_live;
  assign offer_onehot = offer_is_done ? done_pick : early_pick;
  assign offer_stream = index_of(offer_onehot);
  assign offer_quantum = select_quantum(offer_onehot, stream_quantum);

  // Streams other than the current one that waited with a done read in the last cycle
  assign rivals = |(done_request & ~cur_onehot & ~(cand_onehot &{STREAMS{cand_valid}}));

  assign no_waiters = !(|done_waiting) && !(|early_waiting);
  assign cur_stream_quantum = select_quantum(cur_onehot, stream_quantum);

  // Move the turn past every stream loaded from the pick. The turn after the pick is registered
  // in every cycle, and a flag registered from the load selects it in the next one, because the
  // load is decided late and as an enable of the whole mask it missed the clock.
  assign turn_mask = turn_moved_q ? turn_after_q : turn_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_mask_q  <= '1;
      turn_after_q <= '1;
      turn_moved_q <= 1'b0;
    end else begin
      turn_mask_q  <= turn_mask;
      turn_after_q <= offer_is_done ? done_after : early_after;
      turn_moved_q <= cand_load && offer_valid;
    end
  end

`ifndef SYNTHESIS
  // Pointer that the turn mask stands for, the first stream inside it
  logic [STREAM_W-1:0] turn_pointer;

  assign turn_pointer = STREAM_W'(STREAMS - $countones(turn_mask));

  a_turn_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (turn_mask & ~(turn_mask << 1)) == '0 ||
      ((turn_mask & ~(turn_mask << 1)) == STREAMS'(1) << turn_pointer))
  else $error("gfr_release_pick: turn mask %b is not a thermometer", turn_mask);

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

  // A load that finds nothing in the rotation leaves the pointer where it was
  assert property (@(posedge clk) disable iff (!rst_n) cand_load && !offer_valid |=> $stable(
      turn_pointer
  ));

  // A stream is loaded only when it is in no turn
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> !in_use[offer_stream]);

  // The rotation model wraps at the pointer width
  assert property (@(posedge clk) STREAMS == (1 << STREAM_W));
`endif

endmodule
