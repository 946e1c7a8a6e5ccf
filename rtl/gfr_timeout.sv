// Timer wheel

module gfr_timeout
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Settings
    input logic [         15:0] tick_cycles,
    input logic [TIMEOUT_W-1:0] quar_time_us,

    // Hold at issue, arm at acceptance, only the tag and flush flag of an issue are used
    input logic                     issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input gfr_issue_t               issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     accept_valid,
    input logic [MAX_TAG_IDX_W-1:0] accept_tag,
    input logic [    TIMEOUT_W-1:0] accept_timeout,
    input logic                     arm_valid,
    input gfr_arm_t                 arm,

    // Expiry
    output logic         tmo_valid,
    input  logic         tmo_ready,
    output gfr_tmo_evt_t tmo
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned TAG_W = clog2_min1(TAGS);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic quarantine;
    logic [TAG_W-1:0] tag;
  } event_t;

  // Time base
  logic [15:0] prescale;
  logic tick;
  logic [TICK_W-1:0] now;

  // Requests as they arrive
  logic issue_arm;
  logic [TAG_W-1:0] issue_idx;
  logic quar_arm;
  logic disarm;
  logic [TAG_W-1:0] arm_idx;
  logic [TIMEOUT_W-1:0] quar_timeout;
  logic accept_arm;
  logic [TAG_W-1:0] accept_idx;
  logic [TIMEOUT_W-1:0] accept_quar_timeout;

  // Requests applied a cycle later
  logic write_issue;
  logic [TAG_W-1:0] write_issue_idx;
  logic write_accept;
  logic [TAG_W-1:0] write_accept_idx;
  logic [TIMEOUT_W-1:0] write_accept_span;
  logic write_accept_as_quar;
  logic write_accept_was_quar;
  logic accept_was_quar;
  logic write_quar;
  logic write_disarm;
  logic write_arm;
  logic [TAG_W-1:0] write_arm_idx;
  logic [TIMEOUT_W-1:0] write_quar_timeout;
  logic [TICK_W-1:0] write_now;
  logic [TICK_W-1:0] accept_deadline;
  logic [TICK_W-1:0] quar_deadline;

  // Entry state
  logic [TAGS-1:0] armed;
  logic [TAGS-1:0] quarantine;
  logic [TAGS-1:0] armed_d;
  logic [TAGS-1:0] quarantine_d;
  logic [TAGS-1:0] held;
  logic [TAGS-1:0] held_d;
  logic [TAGS-1:0] quar_in_active;
  logic [TAGS-1:0] quar_in_active_d;

  // Hand pipeline
  logic [TAG_W-1:0] hand;
  logic hand_read;
  logic check_valid;
  logic [TAG_W-1:0] check_tag;
  logic check_written;
  logic check_armed;
  logic check_quar;
  logic check_held;
  logic check_moved;
  logic [TICK_W-1:0] active_rdata;
  logic [TICK_W-1:0] quar_rdata;
  logic [TICK_W-1:0] check_deadline;
  logic [TICK_W-1:0] check_late;
  logic hand_hit;
  logic check_hit;
  logic check_expired;

  // Event queue
  event_t [OUT_DEPTH-1:0] out_event;
  logic [OUT_DEPTH-1:0] out_stale;
  logic [OUT_COUNT_W-1:0] out_count;
  event_t [OUT_DEPTH:0] out_event_ext;
  logic [OUT_DEPTH:0] out_stale_ext;
  event_t [OUT_DEPTH-1:0] out_event_d;
  logic [OUT_DEPTH-1:0] out_stale_d;
  logic [OUT_COUNT_W-1:0] out_count_d;
  logic out_pop;
  logic [OUT_COUNT_W-1:0] out_keep;

  // Count down the cycles of each microsecond. A new setting takes effect at the next tick.
  assign tick = prescale == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale <= '0;
      now      <= '0;
    end else if (tick) begin
      prescale <= (tick_cycles > 16'd1) ? tick_cycles - 16'd1 : '0;
      now      <= now + TICK_W'(1);
    end else begin
      prescale <= prescale - 16'd1;
    end
  end

  // Decode requests
  assign issue_arm    = issue_valid && !issue.flush;
  assign issue_idx    = issue.tag[TAG_W-1:0];
  assign quar_arm     = arm_valid && (arm.kind == ARM_QUARANTINE);
  assign disarm       = arm_valid && (arm.kind == ARM_DISARM);
  assign arm_idx      = arm.tag[TAG_W-1:0];
  assign quar_timeout = (arm.timeout_us > quar_time_us) ? arm.timeout_us : quar_time_us;
  assign accept_arm = accept_valid;
  assign accept_idx = accept_tag[TAG_W-1:0];
  assign accept_quar_timeout = (accept_timeout > quar_time_us) ? accept_timeout : quar_time_us;

  // Look up whether an accepted tag is quarantined a cycle ahead of its write, to keep the
  // tag-wide select off the deadline add. An issue or a quarantine written in this cycle is not
  // yet in the bits, so it is taken from the write.
  assign accept_was_quar = (quarantine[accept_idx] &&
      !(write_issue && (write_issue_idx == accept_idx))) ||
      (write_quar && (write_arm_idx == accept_idx));

  // Register requests with the time they arrived, so the deadline add starts from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_issue          <= 1'b0;
      write_issue_idx      <= '0;
      write_accept         <= 1'b0;
      write_accept_idx     <= '0;
      write_accept_span    <= '0;
      write_accept_was_quar <= 1'b0;
      write_quar          <= 1'b0;
      write_disarm        <= 1'b0;
      write_arm_idx       <= '0;
      write_quar_timeout  <= '0;
      write_now           <= '0;
    end else begin
      write_issue          <= issue_arm;
      write_issue_idx      <= issue_idx;
      write_accept         <= accept_arm;
      write_accept_idx     <= accept_idx;
      write_accept_span    <= accept_was_quar ? accept_quar_timeout : accept_timeout;
      write_accept_was_quar <= accept_was_quar;
      write_quar          <= quar_arm;
      write_disarm        <= disarm;
      write_arm_idx       <= arm_idx;
      write_quar_timeout  <= quar_timeout;
      write_now           <= now;
    end
  end

  assign write_arm = write_quar || write_disarm;

  // Stamp an accepted read's deadline
  // A tag quarantined while its request waited in the skid gets its quarantine deadline here,
  // counted from the acceptance, and the bit quar_in_active says it sits in the active RAM. A
  // quarantine written in the same cycle goes to its own RAM, so only the bit depends on it.
  assign write_accept_as_quar = write_accept_was_quar &&
      !(write_quar && (write_arm_idx == write_accept_idx));
  assign accept_deadline = write_now + TICK_W'(write_accept_span) + TICK_W'(1);
  assign quar_deadline = write_now + TICK_W'(write_quar_timeout) + TICK_W'(1);

  // Deadlines, one RAM per writer
  gfr_ram_1r1w #(
      .WIDTH(TICK_W),
      .DEPTH(TAGS)
  ) u_active_deadline (
      .clk  (clk),
      .we   (write_accept),
      .waddr(write_accept_idx),
      .wdata(accept_deadline),
      .re   (hand_read),
      .raddr(hand),
      .rdata(active_rdata)
  );

  gfr_ram_1r1w #(
      .WIDTH(TICK_W),
      .DEPTH(TAGS)
  ) u_quar_deadline (
      .clk  (clk),
      .we   (write_quar),
      .waddr(write_arm_idx),
      .wdata(quar_deadline),
      .re   (hand_read),
      .raddr(hand),
      .rdata(quar_rdata)
  );

  // Advance the hand while the event queue has room for every read in flight
  assign hand_read = init_done &&
      ((out_count + OUT_COUNT_W'(check_valid)) <= OUT_COUNT_W'(OUT_DEPTH - 1));

  // Read the entry, squashed by any request to it until the RAM holds the new deadline
  assign hand_hit = (issue_arm && (issue_idx == hand)) || (arm_valid && (arm_idx == hand)) ||
      (accept_arm && (accept_idx == hand)) || (write_issue && (write_issue_idx == hand)) ||
      (write_accept && (write_accept_idx == hand)) || (write_arm && (write_arm_idx == hand));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand          <= '0;
      check_valid   <= 1'b0;
      check_tag     <= '0;
      check_written <= 1'b0;
      check_armed   <= 1'b0;
      check_quar    <= 1'b0;
      check_held    <= 1'b0;
      check_moved   <= 1'b0;
    end else begin
      if (hand_read) begin
        hand <= hand + TAG_W'(1);
      end
      check_valid   <= hand_read;
      check_tag     <= hand;
      check_written <= hand_hit;
      check_armed   <= armed[hand];
      check_quar    <= quarantine[hand];
      check_held    <= held[hand];
      check_moved   <= quar_in_active[hand];
    end
  end

  // Compare with the time now
  assign check_deadline = (check_quar && !check_moved) ? quar_rdata : active_rdata;
  assign check_late = now - check_deadline;
  assign check_hit = (issue_arm && (issue_idx == check_tag)) ||
      (arm_valid && (arm_idx == check_tag)) || (accept_arm && (accept_idx == check_tag)) ||
      (write_issue && (write_issue_idx == check_tag)) ||
      (write_accept && (write_accept_idx == check_tag)) ||
      (write_arm && (write_arm_idx == check_tag));

  // Never expire, or end the quarantine of, a tag whose request is still in the skid
  assign check_expired  = check_valid && check_armed && !check_held && !check_late[TICK_W-1] &&
      !check_written && !check_hit;

  // Update entries, the hand's disarm first
  always_comb begin
    armed_d          = armed;
    quarantine_d     = quarantine;
    held_d           = held;
    quar_in_active_d = quar_in_active;
    if (check_expired) begin
      armed_d[check_tag] = 1'b0;
    end
    if (write_issue) begin
      armed_d[write_issue_idx]          = 1'b1;
      quarantine_d[write_issue_idx]     = 1'b0;
      held_d[write_issue_idx]           = 1'b1;
      quar_in_active_d[write_issue_idx] = 1'b0;
    end
    if (write_accept) begin
      held_d[write_accept_idx]           = 1'b0;
      quar_in_active_d[write_accept_idx] = write_accept_as_quar;
    end
    if (write_disarm) begin
      armed_d[write_arm_idx] = 1'b0;
    end
    if (write_quar) begin
      armed_d[write_arm_idx]          = 1'b1;
      quarantine_d[write_arm_idx]     = 1'b1;
      quar_in_active_d[write_arm_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed          <= '0;
      quarantine     <= '0;
      held           <= '0;
      quar_in_active <= '0;
    end else begin
      armed          <= armed_d;
      quarantine     <= quarantine_d;
      held           <= held_d;
      quar_in_active <= quar_in_active_d;
    end
  end

  // Drop the head if it went stale before it was shown
  assign out_pop = (out_count != '0) && (out_stale[0] || tmo_ready);

  // Mark queued events stale on a write to their tag. The head is withdrawn too, even while it
  // is shown, because a stale deadline that waits behind held events could otherwise act on the
  // tag's next read.
  always_comb begin
    out_event_ext = '0;
    out_stale_ext = '0;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      out_event_ext[i] = out_event[i];
      out_stale_ext[i] = out_stale[i] || (issue_arm && (issue_idx == out_event[i].tag)) ||
          (arm_valid && (arm_idx == out_event[i].tag)) ||
          (accept_arm && (accept_idx == out_event[i].tag));
    end
    out_keep = out_count - OUT_COUNT_W'(out_pop);
    for (int i = 0; i < OUT_DEPTH; i++) begin
      out_event_d[i] = out_event_ext[i+int'(out_pop)];
      out_stale_d[i] = out_stale_ext[i+int'(out_pop)];
      if (check_expired && (out_keep == OUT_COUNT_W'(i))) begin
        out_event_d[i] = '{quarantine: check_quar, tag: check_tag};
        out_stale_d[i] = 1'b0;
      end
    end
    out_count_d = out_keep + OUT_COUNT_W'(check_expired);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event <= '0;
      out_stale <= '0;
      out_count <= '0;
    end else begin
      out_event <= out_event_d;
      out_stale <= out_stale_d;
      out_count <= out_count_d;
    end
  end

  // Present the head
  assign tmo_valid = (out_count != '0) && !out_stale[0];
  assign tmo.kind  = out_event[0].quarantine ? TMO_QUAR_END : TMO_EXPIRE;
  assign tmo.tag   = MAX_TAG_IDX_W'(out_event[0].tag);

  // Entries are cleared by reset, so the table is ready at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic tmo_held;
  logic index_in_range;

  assign tmo_held = tmo_valid && !tmo_ready;
  assign index_in_range = (!issue_arm || ((32'(issue.tag) >> TAG_W) == 0)) &&
      (!arm_valid || ((32'(arm.tag) >> TAG_W) == 0)) &&
      (!accept_arm || ((32'(accept_tag) >> TAG_W) == 0));

  a_tmo_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tmo_held |=> !tmo_valid || $stable(tmo))
  else $error("gfr_timeout: expiry event changed before it was taken");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_expired |-> (out_count - OUT_COUNT_W'(out_pop)) < OUT_COUNT_W'(OUT_DEPTH))
  else $error("gfr_timeout: expiry with no room in the event queue");

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(issue_arm && arm_valid && (issue_idx == arm_idx)))
  else $error("gfr_timeout: issue and arm of tag %0d in one cycle", issue_idx);

  a_arm_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid |-> (arm.kind == ARM_DISARM) || (arm.kind == ARM_QUARANTINE))
  else $error("gfr_timeout: unknown arm kind %0d", arm.kind);

  a_expired_was_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_expired |-> armed[check_tag] && (quarantine[check_tag] == check_quar))
  else $error("gfr_timeout: expiry of an entry that changed since the hand read it");

  a_accept_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_accept |-> write_accept_was_quar == quarantine[write_accept_idx])
  else $error("gfr_timeout: quarantine of tag %0d changed between lookup and write",
              write_accept_idx);

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |-> held[write_accept_idx])
  else $error("gfr_timeout: acceptance of tag %0d that is not waiting in the skid", write_accept_idx);

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_issue |-> !held[write_issue_idx])
  else $error("gfr_timeout: issue of tag %0d whose request is still in the skid", write_issue_idx);

  a_held_not_expired :
  assert property (@(posedge clk) disable iff (!rst_n) check_expired |-> !held[check_tag])
  else $error("gfr_timeout: expiry of tag %0d whose request is still in the skid", check_tag);

  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) index_in_range)
  else $error("gfr_timeout: tag above the build's range");
`endif

endmodule
