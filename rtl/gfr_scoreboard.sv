// Combining scoreboard

module gfr_scoreboard
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_done,
    input  logic              issue_valid,
    input  gfr_issue_t        issue,
    input  logic        [1:0] rpt_valid,
    input  gfr_sb_rpt_t [1:0] rpt,
    output logic        [1:0] done_valid,
    output gfr_done_t   [1:0] done,

    // Function reset free step
    input logic                  func_free_valid,
    input logic [MAX_FUNC_W-1:0] func_free_func
);

  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned FLUSH_GROUP = (SLOTS < 16) ? SLOTS : 16;
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);
  localparam int unsigned LANES = 2;

  // Progress of one read
  typedef struct packed {
    logic [READ_LEN_W-1:0] remaining;
    logic                  poisoned;
  } progress_t;

  // Sources of a report's progress that the RAM read did not see
  typedef struct packed {
    logic [LANES-1:0] write;
    logic [LANES-1:0] past;
    logic             ram;
  } forward_t;

  // Widen a local slot index to a message field
  function automatic logic [MAX_SLOT_W-1:0] to_slot(input logic [SLOT_W-1:0] value);
    to_slot = '0;
    to_slot[SLOT_W-1:0] = value;
  endfunction

  // Per-slot state
  logic        [     SLOTS-1:0]                 slot_fresh;
  logic        [     SLOTS-1:0]                 fresh_next;

  // Function of each slot
  logic        [     SLOTS-1:0][    FUNC_W-1:0] slot_func;
  logic        [     SLOTS-1:0]                 func_freed;

  // Issue, registered
  logic                                         iss_new;
  logic                                         iss_take;
  logic                                         iss_flush;
  logic        [    SLOT_W-1:0]                 iss_slot;
  logic        [    FUNC_W-1:0]                 iss_func;
  logic        [READ_LEN_W-1:0]                 iss_length;
  logic                                         iss_freed;

  // Input stage
  logic        [     LANES-1:0][    SLOT_W-1:0] rpt_slot;
  forward_t    [     LANES-1:0]                 rpt_forward;

  // Score stage
  logic        [     LANES-1:0]                 sc_valid;
  gfr_sb_rpt_t [     LANES-1:0]                 sc_rpt;
  logic        [     LANES-1:0][    SLOT_W-1:0] sc_slot;
  forward_t    [     LANES-1:0]                 sc_forward;
  logic        [     LANES-1:0][READ_LEN_W-1:0] length_rdata;
  progress_t   [     LANES-1:0]                 progress_rdata;
  progress_t   [     LANES-1:0]                 prior;
  logic        [     LANES-1:0]                 sc_fresh;
  logic        [     LANES-1:0][READ_LEN_W-1:0] left_fresh;
  logic        [     LANES-1:0][READ_LEN_W-1:0] left_prior;
  logic        [     LANES-1:0]                 last_bytes;
  logic        [     LANES-1:0][READ_LEN_W-1:0] received;
  logic        [     LANES-1:0]                 base_poisoned;
  progress_t   [     LANES-1:0]                 upd;
  logic        [     LANES-1:0]                 upd_valid;
  logic        [     LANES-1:0]                 sc_restart;
  logic        [     LANES-1:0]                 sc_done;
  gfr_done_t   [     LANES-1:0]                 sc_done_msg;

  // Progress writes and forwarding, one of each per lane
  logic        [     LANES-1:0]                 write_valid;
  logic        [     LANES-1:0][    SLOT_W-1:0] write_slot;
  progress_t   [     LANES-1:0]                 write_progress;
  progress_t   [     LANES-1:0]                 past_progress;

  // Flush reads
  logic        [     SLOTS-1:0]                 flush_pending;
  logic                                         flush_pick_valid;
  logic        [    SLOT_W-1:0]                 flush_pick;
  logic                                         flush_pop;
  logic        [     LANES-1:0]                 flush_lane;
  gfr_done_t                                    flush_msg;

  // Done lanes
  logic        [     LANES-1:0]                 done_q_valid;
  gfr_done_t   [     LANES-1:0]                 done_q;

  // Fields this unit does not read
  logic                                         unused_fields;

  assign unused_fields = ^{
    issue.has_tag,
    issue.tag,
    issue.slot,
    issue.stream,
    issue.func,
    func_free_func,
    issue.addr_lo,
    issue.host_beats,
    issue.out_beats,
    issue.nblocks,
    issue.place,
    issue.desc_off,
    issue.desc_first,
    issue.desc_last,
    issue.irq_on_done,
    issue.user,
    issue.pi,
    issue.timeout_us,
    issue.row,
    rpt[0].slot,
    rpt[0].func,
    rpt[0].err_off,
    rpt[1].slot,
    rpt[1].func,
    rpt[1].err_off,
    sc_rpt[0].slot,
    sc_rpt[0].func,
    sc_rpt[0].err_off,
    sc_rpt[1].slot,
    sc_rpt[1].func,
    sc_rpt[1].err_off
  };

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------------------------

  // Register the issue
  // Every use of the broadcast here is one cycle after it, from these registers, because the
  // broadcast reaches every unit and cannot also drive the per-slot decodes in its own cycle. A
  // reissue keeps the slot's length and is restarted by its reset report. A flush read, with or
  // without a tag, is done at once, and a dead reissue (reissue and flush) of a function in reset
  // is ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_new    <= 1'b0;
      iss_take   <= 1'b0;
      iss_flush  <= 1'b0;
      iss_slot   <= '0;
      iss_func   <= '0;
      iss_length <= '0;
    end else begin
      iss_new    <= issue_valid && !issue.reissue;
      iss_take   <= issue_valid && !issue.flush && !issue.reissue;
      iss_flush  <= issue_valid && issue.flush && !issue.reissue;
      iss_slot   <= issue.slot[SLOT_W-1:0];
      iss_func   <= issue.func[FUNC_W-1:0];
      iss_length <= issue.length;
    end
  end

  // Find the in-flight updates that each report's RAM read misses: the score stage's, which
  // reach the write registers next, and the write registers', which the RAM takes at this edge.
  // The two lanes of one cycle name different slots, so at most one lane of each hits.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      rpt_slot[i] = rpt[i].slot[SLOT_W-1:0];
      for (int k = 0; k < LANES; k++) begin
        rpt_forward[i].write[k] = upd_valid[k] && (rpt_slot[i] == sc_slot[k]);
        rpt_forward[i].past[k]  = write_valid[k] && (rpt_slot[i] == write_slot[k]);
      end
      if (|rpt_forward[i].write) begin
        rpt_forward[i].past = '0;
      end
      rpt_forward[i].ram = !(|rpt_forward[i].write) && !(|rpt_forward[i].past);
    end
  end

  // Read length, written only at issue, one copy per lane
  for (genvar i = 0; i < LANES; i++) begin : g_length
    gfr_ram_1r1w #(
        .WIDTH(READ_LEN_W),
        .DEPTH(SLOTS)
    ) u_length_ram (
        .clk  (clk),
        .we   (iss_take),
        .waddr(iss_slot),
        .wdata(iss_length),
        .re   (rpt_valid[i]),
        .raddr(rpt_slot[i]),
        .rdata(length_rdata[i])
    );
  end

  // Remaining bytes and poison, written only by reports
  gfr_ram_2r2w #(
      .WIDTH($bits(progress_t)),
      .DEPTH(SLOTS)
  ) u_progress_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_slot),
      .wdata(write_progress),
      .re   (rpt_valid),
      .raddr(rpt_slot),
      .rdata(progress_rdata)
  );

  // Register the reports for the score stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid   <= '0;
      sc_rpt     <= '0;
      sc_slot    <= '0;
      sc_forward <= '0;
    end else begin
      sc_valid <= rpt_valid;
      for (int i = 0; i < LANES; i++) begin
        if (rpt_valid[i]) begin
          sc_rpt[i]     <= rpt[i];
          sc_slot[i]    <= rpt_slot[i];
          sc_forward[i] <= rpt_forward[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Score stage
  // ---------------------------------------------------------------------------------------------

  // The RAM read data is used here without a register. The register-file macros answer in about
  // 0.22 ns, and a register here would cost a cycle of the completion-to-done latency. The fresh
  // bit takes longer to look up than the RAM answers, so both results are worked out and the bit
  // picks one at the end.

  // Forward updates that the RAM read did not see
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      prior[i] = sc_forward[i].ram ? progress_rdata[i] : '0;
      for (int k = 0; k < LANES; k++) begin
        if (sc_forward[i].write[k]) begin
          prior[i] = prior[i] | write_progress[k];
        end
        if (sc_forward[i].past[k]) begin
          prior[i] = prior[i] | past_progress[k];
        end
      end
    end
  end

  // Count from the read length while the slot is fresh, else from the prior progress
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sc_fresh[i] = slot_fresh[sc_slot[i]];
      left_fresh[i] = length_rdata[i] - sc_rpt[i].bytes;
      left_prior[i] = prior[i].remaining - sc_rpt[i].bytes;
      last_bytes[i]    = sc_fresh[i] ? (length_rdata[i] == sc_rpt[i].bytes) :
                                       (prior[i].remaining == sc_rpt[i].bytes);
      received[i] = sc_fresh[i] ? '0 : (length_rdata[i] - prior[i].remaining);
      base_poisoned[i] = !sc_fresh[i] && prior[i].poisoned;
    end
  end

  // Apply the reports
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      upd_valid[i]            = 1'b0;
      upd[i].remaining        = sc_fresh[i] ? left_fresh[i] : left_prior[i];
      upd[i].poisoned         = base_poisoned[i] | sc_rpt[i].poisoned;
      sc_restart[i]           = 1'b0;
      sc_done[i]              = 1'b0;
      sc_done_msg[i]          = '0;
      sc_done_msg[i].slot     = to_slot(sc_slot[i]);
      sc_done_msg[i].err      = ERR_NONE;
      sc_done_msg[i].poisoned = upd[i].poisoned;
      if (sc_valid[i]) begin
        case (sc_rpt[i].kind)
          RPT_BYTES: begin
            upd_valid[i] = 1'b1;
            sc_done[i]   = last_bytes[i];
          end
          RPT_END: begin
            sc_done[i]              = 1'b1;
            sc_done_msg[i].err      = sc_rpt[i].err;
            sc_done_msg[i].err_off  = received[i];
            sc_done_msg[i].poisoned = base_poisoned[i];
          end
          RPT_RESET: begin
            sc_restart[i] = 1'b1;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Register each lane's progress write and the one before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid    <= '0;
      write_slot     <= '0;
      write_progress <= '0;
      past_progress  <= '0;
    end else begin
      write_valid <= upd_valid;
      for (int i = 0; i < LANES; i++) begin
        if (upd_valid[i]) begin
          write_slot[i]     <= sc_slot[i];
          write_progress[i] <= upd[i];
        end
      end
      past_progress <= write_progress;
    end
  end

  // Mark fresh slots. An issue and a report never meet on one slot, because a slot is issued
  // again only after its done and its first report comes at least two cycles after its issue. The
  // two lanes of one cycle name different slots, so their order does not matter here. The fresh
  // bit hides every older update, in the forwarding registers or the RAM, from the reports after
  // a reset.
  always_comb begin
    fresh_next = slot_fresh;
    for (int i = 0; i < LANES; i++) begin
      if (upd_valid[i]) begin
        fresh_next[sc_slot[i]] = 1'b0;
      end
      if (sc_restart[i]) begin
        fresh_next[sc_slot[i]] = 1'b1;
      end
    end
    if (iss_take) begin
      fresh_next[iss_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fresh <= '0;
    end else begin
      slot_fresh <= fresh_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Done
  // ---------------------------------------------------------------------------------------------

  // Record the function of each slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_func <= '0;
    end else if (iss_new) begin
      slot_func[iss_slot] <= iss_func;
    end
  end

  // Find the slots of a function at its free step, with the issue still on its way
  assign iss_freed = func_free_valid && (iss_func == func_free_func[FUNC_W-1:0]);

  always_comb begin
    for (int unsigned t = 0; t < SLOTS; t++) begin
      if (iss_new && (iss_slot == SLOT_W'(t))) begin
        func_freed[t] = iss_freed;
      end else begin
        func_freed[t] = func_free_valid && (slot_func[t] == func_free_func[FUNC_W-1:0]);
      end
    end
  end

  // Keep one pending bit per slot for flush reads, so the wait for a done lane without a scored
  // done can never overflow, however many streams are halted. The free step drops the pending
  // dones of its function, because the slot can be issued again to another function before a late
  // done would leave. A flush read still in the issue register is dropped by the same step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= '0;
    end else begin
      for (int unsigned t = 0; t < SLOTS; t++) begin
        if ((flush_pop && (flush_pick == SLOT_W'(t))) || func_freed[t]) begin
          flush_pending[t] <= 1'b0;
        end
      end
      if (iss_flush && !iss_freed) begin
        flush_pending[iss_slot] <= 1'b1;
      end
    end
  end

  gfr_pick_tree #(
      .N    (SLOTS),
      .GROUP(FLUSH_GROUP)
  ) u_flush_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (flush_pending),
      .take (flush_pop),
      .valid(flush_pick_valid),
      .index(flush_pick)
  );

  // Send a flush done on lane 0 unless a scored done holds it, else on lane 1. Every flush done
  // is held in the cycle of a free step, which keeps the pick of a dropped slot from leaving.
  assign flush_pop = flush_pick_valid && !(&sc_done) && !func_free_valid;
  assign flush_lane[0] = flush_pop && !sc_done[0];
  assign flush_lane[1] = flush_pop && sc_done[0];

  always_comb begin
    flush_msg          = '0;
    flush_msg.slot     = to_slot(flush_pick);
    flush_msg.err      = ERR_ABORT;
    flush_msg.err_off  = '0;
    flush_msg.poisoned = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q_valid <= '0;
      done_q       <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        done_q_valid[i] <= sc_done[i] || flush_lane[i];
        done_q[i]       <= sc_done[i] ? sc_done_msg[i] : flush_msg;
      end
    end
  end

  assign done_valid = done_q_valid;
  assign done = done_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [SLOTS-1:0] slot_open;
  logic [SLOTS-1:0] slot_flush;
  logic [SLOTS-1:0][MAX_FUNC_W-1:0] slot_owner;
  logic [LANES-1:0][READ_LEN_W-1:0] base_remaining;

  // Track which slots wait for their done. The free step of a function reset closes the slots
  // of its function without a done, so no report or done of that function may follow it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open  <= '0;
      slot_flush <= '0;
      slot_owner <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        if (done_q_valid[i]) begin
          slot_open[done_q[i].slot[SLOT_W-1:0]] <= 1'b0;
        end
      end
      if (func_free_valid) begin
        for (int unsigned t = 0; t < SLOTS; t++) begin
          if (slot_owner[t] == func_free_func) begin
            slot_open[t] <= 1'b0;
          end
        end
      end
      if (issue_valid && !issue.reissue) begin
        slot_open[issue.slot[SLOT_W-1:0]]  <= 1'b1;
        slot_flush[issue.slot[SLOT_W-1:0]] <= issue.flush;
        slot_owner[issue.slot[SLOT_W-1:0]] <= issue.func;
      end
    end
  end

  // Remaining bytes before each report
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      base_remaining[i] = sc_fresh[i] ? length_rdata[i] : prior[i].remaining;
    end
  end

  // The free step never meets an issue of its own function
  a_free_not_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_free_valid && issue_valid && !issue.reissue) |-> (issue.func != func_free_func))
  else $error("gfr_scoreboard: function %0d issued at its free step", func_free_func);

  // Lane 1 is younger and carries a report only beside one on lane 0
  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_valid[1] |-> rpt_valid[0])
  else $error("gfr_scoreboard: report on lane 1 without one on lane 0");

  // The two lanes of one cycle never name one slot. A fence names none.
  a_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&rpt_valid && (rpt[0].kind != RPT_FENCE) && (rpt[1].kind != RPT_FENCE)) |->
      (rpt_slot[0] != rpt_slot[1]))
  else $error("gfr_scoreboard: both report lanes name slot %0d", rpt[0].slot);

  // The score stage keeps the lanes apart, which the progress RAM's two writes rely on
  a_score_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&sc_valid && (sc_rpt[0].kind != RPT_FENCE) && (sc_rpt[1].kind != RPT_FENCE)) |->
      (sc_slot[0] != sc_slot[1]))
  else $error("gfr_scoreboard: both score lanes act on slot %0d", sc_slot[0]);

  // The two dones of one cycle never name one slot
  a_dones_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&done_q_valid) |-> (done_q[0].slot != done_q[1].slot))
  else $error("gfr_scoreboard: both done lanes name slot %0d", done_q[0].slot);

  // A flush done takes lane 1 only while a scored done holds lane 0
  a_flush_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_q_valid[1] && slot_flush[done_q[1].slot[SLOT_W-1:0]]) |->
      (done_q_valid[0] && !slot_flush[done_q[0].slot[SLOT_W-1:0]]))
  else $error("gfr_scoreboard: flush done of slot %0d on lane 1 with lane 0 free", done_q[1].slot);

  // A slot is issued again only after its flush done has left
  a_flush_before_reissue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid && !issue.reissue) |-> !flush_pending[issue.slot[SLOT_W-1:0]])
  else $error("gfr_scoreboard: slot %0d issued with a flush done pending", issue.slot);

  for (genvar i = 0; i < LANES; i++) begin : g_lane_checks
    // A report never names a slot in its issue cycle or the next, while the issue is still in
    // the registers above. Every report comes from the buffer writer after the completion checker
    // has taken a completion or an expiry, abort or reset event for the read's tag, and the
    // checker learns of the tag from the same broadcast. The checker's two stages and the
    // writer's path (four cycles at least) keep the first report several cycles clear of this
    // rule.
    a_report_after_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rpt_valid[i] && (rpt[i].kind != RPT_FENCE)) |->
        !(issue_valid && !issue.reissue && (issue.slot[SLOT_W-1:0] == rpt_slot[i])) &&
        !(iss_new && (iss_slot == rpt_slot[i])))
    else
      $error(
          "gfr_scoreboard: lane %0d report for slot %0d within a cycle of its issue", i, rpt[i].slot
      );

    a_report_open_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rpt_valid[i] && (rpt[i].kind != RPT_FENCE)) |-> slot_open[rpt_slot[i]])
    else $error("gfr_scoreboard: lane %0d report for slot %0d that is not waiting", i, rpt[i].slot);

    // Reports beside a done of the same slot, on either lane or in the score stage, come after it
    a_report_after_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rpt_valid[i] && (rpt[i].kind != RPT_FENCE)) |->
        !(done_q_valid[0] && (done_q[0].slot[SLOT_W-1:0] == rpt_slot[i])) &&
        !(done_q_valid[1] && (done_q[1].slot[SLOT_W-1:0] == rpt_slot[i])) &&
        !(sc_done[0] && (sc_slot[0] == rpt_slot[i])) &&
        !(sc_done[1] && (sc_slot[1] == rpt_slot[i])))
    else $error("gfr_scoreboard: lane %0d report for slot %0d after its done", i, rpt[i].slot);

    // A flush read expects no bytes, so no report ever names it
    a_report_not_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rpt_valid[i] && (rpt[i].kind != RPT_FENCE)) |-> !slot_flush[rpt_slot[i]])
    else $error("gfr_scoreboard: lane %0d report for flush read in slot %0d", i, rpt[i].slot);

    // A slot is done once, while it waits, and never again from the other lane
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        sc_done[i] |-> (slot_open[sc_slot[i]] &&
        !(done_q_valid[0] && (done_q[0].slot[SLOT_W-1:0] == sc_slot[i])) &&
        !(done_q_valid[1] && (done_q[1].slot[SLOT_W-1:0] == sc_slot[i]))))
    else $error("gfr_scoreboard: slot %0d done twice, lane %0d", sc_slot[i], i);

    a_done_open_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_q_valid[i] |-> slot_open[done_q[i].slot[SLOT_W-1:0]])
    else $error("gfr_scoreboard: second done for slot %0d, lane %0d", done_q[i].slot, i);

    a_bytes_within_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sc_valid[i] && (sc_rpt[i].kind == RPT_BYTES)) |->
        ((sc_rpt[i].bytes != '0) && (sc_rpt[i].bytes <= base_remaining[i])))
    else
      $error(
          "gfr_scoreboard: lane %0d report of %0d bytes for slot %0d with %0d left",
          i,
          sc_rpt[i].bytes,
          sc_slot[i],
          base_remaining[i]
      );

    // At most one in-flight update of a slot is forwarded, the youngest
    a_forward_one :
    assert property (@(posedge clk) disable iff (!rst_n) sc_valid[i] |-> $onehot(sc_forward[i]))
    else $error("gfr_scoreboard: lane %0d forwards from %b", i, sc_forward[i]);

    // Flush dones carry the abort code from offset 0
    a_flush_done_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        (done_q_valid[i] && slot_flush[done_q[i].slot[SLOT_W-1:0]]) |->
        ((done_q[i].err == ERR_ABORT) && (done_q[i].err_off == '0)))
    else
      $error(
          "gfr_scoreboard: flush read in slot %0d done with code %0d, lane %0d",
          done_q[i].slot,
          done_q[i].err,
          i
      );
  end
`endif

endmodule
