// Release sequencer properties

module gfr_release_props
  import gfr_pkg::*;
#(
    parameter  int unsigned STREAMS    = 2,
    parameter  int unsigned SLOTS      = 8,
    parameter  int unsigned FUNCS      = 2,
    parameter  int unsigned GRANT_WAIT = 14,
    localparam int unsigned STREAM_W   = clog2_min1(STREAMS),
    localparam int unsigned SLOT_W     = clog2_min1(SLOTS),
    localparam int unsigned FUNC_W     = clog2_min1(FUNCS)
) (
    input logic clk,
    input logic rst_n,

    // Neighbour ports of the sequencer
    input gfr_stream_cfg_t [     STREAMS-1:0]               stream_cfg,
    input logic            [       FUNCS-1:0]               func_quiesce,
    input logic                                             issue_valid,
    input gfr_issue_t                                       issue,
    input logic                                             early_valid,
    input gfr_early_t                                       early,
    input logic            [             1:0]               done_valid,
    input gfr_done_t       [             1:0]               done,
    input logic                                             credit_valid,
    input logic            [     TDEST_W-1:0]               credit_stream,
    input logic            [CREDIT_RET_W-1:0]               credit_count,
    input logic            [     STREAMS-1:0][CREDIT_W-1:0] stream_credits,
    input logic                                             grant_valid,
    input logic                                             grant_ready,
    input gfr_grant_t                                       grant,
    input logic                                             eg_done_valid,
    input gfr_eg_done_t                                     eg_done,
    input logic                                             func_free_valid,
    input logic            [  MAX_FUNC_W-1:0]               func_free_func,

    // Stream heads and grants as they are pushed to the output queue
    input logic       [STREAMS-1:0]             head_valid,
    input logic       [STREAMS-1:0][SLOT_W-1:0] head_slot,
    input logic       [STREAMS-1:0]             kill,
    input logic                                 grant_fire,
    input gfr_grant_t                           grant_new
);

  // Symbolic stream and slots, chosen freely and held
  logic [STREAM_W-1:0] track_stream;
  logic [  SLOT_W-1:0] track_first;
  logic [  SLOT_W-1:0] track_second;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    track_stream <= track_stream;
    track_first  <= track_first;
    track_second <= track_second;
  end
