// Completion checker event path

module gfr_check_events
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams,
    localparam int unsigned TAG_W = clog2_min1(CFG.tags),
    localparam int unsigned SLOT_W = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams)
) (
    input logic clk,
    input logic rst_n,
    input logic ready,

    // Live settings
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,

    // Event ports
    input  logic                             issue_valid,
    input  gfr_issue_t                       issue,
    input  logic                             tag_release_valid,
    input  logic         [MAX_TAG_IDX_W-1:0] tag_release_tag,
    input  logic                             tmo_valid,
    output logic                             tmo_ready,
    input  gfr_tmo_evt_t                     tmo,
    input  logic                             reset_evt_valid,
    input  logic         [   MAX_FUNC_W-1:0] reset_evt_func,

    // Tag table read port and updates
    output logic [ TAG_W-1:0] ev_tag,
    input  logic              ev_active,
    input  logic              ev_quarantined,
    input  logic              ev_received,
    input  logic              ev_doomed,
    output logic              ev_quarantine,
    output logic              ev_free,
    output logic              doom_valid,
    output logic [FUNC_W-1:0] doom_func,
    output logic              rel_valid,
    output logic [ TAG_W-1:0] rel_tag,
    output logic              iss_valid,
    output logic [ TAG_W-1:0] iss_tag,
    output logic [FUNC_W-1:0] iss_func,

    // Completion checked in the same cycle
    input logic             cpl_valid,
    input logic [TAG_W-1:0] cpl_tag,
    input logic             cpl_received,
    input logic             cpl_quar_end,

    // Output ports the completion path takes in this cycle
    input logic cw_busy,
    input logic arm_busy,
    input logic quar_end_busy,

    // Deferred outcome leaving in this cycle
    output logic                 send_reset,
    output logic                 send_fence,
    output logic                 send_quarantine,
    output logic                 send_abort,
    output logic                 send_quar_end,
    output logic [    TAG_W-1:0] send_tag,
    output logic [   SLOT_W-1:0] send_slot,
    output logic [   FUNC_W-1:0] send_func,
    output logic [ STREAM_W-1:0] send_stream,
    output logic [TIMEOUT_W-1:0] send_timeout_us,

    // Counted events
    output gfr_evt_t              ev_evt,
    output logic     [FUNC_W-1:0] ev_evt_func
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned DEFER_DEPTH = 8;
  localparam int unsigned DEFER_COUNT_W = $clog2(DEFER_DEPTH + 1);

  typedef enum logic [1:0] {
    EVENT_EXPIRE   = 2'd0,
    EVENT_QUAR_END = 2'd1,
    EVENT_RESET    = 2'd2
  } event_kind_e;

  typedef enum logic [2:0] {
    DEFER_REISSUE    = 3'd0,
    DEFER_ABORT      = 3'd1,
    DEFER_QUARANTINE = 3'd2,
    DEFER_QUAR_END   = 3'd3,
    DEFER_FENCE      = 3'd4
  } defer_kind_e;

  // Issue-time fields read by timer events
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [FUNC_W-1:0]   func;
    logic [STREAM_W-1:0] stream;
    logic                reissued;
  } event_ctx_t;

  // Event outcome waiting for its output ports
  typedef struct packed {
    defer_kind_e          kind;
    logic [TAG_W-1:0]     tag;
    logic [SLOT_W-1:0]    slot;
    logic [FUNC_W-1:0]    func;
    logic [STREAM_W-1:0]  stream;
    logic [TIMEOUT_W-1:0] timeout_us;
  } defer_t;

  // Input stage
  logic        [        FUNCS-1:0] reset_pending;
  logic        [        FUNCS-1:0] reset_pick;
  logic        [       FUNC_W-1:0] reset_pick_func;
  logic                            defer_room;
  logic                            reset_take;
  logic                            tmo_fire;
  logic                            issue_take;

  // Event stage
  logic                            ev_valid;
  event_kind_e                     ev_kind;
  event_ctx_t                      ev_ctx;
  logic                            same_tag;
  logic                            seen_quarantined;
  logic                            seen_received;
  logic                            defer_push;
  defer_t                          defer_in;

  // Defer queue
  defer_t                          defer_head;
  logic                            defer_empty;
  logic                            defer_full;
  logic        [DEFER_COUNT_W-1:0] defer_count;
  logic                            head_wants_cw;
  logic                            head_wants_arm;
  logic                            defer_pop;

  // Fields this unit does not read
  logic                            unused_fields;

  assign unused_fields = ^{
    issue.addr_lo,
    issue.length,
    issue.host_beats,
    issue.out_beats,
    issue.nblocks,
    issue.desc_off,
    issue.desc_first,
    issue.desc_last,
    issue.irq_on_done,
    issue.user,
    issue.timeout_us,
    issue.row,
    issue.tag,
    issue.slot,
    issue.stream,
    issue.func,
    tag_release_tag,
    tmo.tag,
    reset_evt_func,
    defer_full
  };

  // ---------------------------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------------------------

  // Pick the lowest function reset waiting
  always_comb begin
    reset_pick      = '0;
    reset_pick_func = '0;
    for (int unsigned f = FUNCS; f > 0; f--) begin
      if (reset_pending[f-1]) begin
        reset_pick      = '0;
        reset_pick[f-1] = 1'b1;
        reset_pick_func = FUNC_W'(f - 1);
      end
    end
  end

  // Take a timer event or a function reset only while the defer queue has room for it and for
  // the event already in the event stage. A reset goes first and holds tmo_ready low for that
  // cycle, because its port has no ready.
  assign defer_room = (DEFER_COUNT_W + 1)'(defer_count) + (DEFER_COUNT_W + 1)'(ev_valid) <
                      (DEFER_COUNT_W + 1)'(DEFER_DEPTH);
  assign reset_take = (reset_pending != '0) && defer_room;
  assign tmo_ready = ready && (reset_pending == '0) && defer_room;
  assign tmo_fire = tmo_valid && tmo_ready;
  assign issue_take = issue_valid && !issue.flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_pending <= '0;
    end else begin
      reset_pending <= (reset_pending & ~(reset_take ? reset_pick : '0)) |
                       (reset_evt_valid ? FUNCS'(1) << reset_evt_func[FUNC_W-1:0] : '0);
    end
  end

  // Issue-time fields for timer events
  gfr_ram_1r1w #(
      .WIDTH($bits(event_ctx_t)),
      .DEPTH(TAGS)
  ) u_event_ctx_ram (
      .clk(clk),
      .we(issue_take),
      .waddr(issue.tag[TAG_W-1:0]),
      .wdata({
        issue.slot[SLOT_W-1:0], issue.func[FUNC_W-1:0], issue.stream[STREAM_W-1:0], issue.reissue
      }),
      .re(tmo_fire),
      .raddr(tmo.tag[TAG_W-1:0]),
      .rdata(ev_ctx)
  );

  // Register the events for the event stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid  <= 1'b0;
      ev_kind   <= EVENT_EXPIRE;
      ev_tag    <= '0;
      doom_func <= '0;
      iss_valid <= 1'b0;
      iss_tag   <= '0;
      iss_func  <= '0;
      rel_valid <= 1'b0;
      rel_tag   <= '0;
    end else begin
      ev_valid  <= reset_take || tmo_fire;
      iss_valid <= issue_take;
      rel_valid <= tag_release_valid;
      if (reset_take) begin
        ev_kind   <= EVENT_RESET;
        doom_func <= reset_pick_func;
      end else if (tmo_fire) begin
        ev_kind <= (tmo.kind == TMO_QUAR_END) ? EVENT_QUAR_END : EVENT_EXPIRE;
        ev_tag  <= tmo.tag[TAG_W-1:0];
      end
      if (issue_take) begin
        iss_tag  <= issue.tag[TAG_W-1:0];
        iss_func <= issue.func[FUNC_W-1:0];
      end
      if (tag_release_valid) begin
        rel_tag <= tag_release_tag[TAG_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------------------------

  // A completion and an event that reach this stage together are applied completion first, so
  // an expiry sees the bytes of a completion accepted in the same cycle. Within the events the
  // order is timer event or function reset, tag release, issue.
  assign same_tag         = cpl_valid && (cpl_tag == ev_tag);
  assign seen_quarantined = ev_quarantined && !(same_tag && cpl_quar_end);
  assign seen_received    = same_tag ? cpl_received : ev_received;

  // Decide the event
  always_comb begin
    ev_quarantine       = 1'b0;
    ev_free             = 1'b0;
    doom_valid          = 1'b0;
    defer_push          = 1'b0;
    defer_in            = '0;
    defer_in.tag        = ev_tag;
    defer_in.slot       = ev_ctx.slot;
    defer_in.func       = ev_ctx.func;
    defer_in.stream     = ev_ctx.stream;
    defer_in.timeout_us = func_cfg[ev_ctx.func].timeout_us;
    ev_evt              = '0;
    if (ev_valid) begin
      case (ev_kind)
        EVENT_EXPIRE: begin
          if (ev_active && !seen_received) begin
            ev_quarantine = 1'b1;
            defer_push    = 1'b1;
            if (ev_doomed) begin
              defer_in.kind = DEFER_QUARANTINE;
            end else if ((stream_cfg[ev_ctx.stream].policy == POLICY_REISSUE) &&
                         !ev_ctx.reissued) begin
              defer_in.kind       = DEFER_REISSUE;
              ev_evt.read_timeout = 1'b1;
            end else begin
              defer_in.kind       = DEFER_ABORT;
              ev_evt.read_timeout = 1'b1;
              ev_evt.stream_abort = 1'b1;
            end
          end
        end
        EVENT_QUAR_END: begin
          if (seen_quarantined) begin
            ev_free       = 1'b1;
            defer_push    = 1'b1;
            defer_in.kind = DEFER_QUAR_END;
          end
        end
        default: begin
          doom_valid    = 1'b1;
          defer_push    = 1'b1;
          defer_in.kind = DEFER_FENCE;
          defer_in.func = doom_func;
        end
      endcase
    end
  end

  assign ev_evt_func = ev_ctx.func;

  // ---------------------------------------------------------------------------------------------
  // Defer queue
  // ---------------------------------------------------------------------------------------------

  gfr_fifo #(
      .T    (defer_t),
      .DEPTH(DEFER_DEPTH)
  ) u_defer_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (defer_push),
      .din  (defer_in),
      .pop  (defer_pop),
      .dout (defer_head),
      .empty(defer_empty),
      .full (defer_full),
      .count(defer_count)
  );

  // Send the head when the completion path leaves its ports free
  assign head_wants_cw = (defer_head.kind == DEFER_REISSUE) || (defer_head.kind == DEFER_FENCE);
  assign head_wants_arm = (defer_head.kind == DEFER_REISSUE) ||
                          (defer_head.kind == DEFER_ABORT) ||
                          (defer_head.kind == DEFER_QUARANTINE);
  assign defer_pop = !defer_empty && !(head_wants_cw && cw_busy) &&
                     !(head_wants_arm && arm_busy) &&
                     !((defer_head.kind == DEFER_QUAR_END) && quar_end_busy);

  assign send_reset = defer_pop && (defer_head.kind == DEFER_REISSUE);
  assign send_fence = defer_pop && (defer_head.kind == DEFER_FENCE);
  assign send_quarantine = defer_pop && head_wants_arm;
  assign send_abort = defer_pop && (defer_head.kind == DEFER_ABORT);
  assign send_quar_end = defer_pop && (defer_head.kind == DEFER_QUAR_END);
  assign send_tag = defer_head.tag;
  assign send_slot = defer_head.slot;
  assign send_func = defer_head.func;
  assign send_stream = defer_head.stream;
  assign send_timeout_us = defer_head.timeout_us;

`ifndef SYNTHESIS
  a_tmo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tmo_valid && !tmo_ready) |=> (tmo_valid && $stable(
      tmo
  )))
  else $error("gfr_check_events: timer event changed while waiting");

  a_tmo_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmo_valid |-> ((tmo.kind == TMO_EXPIRE) || (tmo.kind == TMO_QUAR_END)))
  else $error("gfr_check_events: unknown timer event kind");

  a_tmo_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) tmo_valid |-> (int'(tmo.tag) < TAGS))
  else $error("gfr_check_events: timer event tag out of range");

  a_reset_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_evt_valid |-> !reset_pending[reset_evt_func[FUNC_W-1:0]])
  else $error("gfr_check_events: second reset of function %0d before the first", reset_evt_func);

  a_defer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) defer_push |-> !defer_full)
  else $error("gfr_check_events: defer queue overflow");
`endif

endmodule
