// Release sequencer proof harness

module gfr_release_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG        = GFR_CFG_FORMAL,
    localparam int unsigned STREAMS    = CFG.streams,
    localparam int unsigned FUNCS      = CFG.funcs,
    localparam int unsigned SLOT_W     = clog2_min1(CFG.tags),
    localparam int unsigned STREAM_W   = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W     = clog2_min1(FUNCS),
    localparam int unsigned WEIGHT_MAX = 1,
    localparam int unsigned BEATS_MAX  = 3,
    localparam int unsigned CREDIT_MAX = 7
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [  FUNCS-1:0][WEIGHT_W-1:0] func_weight,
    input logic [STREAMS-1:0][  FUNC_W-1:0] stream_func,
    input logic [  FUNCS-1:0]               func_quiesce,
    input logic [STREAMS-1:0]               stream_open,

    // Splitter, scoreboard and checker
    input logic                   issue_valid,
    input logic                   issue_reissue,
    input logic                   issue_flush,
    input logic                   issue_has_tag,
    input logic [     SLOT_W-1:0] issue_slot,
    input logic [   STREAM_W-1:0] issue_stream,
    input logic [OUT_BEATS_W-1:0] issue_beats,
    input logic                   issue_first,
    input logic                   early_valid,
    input logic [     SLOT_W-1:0] early_slot,
    input logic                   done_valid,
    input logic [     SLOT_W-1:0] done_slot,
    input logic [      ERR_W-1:0] done_err,

    // Consumer and egress
    input logic                    credit_valid,
    input logic [    STREAM_W-1:0] credit_stream,
    input logic [CREDIT_RET_W-1:0] credit_count,
    input logic                    grant_ready,
    input logic                    eg_done_valid,
    input logic [      SLOT_W-1:0] eg_done_slot,

    // Reconfiguration
    input logic              func_free_valid,
    input logic [FUNC_W-1:0] func_free_func
);

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  // Hold the stream to function map, and keep weights small so the bound stays short
  logic [STREAMS-1:0][FUNC_W-1:0] stream_func_held;

  always_ff @(posedge clk) begin
    stream_func_held <= stream_func;
  end

  always_comb begin
    if (!first) begin
      stream_func_stable : assume (stream_func == stream_func_held);
    end
`ifndef GFR_RELEASE_ORDER
    for (int unsigned f = 0; f < FUNCS; f++) begin
      assume (32'(func_weight[f]) <= WEIGHT_MAX);
    end
`endif
  end

  // Keep reads short and the consumer buffer small, which bounds every count of the proof
  logic [STREAMS-1:0][CREDIT_W-1:0] stream_credits;
  logic                             credit_pending;
  logic [       STREAM_W-1:0]       credit_pending_stream;
  logic [   CREDIT_RET_W-1:0]       credit_pending_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending        <= 1'b0;
      credit_pending_stream <= '0;
      credit_pending_count  <= '0;
    end else begin
      credit_pending        <= credit_valid;
      credit_pending_stream <= credit_stream;
      credit_pending_count  <= credit_count;
    end
  end

  // The order proof takes reads, weights and credit counts of any size