`else
  initial begin
    track_stream = STREAM_W'($urandom_range(STREAMS - 1));
    track_first  = SLOT_W'($urandom_range(SLOTS - 1));
    track_second = SLOT_W'(track_first + SLOT_W'($urandom_range(SLOTS - 1, 1)));
  end
`endif

  // Decode the events of this cycle
  logic append;
  logic [SLOT_W-1:0] issue_slot;
  logic [1:0][SLOT_W-1:0] done_slot;
  logic [SLOT_W-1:0] early_slot;
  logic [SLOT_W-1:0] eg_done_slot;

  assign append = issue_valid && !issue.reissue;
  assign issue_slot = issue.slot[SLOT_W-1:0];
  assign done_slot[0] = done[0].slot[SLOT_W-1:0];
  assign done_slot[1] = done[1].slot[SLOT_W-1:0];
  assign early_slot = early.slot[SLOT_W-1:0];
  assign eg_done_slot = eg_done.slot[SLOT_W-1:0];

  // Track the life of every slot as its neighbours see it
  logic [SLOTS-1:0]               live;
  logic [SLOTS-1:0]               slot_done;
  logic [SLOTS-1:0]               last_granted;
  logic [SLOTS-1:0][STREAM_W-1:0] slot_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live         <= '0;
      slot_done    <= '0;
      last_granted <= '0;
      slot_stream  <= '0;
    end else begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (kill[slot_stream[k]]) begin
          live[k] <= 1'b0;
        end
      end
      if (eg_done_valid) begin
        live[eg_done_slot] <= 1'b0;
      end
      if (grant_fire && !grant_new.close && grant_new.read_last) begin
        last_granted[grant_new.slot[SLOT_W-1:0]] <= 1'b1;
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          slot_done[done_slot[lane]] <= 1'b1;
        end
      end
      if (append) begin
        live[issue_slot]         <= 1'b1;
        slot_done[issue_slot]    <= 1'b0;
        last_granted[issue_slot] <= 1'b0;
        slot_stream[issue_slot]  <= issue.stream[STREAM_W-1:0];
      end
    end
  end

  // Mark a stream whose last append completes no output beat
  logic [STREAMS-1:0] zero_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_last <= '0;
    end else begin
      zero_last <= zero_last & ~kill;
      if (append) begin
        zero_last[issue.stream[STREAM_W-1:0]] <= issue.out_beats == '0;
      end
    end
  end

  // Register credit returns, as the sequencer does
  logic                return_valid;
  logic [STREAM_W-1:0] return_stream;
  logic [CREDIT_W-1:0] return_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid  <= 1'b0;
      return_stream <= '0;
      return_count  <= '0;
    end else begin
      return_valid  <= credit_valid;
      return_stream <= credit_stream[STREAM_W-1:0];
      return_count  <= CREDIT_W'(credit_count);
    end
  end

  // Neighbour protocol
  logic issue_ok;
  logic done_ok;
  logic zero_ok;
  logic early_ok;
  logic eg_done_ok;
  logic credit_ok;
  logic reset_ok;

  always_comb begin
    logic [CREDIT_W:0] credit_total;
    issue_ok = !append || ((32'(issue.slot) < SLOTS) && (32'(issue.stream) < STREAMS) &&
        !live[issue_slot] && !kill[issue.stream[STREAM_W-1:0]]);
    done_ok = !(&done_valid) || (done[0].slot != done[1].slot);
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (done_valid[lane] && !((32'(done[lane].slot) < SLOTS) && live[done_slot[lane]] &&
          !slot_done[done_slot[lane]] && !(append && (issue_slot == done_slot[lane])))) begin
        done_ok = 1'b0;
      end
    end
    zero_ok = !append || (issue.out_beats != '0) ||
        (issue.desc_first && !issue.desc_last && !zero_last[issue.stream[STREAM_W-1:0]]);
    early_ok = !early_valid || ((32'(early.slot) < SLOTS) && live[early_slot]);
    eg_done_ok = !eg_done_valid || ((32'(eg_done.slot) < SLOTS) && live[eg_done_slot] &&
        last_granted[eg_done_slot]);
    credit_total = (CREDIT_W + 1)'(stream_credits[credit_stream[STREAM_W-1:0]]) +
        (CREDIT_W + 1)'(credit_count) +
        ((return_valid && (return_stream == credit_stream[STREAM_W-1:0])) ?
         (CREDIT_W + 1)'(return_count) : '0);
    credit_ok = !credit_valid || (credit_total < (CREDIT_W + 1)'(1 << CREDIT_W));
    reset_ok = !func_free_valid || ((32'(func_free_func) < FUNCS) &&
        func_quiesce[func_free_func[FUNC_W-1:0]]);
  end

  // Follow the first tracked read from its append to its last grant, and the second one
  // appended behind it on the same stream
  logic                   first_open;
  logic                   second_open;
  logic [OUT_BEATS_W-1:0] first_left;
  logic [OUT_BEATS_W-1:0] second_left;
  logic                   pushed;
  logic                   pushed_first;
  logic                   pushed_second;
  logic                   beats_once;
  logic                   read_order;

  assign pushed = grant_fire && !grant_new.close &&
      (grant_new.stream[STREAM_W-1:0] == track_stream);
  assign pushed_first = pushed && (grant_new.slot[SLOT_W-1:0] == track_first);
  assign pushed_second = pushed && (grant_new.slot[SLOT_W-1:0] == track_second);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_open  <= 1'b0;
      second_open <= 1'b0;
      first_left  <= '0;
      second_left <= '0;
    end else begin
      if (pushed_first) begin
        first_left <= first_left - grant_new.beats;
        if (grant_new.read_last) begin
          first_open <= 1'b0;
        end
      end
      if (pushed_second) begin
        second_left <= second_left - grant_new.beats;
        if (grant_new.read_last) begin
          second_open <= 1'b0;
        end
      end
      if (kill[track_stream]) begin
        first_open  <= 1'b0;
        second_open <= 1'b0;
      end
      if (append && (issue.stream[STREAM_W-1:0] == track_stream)) begin
        if (issue_slot == track_first) begin
          first_open  <= 1'b1;
          first_left  <= issue.out_beats;
          second_open <= 1'b0;
        end else if ((issue_slot == track_second) && first_open) begin
          second_open <= 1'b1;
          second_left <= issue.out_beats;
        end
      end
    end
  end

  // Grant only open reads, never past their beats, and end each with its last beat. The
  // second read waits until the first has left.
  always_comb begin
    beats_once = 1'b1;
    if (pushed_first) begin
      beats_once = first_open && (grant_new.beats <= first_left) &&
          (grant_new.read_last == (grant_new.beats == first_left));
    end
    if (pushed_second && second_open) begin
      beats_once = beats_once && (grant_new.beats <= second_left) &&
          (grant_new.read_last == (grant_new.beats == second_left));
    end
    read_order = !(pushed_second && second_open && first_open);
  end

  // Follow one grant through the two-entry output queue, with the grants queued ahead of it. The
  // proof picks freely, and simulation follows every grant in turn.
  logic             queue_pick;
  logic       [1:0] queued;
  logic             queue_pop;
  logic             queue_following;
  logic       [1:0] queue_ahead;
  gfr_grant_t       queue_grant;
  logic             queue_kept;

`ifndef FORMAL
  assign queue_pick = 1'b1;
`endif

  assign queue_pop = grant_valid && grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued          <= '0;
      queue_following <= 1'b0;
      queue_ahead     <= '0;
      queue_grant     <= '0;
    end else begin
      queued <= queued + 2'(grant_fire) - 2'(queue_pop);
      if (queue_following && queue_pop) begin
        if (queue_ahead == '0) begin
          queue_following <= 1'b0;
        end else begin
          queue_ahead <= queue_ahead - 2'd1;
        end
      end
      if (!queue_following && grant_fire && queue_pick) begin
        queue_following <= 1'b1;
        queue_ahead     <= queued - 2'(queue_pop);
        queue_grant     <= grant_new;
      end
    end
  end

  assign queue_kept = !(queue_following && queue_pop && (queue_ahead == '0)) ||
      (grant == queue_grant);

  // Count the cycles that a done head with credit, on a live function, waits at an egress that
  // takes grants. The head counts as done from the dones seen on the ports, not from the
  // sequencer's own marks, so a done lost on either lane holds its head past the bound. It counts
  // from one cycle after the done, when the sequencer's mark would appear.
  logic [  SLOTS-1:0]      slot_done_late;
  logic [STREAMS-1:0][5:0] waited;
  logic                    grant_in_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_late <= '0;
    end else begin
      slot_done_late <= slot_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        logic waiting;
        waiting = head_valid[s] && slot_done_late[head_slot[s]] && (stream_credits[s] != '0) &&
            !func_quiesce[stream_cfg[s].func[FUNC_W-1:0]] && grant_ready;
        if (!waiting || (grant_valid && (grant.stream[STREAM_W-1:0] == STREAM_W'(s)))) begin
          waited[s] <= '0;
        end else if (waited[s] != '1) begin
          waited[s] <= waited[s] + 6'd1;
        end
      end
    end
  end

  always_comb begin
    grant_in_time = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (32'(waited[s]) >= GRANT_WAIT) begin
        grant_in_time = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Proof form, the neighbour protocol is an assumption of the unit proof
`ifdef GFR_RELEASE_UNIT
  always_comb begin
    if (rst_n) begin
      release_issue_free : assume (issue_ok);
      release_zero_first : assume (zero_ok);
      release_done_live : assume (done_ok);
      release_early_live : assume (early_ok);
      release_eg_done_last : assume (eg_done_ok);
      release_credit_room : assume (credit_ok);
      release_reset_quiesced : assume (reset_ok);
      release_tracked_apart : assume (track_first != track_second);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p5_release_issue_free : assert (issue_ok);
      p5_release_zero_first : assert (zero_ok);
      p5_release_done_live : assert (done_ok);
      p5_release_early_live : assert (early_ok);
      p5_release_eg_done_last : assert (eg_done_ok);
      p5_release_credit_room : assert (credit_ok);
      p5_release_reset_quiesced : assert (reset_ok);
    end
  end
`endif

  // The unit proof checks grant order and the grant bound in separate jobs
  always_comb begin
    if (rst_n) begin
`ifndef GFR_RELEASE_WAIT
      p1_read_beats_once : assert (beats_once);
      p1_read_order : assert (read_order);
      p1_grant_queue_order : assert (queue_kept);
`endif
`ifndef GFR_RELEASE_ORDER
      p5_head_grant_bound : assert (grant_in_time);
`endif
    end
  end
`else
  // Simulation form, which also checks the neighbour protocol that the unit proof assumes
  p5_release_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_ok)
  else $error("read appended on a slot that is still in a release list");

  p5_release_zero_first :
  assert property (@(posedge clk) disable iff (!rst_n) zero_ok)
  else
    $error(
        "zero-beat read on stream %0d that is not a first read ahead of one with beats",
        issue.stream
    );

  p5_release_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) done_ok)
  else $error("done for a slot that is not listed or is already done, or two for one slot");

  p5_release_early_live :
  assert property (@(posedge clk) disable iff (!rst_n) early_ok)
  else $error("early notice for a slot that is not listed");

  p5_release_eg_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) eg_done_ok)
  else $error("egress finished a read before its last grant");

  p5_release_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok)
  else $error("credit return overflows the stream credit count");

  p5_release_reset_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) reset_ok)
  else $error("function reset while the function is not quiesced");

  p1_read_beats_once :
  assert property (@(posedge clk) disable iff (!rst_n) beats_once)
  else
    $error(
        "grant of slot %0d on stream %0d outside its remaining beats",
        grant_new.slot,
        grant_new.stream
    );

  p1_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_order)
  else $error("read of stream %0d granted before the read ahead of it", track_stream);

  p1_grant_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_kept)
  else $error("grant left the output queue out of push order or changed");

  p5_head_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n) grant_in_time)
  else $error("done head with credit waited %0d cycles for a grant", GRANT_WAIT);
`endif

endmodule
