// Combining scoreboard

module gfr_scoreboard
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        init_done,
    input  logic        issue_valid,
    input  gfr_issue_t  issue,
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

  // Progress of one read
  typedef struct packed {
    logic [READ_LEN_W-1:0] remaining;
    logic                  poisoned;
  } progress_t;

  // Widen a local slot index to a message field
  function automatic logic [MAX_SLOT_W-1:0] to_slot(input logic [SLOT_W-1:0] value);
    to_slot = '0;
    to_slot[SLOT_W-1:0] = value;
  endfunction

  // Report lanes, lane 1 younger, and done lanes
  logic        rpt0_valid;
  gfr_sb_rpt_t rpt0;
  logic        rpt1_valid;
  gfr_sb_rpt_t rpt1;
  logic        done0_valid;
  gfr_done_t   done0;

  assign rpt0_valid = rpt_valid[0];
  assign rpt0 = rpt[0];
  assign rpt1_valid = rpt_valid[1];
  assign rpt1 = rpt[1];
  assign done_valid = {1'b0, done0_valid};
  assign done = {gfr_done_t'('0), done0};

  // Per-slot state
  logic        [     SLOTS-1:0]             slot_fresh;
  logic        [     SLOTS-1:0]             fresh_next;

  // Function of each slot
  logic        [     SLOTS-1:0][FUNC_W-1:0] slot_func;
  logic        [     SLOTS-1:0]             func_freed;

  // Issue, registered
  logic                                     iss_new;
  logic                                     iss_take;
  logic                                     iss_flush;
  logic        [    SLOT_W-1:0]             iss_slot;
  logic        [    FUNC_W-1:0]             iss_func;
  logic        [READ_LEN_W-1:0]             iss_length;
  logic                                     iss_freed;

  // Input stage
  logic        [    SLOT_W-1:0]             rpt_slot;

  // Score stage
  logic                                     sc_valid;
  gfr_sb_rpt_t                              sc_rpt;
  logic        [    SLOT_W-1:0]             sc_slot;
  logic                                     sc_fwd_write;
  logic                                     sc_fwd_past;
  logic        [READ_LEN_W-1:0]             length_rdata;
  progress_t                                progress_rdata;
  progress_t                                prior;
  progress_t                                base;
  progress_t                                upd;
  logic                                     upd_valid;
  logic                                     sc_restart;
  logic                                     sc_done;
  gfr_done_t                                sc_done_msg;
  logic                                     sce_restart;
  logic        [    SLOT_W-1:0]             sce_slot;

  // Progress write and forwarding
  logic                                     write_valid;
  logic        [    SLOT_W-1:0]             write_slot;
  progress_t                                write_progress;
  logic                                     past_valid;
  progress_t                                past_progress;

  // Flush reads
  logic        [     SLOTS-1:0]             flush_pending;
  logic                                     flush_pick_valid;
  logic        [    SLOT_W-1:0]             flush_pick;
  logic                                     flush_pop;

  // Fields this unit does not read
  logic                                     unused_fields;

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
    rpt0.slot,
    rpt0.func,
    rpt1.slot,
    rpt1.func,
    rpt1.bytes,
    rpt1.poisoned,
    rpt1.err,
    rpt1.err_off,
    sc_rpt.slot,
    sc_rpt.func,
    sc_rpt.err_off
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

  assign rpt_slot = rpt0.slot[SLOT_W-1:0];

  // Read length, written only at issue
  gfr_ram_1r1w #(
      .WIDTH(READ_LEN_W),
      .DEPTH(SLOTS)
  ) u_length_ram (
      .clk  (clk),
      .we   (iss_take),
      .waddr(iss_slot),
      .wdata(iss_length),
      .re   (rpt0_valid),
      .raddr(rpt_slot),
      .rdata(length_rdata)
  );

  // Remaining bytes and poison, written only by reports
  gfr_ram_1r1w #(
      .WIDTH($bits(progress_t)),
      .DEPTH(SLOTS)
  ) u_progress_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_slot),
      .wdata(write_progress),
      .re   (rpt0_valid),
      .raddr(rpt_slot),
      .rdata(progress_rdata)
  );

  // Register the report for the score stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid     <= 1'b0;
      sc_rpt       <= '0;
      sc_slot      <= '0;
      sc_fwd_write <= 1'b0;
      sc_fwd_past  <= 1'b0;
    end else begin
      sc_valid <= rpt0_valid;
      if (rpt0_valid) begin
        sc_rpt       <= rpt0;
        sc_slot      <= rpt_slot;
        sc_fwd_write <= (rpt_slot == sc_slot);
        sc_fwd_past  <= (rpt_slot == write_slot);
      end
    end
  end

  // Register the event lane beside it. A fence changes no slot, and a reset needs no RAM read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sce_restart <= 1'b0;
      sce_slot    <= '0;
    end else begin
      sce_restart <= rpt1_valid && (rpt1.kind == RPT_RESET);
      if (rpt1_valid) begin
        sce_slot <= rpt1.slot[SLOT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Score stage
  // ---------------------------------------------------------------------------------------------

  // The RAM read data is used here without a register. The register-file macros answer in about
  // 0.22 ns, and a register here would cost a cycle of the completion-to-done latency.

  // Forward updates that the RAM read did not see
  always_comb begin
    if (sc_fwd_write && write_valid) begin
      prior = write_progress;
    end else if (sc_fwd_past && past_valid) begin
      prior = past_progress;
    end else begin
      prior = progress_rdata;
    end
  end

  // Start from the read length while the slot is fresh
  always_comb begin
    base = prior;
    if (slot_fresh[sc_slot]) begin
      base.remaining = length_rdata;
      base.poisoned  = 1'b0;
    end
  end

  // Apply the report
  always_comb begin
    upd_valid            = 1'b0;
    upd.remaining        = base.remaining - sc_rpt.bytes;
    upd.poisoned         = base.poisoned | sc_rpt.poisoned;
    sc_restart           = 1'b0;
    sc_done              = 1'b0;
    sc_done_msg          = '0;
    sc_done_msg.slot     = to_slot(sc_slot);
    sc_done_msg.err      = ERR_NONE;
    sc_done_msg.poisoned = upd.poisoned;
    if (sc_valid) begin
      case (sc_rpt.kind)
        RPT_BYTES: begin
          upd_valid = 1'b1;
          sc_done   = (base.remaining == sc_rpt.bytes);
        end
        RPT_END: begin
          sc_done              = 1'b1;
          sc_done_msg.err      = sc_rpt.err;
          sc_done_msg.err_off  = length_rdata - base.remaining;
          sc_done_msg.poisoned = base.poisoned;
        end
        RPT_RESET: begin
          sc_restart = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // Register the progress write and the one before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid    <= 1'b0;
      write_slot     <= '0;
      write_progress <= '0;
      past_valid     <= 1'b0;
      past_progress  <= '0;
    end else begin
      write_valid <= upd_valid;
      if (upd_valid) begin
        write_slot     <= sc_slot;
        write_progress <= upd;
      end
      past_valid    <= write_valid;
      past_progress <= write_progress;
    end
  end

  // Mark fresh slots. An issue and a report never meet on one slot, because a slot is issued
  // again only after its done and its first report comes at least two cycles after its issue. The
  // event lane's reset is younger than the report beside it, so it is applied last and the slot
  // stays fresh over that report's update. The fresh bit then hides every older update, in the
  // forwarding registers or the RAM, from the reports after the reset.
  always_comb begin
    fresh_next = slot_fresh;
    if (upd_valid) begin
      fresh_next[sc_slot] = 1'b0;
    end
    if (sc_restart) begin
      fresh_next[sc_slot] = 1'b1;
    end
    if (sce_restart) begin
      fresh_next[sce_slot] = 1'b1;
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

  // Keep one pending bit per slot for flush reads, so the wait for a cycle without a scored done
  // can never overflow, however many streams are halted. The free step drops the pending dones
  // of its function, because the slot can be issued again to another function before a late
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

  // Hold every flush done in the cycle of a free step, which keeps the pick of a dropped slot
  // from leaving
  assign flush_pop = flush_pick_valid && !sc_done && !func_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done0_valid <= 1'b0;
      done0       <= '0;
    end else begin
      done0_valid <= sc_done || flush_pop;
      if (sc_done) begin
        done0 <= sc_done_msg;
      end else begin
        done0.slot     <= to_slot(flush_pick);
        done0.err      <= ERR_ABORT;
        done0.err_off  <= '0;
        done0.poisoned <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------


`ifndef SYNTHESIS
  logic [SLOTS-1:0] slot_open;
  logic [SLOTS-1:0] slot_flush;
  logic [SLOTS-1:0][MAX_FUNC_W-1:0] slot_owner;

  // Track which slots wait for their done. The free step of a function reset closes the slots
  // of its function without a done, so no report or done of that function may follow it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open  <= '0;
      slot_flush <= '0;
      slot_owner <= '0;
    end else begin
      if (done0_valid) begin
        slot_open[done0.slot[SLOT_W-1:0]] <= 1'b0;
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

  // The free step never meets an issue of its own function
  a_free_not_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_free_valid && issue_valid && !issue.reissue) |-> (issue.func != func_free_func))
  else $error("gfr_scoreboard: function %0d issued at its free step", func_free_func);

  // A report never names a slot in its issue cycle or the next, while the issue is still in the
  // registers above. Every report comes from the buffer writer after the completion checker has
  // taken a completion or an expiry, abort or reset event for the read's tag, and the checker
  // learns of the tag from the same broadcast. The checker's two stages and the writer's path
  // (four cycles at least) keep the first report several cycles clear of this rule.
  a_report_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt0_valid && (rpt0.kind != RPT_FENCE)) |->
      !(issue_valid && !issue.reissue && (issue.slot[SLOT_W-1:0] == rpt_slot)) &&
      !(iss_new && (iss_slot == rpt_slot)))
  else $error("gfr_scoreboard: report for slot %0d within a cycle of its issue", rpt0.slot);

  a_reset_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt1_valid && (rpt1.kind == RPT_RESET)) |->
      !(issue_valid && !issue.reissue && (issue.slot == rpt1.slot)) &&
      !(iss_new && (iss_slot == rpt1.slot[SLOT_W-1:0])))
  else $error("gfr_scoreboard: reset for slot %0d within a cycle of its issue", rpt1.slot);

  a_report_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt0_valid && (rpt0.kind != RPT_FENCE)) |-> slot_open[rpt_slot])
  else $error("gfr_scoreboard: report for slot %0d that is not waiting", rpt0.slot);

  // Reports beside a done of the same slot, in the score stage, come after it
  a_report_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt0_valid && (rpt0.kind != RPT_FENCE)) |->
      !(done0_valid && (done0.slot[SLOT_W-1:0] == rpt_slot)) &&
      !(sc_valid && sc_done && (sc_slot == rpt_slot)))
  else $error("gfr_scoreboard: report for slot %0d after its done0", rpt0.slot);

  // A flush read expects no bytes, so no report ever names it
  a_report_not_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt0_valid && (rpt0.kind != RPT_FENCE)) |-> !slot_flush[rpt_slot])
  else $error("gfr_scoreboard: report for flush read in slot %0d", rpt0.slot);

  // A slot is issued again only after its flush done has left
  a_flush_before_reissue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid && !issue.reissue) |-> !flush_pending[issue.slot[SLOT_W-1:0]])
  else $error("gfr_scoreboard: slot %0d issued with a flush done0 pending", issue.slot);

  a_event_lane_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt1_valid |-> ((rpt1.kind == RPT_RESET) || (rpt1.kind == RPT_FENCE)))
  else $error("gfr_scoreboard: event lane report of kind %0d", rpt1.kind);

  a_event_lane_behind :
  assert property (@(posedge clk) disable iff (!rst_n) rpt1_valid |-> rpt0_valid)
  else $error("gfr_scoreboard: event lane report without a report before it");

  a_reset_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt1_valid && (rpt1.kind == RPT_RESET)) |-> slot_open[rpt1.slot[SLOT_W-1:0]])
  else $error("gfr_scoreboard: reset for slot %0d that is not waiting", rpt1.slot);

  // A read that the report beside a reset finishes is never reset, since the checker drops an
  // expiry once the tag has all its bytes
  a_reset_not_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sc_done && sce_restart) |-> (sce_slot != sc_slot))
  else $error("gfr_scoreboard: slot %0d reset in the cycle it is done0", sc_slot);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_done |-> (slot_open[sc_slot] && !(done0_valid && (done0.slot[SLOT_W-1:0] == sc_slot))))
  else $error("gfr_scoreboard: slot %0d done0 twice", sc_slot);

  a_done_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      done0_valid |-> slot_open[done0.slot[SLOT_W-1:0]])
  else $error("gfr_scoreboard: second done0 for slot %0d", done0.slot);

  a_bytes_within_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sc_valid && (sc_rpt.kind == RPT_BYTES)) |->
      ((sc_rpt.bytes != '0) && (sc_rpt.bytes <= base.remaining)))
  else
    $error(
        "gfr_scoreboard: report of %0d bytes for slot %0d with %0d left",
        sc_rpt.bytes,
        sc_slot,
        base.remaining
    );

  // Flush dones carry the abort code from offset 0
  a_flush_done_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done0_valid && slot_flush[done0.slot[SLOT_W-1:0]]) |->
      ((done0.err == ERR_ABORT) && (done0.err_off == '0)))
  else $error("gfr_scoreboard: flush read in slot %0d done0 with code %0d", done0.slot, done0.err);
`endif

endmodule