`ifndef GFR_RELEASE_ORDER
  always_comb begin
    if (issue_valid) begin
      assume (32'(issue_beats) <= BEATS_MAX);
    end
    if (credit_valid) begin
      assume (32'(stream_credits[credit_stream]) + 32'(credit_count) +
          ((credit_pending && (credit_pending_stream == credit_stream)) ?
           32'(credit_pending_count) : 0) <= CREDIT_MAX);
    end
  end
`endif

  // Build the port structures
  gfr_func_cfg_t   [  FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg;
  gfr_issue_t                    issue;
  gfr_early_t                    early;
  gfr_done_t                     done;
  gfr_eg_done_t                  eg_done;

  always_comb begin
    func_cfg   = '0;
    stream_cfg = '0;
    for (int unsigned f = 0; f < FUNCS; f++) begin
      func_cfg[f].enable = 1'b1;
      func_cfg[f].weight = func_weight[f];
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func   = MAX_FUNC_W'(stream_func[s]);
    end

    issue            = '0;
    issue.reissue    = issue_reissue;
    issue.flush      = issue_flush;
    issue.has_tag    = issue_has_tag;
    issue.slot       = MAX_SLOT_W'(issue_slot);
    issue.stream     = MAX_STREAM_W'(issue_stream);
    issue.func       = MAX_FUNC_W'(stream_func[issue_stream]);
    issue.out_beats  = issue_beats;
    issue.desc_first = issue_first;

    early      = '0;
    early.slot = MAX_SLOT_W'(early_slot);

    done      = '0;
    done.slot = MAX_SLOT_W'(done_slot);
    done.err  = done_err;

    eg_done      = '0;
    eg_done.slot = MAX_SLOT_W'(eg_done_slot);
  end

  gfr_release_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    ('0),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       ({1'b0, done_valid}),
      .done             ({gfr_done_t'('0), done}),
      .credit_valid     (credit_valid),
      .credit_stream    (TDEST_W'(credit_stream)),
      .credit_count     (credit_count),
      .stream_credits   (stream_credits),
      .grant_valid      (),
      .grant_ready      (grant_ready),
      .grant            (),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (),
      .slot_free        (),
      .func_free_valid  (func_free_valid),
      .func_free_func   (MAX_FUNC_W'(func_free_func)),
      .grant_func_queued(),
      .evt              (),
      .evt_func         (),
      .stream_open      (stream_open),
      .stream_reads_left(),
      .stream_closing   ()
  );

`ifdef GFR_RELEASE_ORDER
  // Shadow of every stream list in append order, moved by the list's own registered grant
  localparam int unsigned WINDOW = 4;
  localparam int unsigned INDEX_W = 2;
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned COUNT_W = SLOT_W + 1;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [OUT_BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]      func;
    logic                   flush;
  } link_t;

  logic [STREAMS-1:0][SLOTS-1:0][SLOT_W-1:0]      shadow_slot;
  logic [STREAMS-1:0][SLOTS-1:0][OUT_BEATS_W-1:0] shadow_beats;
  logic [STREAMS-1:0][COUNT_W-1:0]                shadow_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_slot  <= '0;
      shadow_beats <= '0;
      shadow_count <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        logic [SLOTS-1:0][SLOT_W-1:0]      slots;
        logic [SLOTS-1:0][OUT_BEATS_W-1:0] beats;
        logic [COUNT_W-1:0]                count;
        slots = shadow_slot[s];
        beats = shadow_beats[s];
        count = shadow_count[s];

        // Take granted beats and drop a read that left
        if (u_seq.u_list.pop_q_hit[s]) begin
          beats[0] = u_seq.u_list.pop_q_left;
        end
        if (u_seq.u_list.pop_q_leave[s]) begin
          for (int unsigned j = 0; j + 1 < SLOTS; j++) begin
            slots[j] = slots[j+1];
            beats[j] = beats[j+1];
          end
          count = count - COUNT_W'(1);
        end

        // Append behind the tail
        if (u_seq.u_list.append && (u_seq.u_list.append_stream == STREAM_W'(s))) begin
          for (int unsigned j = 0; j < SLOTS; j++) begin
            if (count == COUNT_W'(j)) begin
              slots[j] = u_seq.u_list.append_slot;
              beats[j] = u_seq.u_list.append_link.beats;
            end
          end
          count = count + COUNT_W'(1);
        end

        // Drop the list of a function under reset
        if (u_seq.kill[s]) begin
          count = '0;
        end
        shadow_slot[s]  <= slots;
        shadow_beats[s] <= beats;
        shadow_count[s] <= count;
      end
    end
  end

  // Find a tracked read in the lists, as appended or pending its append
  typedef struct packed {
    logic                   open;
    logic [COUNT_W-1:0]     place;
    logic [OUT_BEATS_W-1:0] beats;
  } found_t;

  function automatic found_t find_read(input logic [SLOT_W-1:0] slot,
                                       input logic [STREAM_W-1:0] stream);
    found_t found;
    found = '0;
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if ((COUNT_W'(j) < shadow_count[stream]) && (shadow_slot[stream][j] == slot)) begin
        found.open  = !((j == 0) && u_seq.u_list.pop_q_leave[stream]);
        found.place = COUNT_W'(j);
        found.beats = ((j == 0) && u_seq.u_list.pop_q_hit[stream]) ? u_seq.u_list.pop_q_left :
            shadow_beats[stream][j];
      end
    end
    if (u_seq.u_list.append && (u_seq.u_list.append_stream == stream) &&
        (u_seq.u_list.append_slot == slot)) begin
      found.open  = 1'b1;
      found.place = shadow_count[stream];
      found.beats = u_seq.u_list.append_link.beats;
    end
    return found;
  endfunction

  // Tie the list registers, the link RAM and the fetch pipeline to the shadow
  logic [STREAMS-1:0] list_counted;
  logic [STREAMS-1:0] list_window;
  logic [STREAMS-1:0] list_fetch;
  logic [STREAMS-1:0] list_links;
  logic [STREAMS-1:0] list_tail;
  logic [STREAMS-1:0] list_apart;
  logic [STREAMS-1:0] list_head;
  logic               list_append;
  logic               list_pop;
  logic               turn_onehot;
  found_t             first_found;
  found_t             second_found;
  logic               track_first_kept;
  logic               track_second_kept;
  logic               track_order_kept;
  logic               queue_placed;

  always_comb begin
    list_append = !u_seq.u_list.append ||
        ((u_seq.u_list.append_link.slot == u_seq.u_list.append_slot) &&
         u_seq.u_release_props.live[u_seq.u_list.append_slot] &&
         (u_seq.u_release_props.slot_stream[u_seq.u_list.append_slot] ==
          u_seq.u_list.append_stream) &&
         !u_seq.u_release_props.last_granted[u_seq.u_list.append_slot]);
    list_pop = (u_seq.u_list.pop_q_hit == (u_seq.u_list.pop_q_valid ?
        (STREAMS'(1) << u_seq.u_list.pop_q_stream) : '0)) &&
        (u_seq.u_list.pop_q_leave == (u_seq.u_list.pop_q_last ? u_seq.u_list.pop_q_hit : '0));
    turn_onehot = (!u_seq.cur_valid ||
        (u_seq.cur_onehot == (STREAMS'(1) << u_seq.cur_stream))) &&
        (!u_seq.cand_valid || (u_seq.cand_onehot == (STREAMS'(1) << u_seq.cand_stream)));

    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic [COUNT_W-1:0] count;
      logic [INDEX_W-1:0] head;
      logic [2:0]         held;
      logic [COUNT_W-1:0] behind;
      logic               wait_here;
      logic               ret_here;
      logic [INDEX_W-1:0] ret_place;
      count = shadow_count[s];
      head = u_seq.u_list.head_index[s];
      held = u_seq.u_list.held[s];
      behind = u_seq.u_list.behind[s];
      wait_here = u_seq.u_list.fetch_wait_valid &&
          (u_seq.u_list.fetch_wait_stream == STREAM_W'(s));
      ret_here = u_seq.u_list.fetch_ret_valid && (u_seq.u_list.fetch_ret_stream == STREAM_W'(s));
      ret_place = u_seq.u_list.fetch_ret_index - head;

      // Show the head at the place past the registered grant
      list_head[s] = u_seq.u_list.head_pick[s] ==
          (WINDOW'(1) << (head + INDEX_W'(u_seq.u_list.pop_q_leave[s])));

      // Count the window and the reads behind it
      list_counted[s] = (32'(held) + 32'(behind) == 32'(count)) && (32'(held) <= WINDOW) &&
          ((behind == '0) || (32'(held) == WINDOW)) && (32'(count) <= SLOTS) &&
          (!u_seq.u_list.pop_q_hit[s] || (count != '0));

      // Hold the first reads in the window, apart from those on their way from the RAM
      list_window[s] = 1'b1;
      for (int unsigned j = 0; j < WINDOW; j++) begin
        logic [INDEX_W-1:0] index;
        logic               fetching;
        index = head + INDEX_W'(j);
        fetching = (wait_here && (u_seq.u_list.fetch_wait_index == index)) ||
            (ret_here && (u_seq.u_list.fetch_ret_index == index));
        if (j < 32'(held)) begin
          if (u_seq.u_list.filled[s][index] == fetching) begin
            list_window[s] = 1'b0;
          end
          if (u_seq.u_list.filled[s][index] &&
              ((u_seq.u_list.ring[s][index].slot != shadow_slot[s][j]) ||
               (u_seq.u_list.ring[s][index].beats != shadow_beats[s][j]))) begin
            list_window[s] = 1'b0;
          end
        end else if (u_seq.u_list.filled[s][index]) begin
          list_window[s] = 1'b0;
        end
      end

      // Fetch a read into the last window place, and land it before it reaches the head
      list_fetch[s] = 1'b1;
      if (wait_here) begin
        list_fetch[s] = (u_seq.u_list.fetch_wait_index == head + INDEX_W'(3)) &&
            (32'(held) == WINDOW) &&
            (link_t'(u_seq.u_list.link_rdata).slot == shadow_slot[s][3]) &&
            (link_t'(u_seq.u_list.link_rdata).beats == shadow_beats[s][3]);
      end
      if (ret_here) begin
        list_fetch[s] = list_fetch[s] && ((ret_place == INDEX_W'(2)) ||
            (ret_place == INDEX_W'(3))) && (3'(ret_place) < held) &&
            (u_seq.u_list.fetch_ret.slot == shadow_slot[s][ret_place]) &&
            (u_seq.u_list.fetch_ret.beats == shadow_beats[s][ret_place]) &&
            !(wait_here && (ret_place == INDEX_W'(3)));
      end

      // Link every read behind the window from the read two places ahead of it
      list_links[s] = 1'b1;
      for (int unsigned j = WINDOW; j < SLOTS; j++) begin
        link_t word;
        word = link_t'(u_seq.u_list.u_link_ram.g_flops.words[shadow_slot[s][j-2]]);
        if ((COUNT_W'(j) < count) &&
            ((word.slot != shadow_slot[s][j]) || (word.beats != shadow_beats[s][j]))) begin
          list_links[s] = 1'b0;
        end
      end

      // Keep the tail and the read before it
      list_tail[s] = 1'b1;
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if ((count == COUNT_W'(j + 1)) && (u_seq.u_list.tail[s] != shadow_slot[s][j])) begin
          list_tail[s] = 1'b0;
        end
        if ((count == COUNT_W'(j + 2)) && (u_seq.u_list.tail_before[s] != shadow_slot[s][j])) begin
          list_tail[s] = 1'b0;
        end
      end

      // List every read once, on its own stream, and not yet granted to its end
      list_apart[s] = 1'b1;
      for (int unsigned j = 0; j < SLOTS; j++) begin
        logic [SLOT_W-1:0] slot;
        slot = shadow_slot[s][j];
        if (COUNT_W'(j) < count) begin
          if (!u_seq.u_release_props.live[slot] ||
              (u_seq.u_release_props.slot_stream[slot] != STREAM_W'(s)) ||
              (u_seq.u_release_props.last_granted[slot] &&
               !((j == 0) && u_seq.u_list.pop_q_leave[s]))) begin
            list_apart[s] = 1'b0;
          end
          if (u_seq.u_list.append && (u_seq.u_list.append_slot == slot)) begin
            list_apart[s] = 1'b0;
          end
          for (int unsigned other = 0; other < j; other++) begin
            if (shadow_slot[s][other] == slot) begin
              list_apart[s] = 1'b0;
            end
          end
        end
      end
    end

    // Place the tracked reads in their stream's list
    first_found = find_read(u_seq.u_release_props.track_first, u_seq.u_release_props.track_stream);
    second_found = find_read(u_seq.u_release_props.track_second,
                             u_seq.u_release_props.track_stream);
    queue_placed = (32'(u_seq.u_release_props.queued) ==
        32'(u_seq.grant_valid) + 32'(u_seq.spare_valid)) &&
        (!u_seq.spare_valid || u_seq.grant_valid) &&
        (!u_seq.u_release_props.queue_following ||
         ((u_seq.u_release_props.queue_ahead == 2'd0) ? (u_seq.grant_valid &&
          (u_seq.grant == u_seq.u_release_props.queue_grant)) :
          ((u_seq.u_release_props.queue_ahead == 2'd1) && u_seq.spare_valid &&
           (u_seq.spare == u_seq.u_release_props.queue_grant))));
    track_first_kept = (u_seq.u_release_props.first_open == first_found.open) &&
        (!first_found.open || (u_seq.u_release_props.first_left == first_found.beats));
    track_second_kept = !u_seq.u_release_props.second_open ||
        (second_found.open && (u_seq.u_release_props.second_left == second_found.beats));
    track_order_kept = !(u_seq.u_release_props.first_open && u_seq.u_release_props.second_open) ||
        (first_found.place < second_found.place);
  end

  always_comb begin
    if (rst_n) begin
      release_list_counted : assert (list_counted == '1);
      release_list_window : assert (list_window == '1);
      release_list_fetch : assert (list_fetch == '1);
      release_list_links : assert (list_links == '1);
      release_list_tail : assert (list_tail == '1);
      release_list_apart : assert (list_apart == '1);
      release_list_head : assert (list_head == '1);
      release_list_append : assert (list_append);
      release_list_pop : assert (list_pop);
      release_turn_onehot : assert (turn_onehot);
      release_track_first : assert (track_first_kept);
      release_track_second : assert (track_second_kept);
      release_track_order : assert (track_order_kept);
      release_queue_placed : assert (queue_placed);
    end
  end
`endif

endmodule
