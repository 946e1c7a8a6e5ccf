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

    // Event outcome leaving in this cycle
    output logic                 quar_end_event,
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

  typedef enum logic [1:0] {
    EVENT_EXPIRE   = 2'd0,
    EVENT_QUAR_END = 2'd1,
    EVENT_RESET    = 2'd2
  } event_kind_e;

  // Issue-time fields read by timer events
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [FUNC_W-1:0]   func;
    logic [STREAM_W-1:0] stream;
    logic                reissued;
  } event_ctx_t;

  // Input stage
  logic        [ FUNCS-1:0] reset_pending;
  logic        [ FUNCS-1:0] reset_pick;
  logic        [FUNC_W-1:0] reset_pick_func;
  logic                     reset_take;
  logic                     tmo_fire;
  logic                     issue_take;

  // Event stage
  logic                     ev_valid;
  event_kind_e              ev_kind;
  event_ctx_t               ev_ctx;
  logic                     seen_received;

  // Fields this unit does not read
  logic                     unused_fields;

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
    reset_evt_func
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

  // Take a waiting function reset ahead of a timer event. Its port has no ready, so tmo_ready is
  // held low for the cycle it takes, and for at most FUNCS cycles in a row when every function
  // resets at once. Nothing else holds a timer event back.
  assign reset_take = (reset_pending != '0);
  assign tmo_ready  = ready && !reset_take;
  assign tmo_fire   = tmo_valid && tmo_ready;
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
  // order is timer event or function reset, tag release, issue. The outcome leaves in the next
  // cycle together with the completion's own items, behind them.
  assign seen_received  = (cpl_valid && (cpl_tag == ev_tag)) ? cpl_received : ev_received;
  assign quar_end_event = ev_valid && (ev_kind == EVENT_QUAR_END);

  // Decide the event
  always_comb begin
    ev_quarantine   = 1'b0;
    ev_free         = 1'b0;
    doom_valid      = 1'b0;
    send_reset      = 1'b0;
    send_fence      = 1'b0;
    send_quarantine = 1'b0;
    send_abort      = 1'b0;
    send_quar_end   = 1'b0;
    send_tag        = ev_tag;
    send_slot       = ev_ctx.slot;
    send_func       = ev_ctx.func;
    send_stream     = ev_ctx.stream;
    send_timeout_us = func_cfg[ev_ctx.func].timeout_us;
    ev_evt          = '0;
    if (ev_valid) begin
      case (ev_kind)
        EVENT_EXPIRE: begin
          if (ev_active && !seen_received) begin
            ev_quarantine   = 1'b1;
            send_quarantine = 1'b1;
            // A tag cut off by a function reset is only quarantined
            if (!ev_doomed && (stream_cfg[ev_ctx.stream].policy == POLICY_REISSUE) &&
                !ev_ctx.reissued) begin
              send_reset          = 1'b1;
              ev_evt.read_timeout = 1'b1;
            end else if (!ev_doomed) begin
              send_abort          = 1'b1;
              ev_evt.read_timeout = 1'b1;
              ev_evt.stream_abort = 1'b1;
            end
          end
        end
        EVENT_QUAR_END: begin
          if (ev_quarantined) begin
            ev_free       = 1'b1;
            send_quar_end = 1'b1;
          end
        end
        default: begin
          doom_valid = 1'b1;
          send_fence = 1'b1;
          send_func  = doom_func;
        end
      endcase
    end
  end

  assign ev_evt_func = ev_ctx.func;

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

  // Count the cycles a timer event has waited while the checker is ready
  logic [$clog2(FUNCS + 2)-1:0] tmo_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_wait <= '0;
    end else if (tmo_valid && ready && !tmo_ready) begin
      tmo_wait <= tmo_wait + 1'b1;
    end else begin
      tmo_wait <= '0;
    end
  end

  a_tmo_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tmo_wait) <= FUNCS)
  else $error("gfr_check_events: timer event waited %0d cycles", tmo_wait);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {send_reset, send_fence, send_abort, send_quar_end}
  ) && (!send_quarantine || !send_fence && !send_quar_end))
  else $error("gfr_check_events: more than one event outcome in a cycle");
`endif

endmodule
