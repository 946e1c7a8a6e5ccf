// Release stream lists

module gfr_release_list
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned SLOTS = CFG.tags,
    localparam int unsigned SLOT_W = clog2_min1(SLOTS),
    localparam int unsigned STREAM_W = clog2_min1(STREAMS),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs),
    localparam int unsigned BEATS_W = OUT_BEATS_W,
    localparam int unsigned DB_W = $clog2(CFG.data_bytes)
) (
    input logic clk,
    input logic rst_n,

    // Read life cycle
    input logic             issue_valid,
    input gfr_issue_t       issue,
    input logic             early_valid,
    input gfr_early_t       early,
    input logic       [1:0] done_valid,
    input gfr_done_t  [1:0] done,

    // Head of every stream list
    output logic [STREAMS-1:0]              head_valid,
    output logic [STREAMS-1:0][ SLOT_W-1:0] head_slot,
    output logic [STREAMS-1:0][BEATS_W-1:0] head_beats,
    output logic [STREAMS-1:0][ FUNC_W-1:0] head_func,
    output logic [STREAMS-1:0]              head_done,
    output logic [STREAMS-1:0]              head_done_seen,
    output logic [STREAMS-1:0]              head_early,
    output logic [STREAMS-1:0]              head_first,

    // Grant of the head, last when the read leaves the list. Taken late in the cycle and
    // applied in the next one.
    input logic                pop_valid,
    input logic [ STREAMS-1:0] pop_onehot,
    input logic [STREAM_W-1:0] pop_stream,
    input logic                pop_last,
    input logic [ BEATS_W-1:0] pop_left,

    // Function reset
    input logic [STREAMS-1:0] kill,

    // Release of finished reads
    input  logic           eg_done_valid,
    input  gfr_eg_done_t   eg_done,
    output logic           slot_free_valid,
    output gfr_slot_free_t slot_free,

    // Streams whose list holds a read that is not a flush read
    output logic [STREAMS-1:0] stream_reads_left
);

  // Reads of each stream kept in flops, enough to cover the link fetch at one grant a cycle
  localparam int unsigned WINDOW = 4;
  localparam int unsigned INDEX_W = 2;
  localparam int unsigned HELD_W = 3;
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned SPAN_W = READ_LEN_W + 1;
  localparam int unsigned SEEN_GROUP = 8;
  localparam int unsigned SEEN_COPIES = (STREAMS + SEEN_GROUP - 1) / SEEN_GROUP;

  // Read waiting in a stream window, beats count what is left to grant
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]  func;
    logic               flush;
    logic               done;
    logic               early;
  } entry_t;

  // Link entry, the read two places after the addressed slot in its list
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    logic [FUNC_W-1:0]  func;
    logic               flush;
  } link_t;

  localparam int unsigned LINK_W = $bits(link_t);
  localparam int unsigned ENTRY_W = $bits(entry_t);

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

  // Select a window place by a one-hot vector
  function automatic entry_t select_place(input logic [WINDOW-1:0] onehot,
                                          input entry_t [WINDOW-1:0] entries);
    logic [ENTRY_W-1:0] picked;
    picked = '0;
    for (int unsigned k = 0; k < WINDOW; k++) begin
      picked = picked | (entries[k] & {ENTRY_W{onehot[k]}});
    end
    return entry_t'(picked);
  endfunction

  // Per-stream windows
  entry_t [ STREAMS-1:0][ WINDOW-1:0] ring;
  logic   [ STREAMS-1:0][ WINDOW-1:0] filled;
  logic   [ STREAMS-1:0][INDEX_W-1:0] head_index;
  logic   [ STREAMS-1:0][ HELD_W-1:0] held;
  logic   [ STREAMS-1:0][COUNT_W-1:0] behind;
  logic   [ STREAMS-1:0][COUNT_W-1:0] normal_reads;
  logic   [ STREAMS-1:0][ SLOT_W-1:0] tail;
  logic   [ STREAMS-1:0][ SLOT_W-1:0] tail_before;
  logic   [ STREAMS-1:0]              first;

  entry_t [ STREAMS-1:0][ WINDOW-1:0] ring_next;
  logic   [ STREAMS-1:0][ WINDOW-1:0] filled_next;
  logic   [ STREAMS-1:0][INDEX_W-1:0] head_index_next;
  logic   [ STREAMS-1:0][ HELD_W-1:0] held_next;
  logic   [ STREAMS-1:0][COUNT_W-1:0] behind_next;
  logic   [ STREAMS-1:0][COUNT_W-1:0] normal_reads_next;
  logic   [ STREAMS-1:0][ SLOT_W-1:0] tail_next;
  logic   [ STREAMS-1:0][ SLOT_W-1:0] tail_before_next;
  logic   [ STREAMS-1:0]              first_next;
  logic   [ STREAMS-1:0][ HELD_W-1:0] held_more;
  logic   [ STREAMS-1:0][ HELD_W-1:0] held_less;
  logic   [ STREAMS-1:0][COUNT_W-1:0] behind_more;
  logic   [ STREAMS-1:0][COUNT_W-1:0] behind_less;
  logic   [ STREAMS-1:0][COUNT_W-1:0] normal_more;
  logic   [ STREAMS-1:0][COUNT_W-1:0] normal_less;

  // Registered dones and their matches in the windows
  logic   [         1:0]              done_seen;
  logic   [         1:0][ SLOT_W-1:0] done_slot;
  logic   [         1:0]              done_abort;
  logic   [ STREAMS-1:0][ WINDOW-1:0] window_seen;

  // Copies of the registered dones, one for each group of eight streams. A single register
  // drove the slot compares of every window place, and its fan-out put the grant over the clock.
  // Keep stops synthesis from merging the copies back into one.
  (* keep *)logic   [         1:0]              seen_copy_valid   [SEEN_COPIES];
  (* keep *)logic   [         1:0][ SLOT_W-1:0] seen_copy_slot    [SEEN_COPIES];

  // Per-slot flags
  logic   [   SLOTS-1:0]              slot_done;
  logic   [   SLOTS-1:0]              slot_early;
  logic   [   SLOTS-1:0]              slot_flush;
  logic   [   SLOTS-1:0]              slot_has_tag;
  logic   [   SLOTS-1:0]              slot_abort;

  // Appends, registered from the issue
  logic                               issue_append;
  logic                               append;
  logic                               append_has_tag;
  logic   [STREAM_W-1:0]              append_stream;
  logic   [  SLOT_W-1:0]              append_slot;
  link_t                              append_link;
  logic                               append_to_ram;
  logic                               link_we;
  logic   [  SLOT_W-1:0]              link_waddr;

  // Registered grant
  logic                               pop_q_valid;
  logic   [STREAM_W-1:0]              pop_q_stream;
  logic                               pop_q_last;
  logic   [ BEATS_W-1:0]              pop_q_left;
  logic   [ STREAMS-1:0]              pop_q_hit;
  logic   [ STREAMS-1:0]              pop_q_leave;
  logic   [ STREAMS-1:0]              pop_q_stay;
  logic   [ STREAMS-1:0][INDEX_W-1:0] head_pos;
  logic   [ STREAMS-1:0]              pop_leave;
  logic   [ STREAMS-1:0][ WINDOW-1:0] head_pick;

  // Link fetch pipeline
  logic   [ INDEX_W-1:0]              fetch_index;
  logic   [ INDEX_W-1:0]              fetch_link;
  logic                               fetch_read;
  logic   [  SLOT_W-1:0]              fetch_addr;
  logic                               fetch_wait_valid;
  logic   [STREAM_W-1:0]              fetch_wait_stream;
  logic   [ INDEX_W-1:0]              fetch_wait_index;
  logic                               fetch_ret_valid;
  logic   [STREAM_W-1:0]              fetch_ret_stream;
  logic   [ INDEX_W-1:0]              fetch_ret_index;
  link_t                              fetch_ret;
  logic   [  LINK_W-1:0]              link_rdata;
  logic                               fetch_ret_done;
  logic                               fetch_ret_early;

  // Match a slot against the registered dones of both lanes
  function automatic logic done_hit(input logic [1:0] seen, input logic [1:0][SLOT_W-1:0] slots,
                                    input logic [SLOT_W-1:0] slot);
    return (seen[0] && (slots[0] == slot)) || (seen[1] && (slots[1] == slot));
  endfunction

  // Register both done lanes, which keeps the port off the grant decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen  <= '0;
      done_slot  <= '0;
      done_abort <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        done_seen[lane]  <= done_valid[lane];
        done_slot[lane]  <= done[lane].slot[SLOT_W-1:0];
        done_abort[lane] <= done[lane].err == ERR_W'(ERR_ABORT);
      end
    end
  end

  // Load every copy from the port, as the register above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < SEEN_COPIES; c++) begin
        seen_copy_valid[c] <= '0;
        seen_copy_slot[c]  <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < SEEN_COPIES; c++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          seen_copy_valid[c][lane] <= done_valid[lane];
          seen_copy_slot[c][lane]  <= done[lane].slot[SLOT_W-1:0];
        end
      end
    end
  end

  // Match the registered dones against every window place. The window takes the match as its
  // done mark in the next cycle, and the grant takes it at once through head_done_seen. Matching
  // per place and selecting one bit by the head place keeps the two slot compares ahead of the
  // stream select of the grant, where a compare after that select missed the clock.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      for (int unsigned k = 0; k < WINDOW; k++) begin
        window_seen[s][k] =
            done_hit(seen_copy_valid[s/SEEN_GROUP], seen_copy_slot[s/SEEN_GROUP], ring[s][k].slot);
      end
      head_done_seen[s] = |(head_pick[s] & window_seen[s]);
    end
  end

  // Register appends, which keeps the request handshake off the stream counts. Reissues stay
  // out of the lists. A read issued in the cycle of its function's reset is dropped here, as the
  // reset would have dropped it from the list.
  assign issue_append = issue_valid && !issue.reissue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append         <= 1'b0;
      append_stream  <= '0;
      append_slot    <= '0;
      append_link    <= '0;
      append_has_tag <= 1'b0;
    end else begin
      append <= issue_append && !kill[issue.stream[STREAM_W-1:0]];
      append_stream <= issue.stream[STREAM_W-1:0];
      append_slot <= issue.slot[SLOT_W-1:0];
      append_link <= '{
          slot: issue.slot[SLOT_W-1:0],
          beats: issue.out_beats,
          func: issue.func[FUNC_W-1:0],
          flush: issue.flush
      };
      append_has_tag <= issue.has_tag;
    end
  end

  // Track per-slot flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done    <= '0;
      slot_early   <= '0;
      slot_flush   <= '0;
      slot_has_tag <= '0;
      slot_abort   <= '0;
    end else begin
      if (append) begin
        slot_done[append_slot]    <= 1'b0;
        slot_early[append_slot]   <= 1'b0;
        slot_flush[append_slot]   <= append_link.flush;
        slot_has_tag[append_slot] <= append_has_tag;
        slot_abort[append_slot]   <= 1'b0;
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (done_seen[lane]) begin
          slot_done[done_slot[lane]]  <= 1'b1;
          slot_abort[done_slot[lane]] <= done_abort[lane];
        end
      end
      if (early_valid) begin
        slot_early[early.slot[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // Register the grant. The grant is decided late in the cycle, and applying it to every
  // stream window in the same cycle missed the clock, so the windows take it one cycle later and
  // the head outputs show it ahead of that. A stream under reset drops its grant.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      pop_leave[s] = pop_valid && pop_onehot[s] && pop_last && !kill[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q_valid  <= 1'b0;
      pop_q_stream <= '0;
      pop_q_last   <= 1'b0;
      pop_q_left   <= '0;
      pop_q_hit    <= '0;
      pop_q_leave  <= '0;
      pop_q_stay   <= '0;
    end else begin
      pop_q_valid  <= pop_valid && |(pop_onehot & ~kill);
      pop_q_stream <= pop_stream;
      pop_q_last   <= pop_last;
      pop_q_left   <= pop_left;
      for (int unsigned s = 0; s < STREAMS; s++) begin
        pop_q_hit[s]   <= pop_valid && pop_onehot[s] && !kill[s];
        pop_q_leave[s] <= pop_leave[s];
        pop_q_stay[s]  <= pop_valid && pop_onehot[s] && !kill[s] && !pop_leave[s];
      end
    end
  end

  // Register the window place that each head shows, one-hot, with the grant of this cycle
  // applied. Selecting the ring by the registered grant missed the clock, because that register
  // drives every field of the head, so the grant only moves the place by one here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pick <= {STREAMS{WINDOW'(1)}};
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        logic [WINDOW-1:0] stay;
        stay = WINDOW'(1) << head_index_next[s];
        head_pick[s] <= pop_leave[s] ? {stay[WINDOW-2:0], stay[WINDOW-1]} : stay;
      end
    end
  end

  // Show the head of each window with the registered grant applied
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      // The flush bit of the shown entry is not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t shown;
      /* verilator lint_on UNUSEDSIGNAL */
      head_pos[s]   = pop_q_leave[s] ? head_index[s] + INDEX_W'(1) : head_index[s];
      shown         = select_place(head_pick[s], ring[s]);
      head_slot[s]  = shown.slot;
      head_beats[s] = pop_q_stay[s] ? pop_q_left : shown.beats;
      head_func[s]  = shown.func;
      head_done[s]  = shown.done;
      head_early[s] = shown.early;
      if (pop_q_leave[s]) begin
        head_valid[s] = (behind[s] != '0) || (held[s] > HELD_W'(1));
      end else begin
        head_valid[s] = held[s] != '0;
      end
      head_first[s] = pop_q_hit[s] ? pop_q_leave[s] : first[s];
    end
  end

  // Fetch when a read leaves a full window with more of its list in the RAM. The new read lands
  // in the slot of the leaving head, through the link of the read two places ahead of it, which
  // is in the window or on the fetch return of this cycle. The registered grant keeps the grant
  // decision off the RAM address, and the fourth window slot covers that cycle.
  assign fetch_index = head_index[pop_q_stream];
  assign fetch_link = fetch_index + INDEX_W'(2);
  assign fetch_read = pop_q_valid && pop_q_last && (behind[pop_q_stream] != '0) &&
      !kill[pop_q_stream];
  assign fetch_addr = filled[pop_q_stream][fetch_link] ?
      ring[pop_q_stream][fetch_link].slot : fetch_ret.slot;

  // Link a read that goes to the RAM from the read two places before it
  assign append_to_ram = append && ((behind[append_stream] != '0) ||
      (held[append_stream] == HELD_W'(WINDOW) && !pop_q_leave[append_stream]));
  assign link_we = append_to_ram && !kill[append_stream];
  assign link_waddr = tail_before[append_stream];

  gfr_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(SLOTS)
  ) u_link_ram (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(append_link),
      .re   (fetch_read),
      .raddr(fetch_addr),
      .rdata(link_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait_valid  <= 1'b0;
      fetch_wait_stream <= '0;
      fetch_wait_index  <= '0;
      fetch_ret_valid   <= 1'b0;
      fetch_ret_stream  <= '0;
      fetch_ret_index   <= '0;
      fetch_ret         <= '0;
    end else begin
      fetch_wait_valid  <= fetch_read;
      fetch_wait_stream <= pop_q_stream;
      fetch_wait_index  <= fetch_index;
      fetch_ret_valid   <= fetch_wait_valid && !kill[fetch_wait_stream];
      fetch_ret_stream  <= fetch_wait_stream;
      fetch_ret_index   <= fetch_wait_index;
      fetch_ret         <= link_t'(link_rdata);
    end
  end

  assign fetch_ret_done = slot_done[fetch_ret.slot] || done_hit(
      done_seen, done_slot, fetch_ret.slot
  );
  assign fetch_ret_early = slot_early[fetch_ret.slot] ||
      (early_valid && (early.slot[SLOT_W-1:0] == fetch_ret.slot));

  // Update stream windows
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic popped;
      logic leaving;
      logic appended;
      logic landed;
      logic to_window;
      logic to_ram;
      logic refill;
      logic normal_add;
      logic normal_drop;
      logic [INDEX_W-1:0] append_index;

      popped = pop_q_hit[s];
      leaving = pop_q_leave[s];
      appended = append && (append_stream == STREAM_W'(s));
      landed = fetch_ret_valid && (fetch_ret_stream == STREAM_W'(s));

      ring_next[s] = ring[s];
      filled_next[s] = filled[s];
      head_index_next[s] = head_index[s];
      tail_next[s] = tail[s];
      tail_before_next[s] = tail_before[s];
      first_next[s] = first[s];

      // Mark done and early reads in the window
      for (int unsigned k = 0; k < WINDOW; k++) begin
        if (window_seen[s][k]) begin
          ring_next[s][k].done = 1'b1;
        end
        if (early_valid && (early.slot[SLOT_W-1:0] == ring[s][k].slot)) begin
          ring_next[s][k].early = 1'b1;
        end
      end

      // Consume granted beats and advance past a finished head
      if (popped) begin
        ring_next[s][head_index[s]].beats = pop_q_left;
        first_next[s] = 1'b0;
      end
      if (leaving) begin
        filled_next[s][head_index[s]] = 1'b0;
        head_index_next[s] = head_index[s] + INDEX_W'(1);
        first_next[s] = 1'b1;
      end

      // Append behind the tail, into the window while the list fits
      to_window = appended && (behind[s] == '0) && ((held[s] != HELD_W'(WINDOW)) || leaving);
      to_ram = appended && !to_window;
      append_index = head_index[s] + INDEX_W'(held[s]);
      if (appended) begin
        tail_next[s] = append_slot;
        tail_before_next[s] = tail[s];
      end
      if (to_window) begin
        ring_next[s][append_index] = '{
            slot: append_link.slot,
            beats: append_link.beats,
            func: append_link.func,
            flush: append_link.flush,
            done: 1'b0,
            early: early_valid && (early.slot[SLOT_W-1:0] == append_slot)
        };
        filled_next[s][append_index] = 1'b1;
      end

      // Take a fetched read into the slot kept for it
      if (landed) begin
        ring_next[s][fetch_ret_index] = '{
            slot: fetch_ret.slot,
            beats: fetch_ret.beats,
            func: fetch_ret.func,
            flush: fetch_ret.flush,
            done: fetch_ret_done,
            early: fetch_ret_early
        };
        filled_next[s][fetch_ret_index] = 1'b1;
      end

      // Count held, waiting and normal reads
      refill = leaving && (behind[s] != '0);
      normal_add = appended && !append_link.flush;
      normal_drop = leaving && !ring[s][head_index[s]].flush;
      if (to_window && !(leaving && !refill)) begin
        held_next[s] = held_more[s];
      end else if (!to_window && leaving && !refill) begin
        held_next[s] = held_less[s];
      end else begin
        held_next[s] = held[s];
      end
      if (to_ram && !refill) begin
        behind_next[s] = behind_more[s];
      end else if (!to_ram && refill) begin
        behind_next[s] = behind_less[s];
      end else begin
        behind_next[s] = behind[s];
      end
      if (normal_add && !normal_drop) begin
        normal_reads_next[s] = normal_more[s];
      end else if (!normal_add && normal_drop) begin
        normal_reads_next[s] = normal_less[s];
      end else begin
        normal_reads_next[s] = normal_reads[s];
      end

      // Drop the list of a function under reset
      if (kill[s]) begin
        filled_next[s] = '0;
        held_next[s] = '0;
        behind_next[s] = '0;
        normal_reads_next[s] = '0;
        first_next[s] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      held_more[s]   = held[s] + HELD_W'(1);
      held_less[s]   = held[s] - HELD_W'(1);
      behind_more[s] = behind[s] + COUNT_W'(1);
      behind_less[s] = behind[s] - COUNT_W'(1);
      normal_more[s] = normal_reads[s] + COUNT_W'(1);
      normal_less[s] = normal_reads[s] - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring         <= '0;
      filled       <= '0;
      head_index   <= '0;
      held         <= '0;
      behind       <= '0;
      normal_reads <= '0;
      tail         <= '0;
      tail_before  <= '0;
      first        <= '1;
    end else begin
      ring         <= ring_next;
      filled       <= filled_next;
      head_index   <= head_index_next;
      held         <= held_next;
      behind       <= behind_next;
      normal_reads <= normal_reads_next;
      tail         <= tail_next;
      tail_before  <= tail_before_next;
      first        <= first_next;
    end
  end

  // Count the read that the registered grant takes out of the list, and the registered append
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (pop_q_leave[s] && !ring[s][head_index[s]].flush) begin
        stream_reads_left[s] = normal_reads[s] > COUNT_W'(1);
      end else begin
        stream_reads_left[s] = normal_reads[s] != '0;
      end
      if (append && !append_link.flush && (append_stream == STREAM_W'(s))) begin
        stream_reads_left[s] = 1'b1;
      end
    end
  end

  // Free the slot and tag of a released read. A read ended by an abort keeps its tag in
  // quarantine, and a flush read without a tag has none to free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      slot_free       <= '0;
    end else begin
      slot_free_valid <= eg_done_valid;
      slot_free.slot <= eg_done.slot;
      slot_free.func <= eg_done.func;
      slot_free.stream <= eg_done.stream;
      slot_free.flush <= slot_flush[eg_done.slot[SLOT_W-1:0]];
      slot_free.free_tag <= slot_has_tag[eg_done.slot[SLOT_W-1:0]] &&
          !(slot_abort[eg_done.slot[SLOT_W-1:0]] && !slot_flush[eg_done.slot[SLOT_W-1:0]]);
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
      issue.tag,
      issue.addr_lo,
      issue.host_beats,
      issue.nblocks,
      issue.place,
      issue.desc_off,
      issue.irq_on_done,
      issue.user,
      issue.pi,
      issue.timeout_us,
      issue.row,
      early.tag,
      done[0].err_off,
      done[0].poisoned,
      done[1].err_off,
      done[1].poisoned,
      eg_done.nblocks,
      eg_done.row
  };

`ifndef SYNTHESIS
  // A read leaves only from a filled head
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> head_valid[pop_stream] && filled[pop_stream][head_pos[pop_stream]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_onehot == (STREAMS'(1) << pop_stream));
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> slot_done[head_slot[pop_stream]] ||
          done_hit(
      done_seen, done_slot, head_slot[pop_stream]
  ));

  // The link of a fetch is in the window or on the fetch return
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_read && !filled[pop_q_stream][fetch_link] |->
          fetch_ret_valid && (fetch_ret_stream == pop_q_stream) && (fetch_ret_index == fetch_link));

  // A fetch lands in an empty slot of its window
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_ret_valid |-> !filled[fetch_ret_stream][fetch_ret_index]);

  for (genvar s = 0; s < STREAMS; s++) begin : g_window_checks
    // Reads sit in the RAM only behind a full window
    assert property (@(posedge clk) disable iff (!rst_n)
        behind[s] != '0 |-> held[s] == HELD_W'(WINDOW));
    assert property (@(posedge clk) disable iff (!rst_n)
        normal_reads[s] <= COUNT_W'(held[s]) + behind[s]);

    // The head of a window is always filled
    assert property (@(posedge clk) disable iff (!rst_n)
        held[s] != '0 |-> filled[s][head_index[s]]);
    assert property (@(posedge clk) disable iff (!rst_n) held[s] <= HELD_W'(WINDOW));
  end

  // The splitter counts the output beats of each read from its offset in the descriptor
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_append |-> issue.out_beats == read_out_beats(
      issue.desc_first, issue.desc_last, issue.desc_off[DB_W-1:0], issue.length
  ));

  // Counters never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      append |-> behind[append_stream] != '1 && normal_reads[append_stream] != '1);

  // A done never arrives in the cycle its slot is appended, one cycle after the issue
  assert property (@(posedge clk) disable iff (!rst_n) append |-> !done_hit(
      done_seen, done_slot, append_slot
  ));

  // Every copy of the registered dones agrees with the register
  for (genvar c = 0; c < SEEN_COPIES; c++) begin : g_seen_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        seen_copy_valid[c] == done_seen && seen_copy_slot[c] == done_slot);
  end

  // The two dones of one cycle name different slots
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid == 2'b11 |-> done[0].slot != done[1].slot);

  // The registered grant names one stream, and it applies to that stream's filled head
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_q_hit == (pop_q_valid ? (STREAMS'(1) << pop_q_stream) : '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_q_leave == (pop_q_last ? pop_q_hit : '0));
  assert property (@(posedge clk) disable iff (!rst_n) pop_q_stay == (pop_q_hit & ~pop_q_leave));
  for (genvar s = 0; s < STREAMS; s++) begin : g_pop_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_q_hit[s] |-> filled[s][head_index[s]] && (held[s] != '0));

    // A head shown past the registered grant is filled
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[s] |-> filled[s][head_pos[s]]);

    // The registered head place follows the registered grant
    assert property (@(posedge clk) disable iff (!rst_n)
        head_pick[s] == (WINDOW'(1) << head_pos[s]));
  end
`endif

endmodule
