// Completion checker event path

module gfr_check_events
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned TAGS = CFG.tags,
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
    input logic rpt_hold,
    input logic rpt_low,

    // Live settings and halts
    input gfr_func_cfg_t   [  FUNCS-1:0] func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0] stream_cfg,
    input logic            [STREAMS-1:0] stream_halted,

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
    input  logic                             ri_cancel_valid,
    input  gfr_reissue_t                     ri_cancel,
    input  logic                             func_free_valid,
    input  logic         [   MAX_FUNC_W-1:0] func_free_func,

    // Doomed tags waiting for the sweep, by doom kind
    input logic [TAGS-1:0] sweep_reset_req,
    input logic [TAGS-1:0] sweep_abort_req,

    // Tag table read port and updates
    output logic [   TAG_W-1:0] ev_tag,
    input  logic                ev_active,
    input  logic                ev_quarantined,
    input  logic                ev_received,
    input  logic                ev_doomed,
    input  logic                ev_abort_doom,
    output logic                ev_quarantine,
    output logic                ev_free,
    output logic                doom_valid,
    output logic [  FUNC_W-1:0] doom_func,
    output logic                rel_valid,
    output logic [   TAG_W-1:0] rel_tag,
    output logic                iss_valid,
    output logic [   TAG_W-1:0] iss_tag,
    output logic [  FUNC_W-1:0] iss_func,
    output logic [STREAM_W-1:0] iss_stream,
    output logic                iss_received,
    output logic                iss_doom,
    output logic                iss_reset_doom,
    output logic                free_valid,
    output logic [  FUNC_W-1:0] free_func,

    // Completion beat accepted in the input stage
    input logic cpl_accept,

    // Completion checked in the same cycle
    input logic             cpl_valid,
    input logic [TAG_W-1:0] cpl_tag,
    input logic             cpl_received,

    // Event outcome leaving in this cycle
    output logic                 quar_end_event,
    output logic                 send_reset,
    output logic                 send_fence,
    output logic                 send_end,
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

  localparam int unsigned PICK_GROUP = (TAGS >= 64) ? 16 : 4;
  localparam int unsigned PICK_GROUPS = TAGS / PICK_GROUP;
  localparam int unsigned MEMBER_W = clog2_min1(PICK_GROUP);

  // Longest run of cycles without an item slot while the report queue is not held
  localparam int unsigned SHARE_CYCLES = 8;
  localparam int unsigned SHARE_W = $clog2(SHARE_CYCLES + 1);

  typedef enum logic [2:0] {
    EVENT_EXPIRE   = 3'd0,
    EVENT_QUAR_END = 3'd1,
    EVENT_RESET    = 3'd2,
    EVENT_SWEEP    = 3'd3,
    EVENT_CANCEL   = 3'd4,
    EVENT_FENCE    = 3'd5
  } event_kind_e;

  // Issue-time fields read by timer events and the sweep
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [FUNC_W-1:0]   func;
    logic [STREAM_W-1:0] stream;
    logic                reissued;
  } event_ctx_t;

  // Input stage
  logic        [  FUNCS-1:0] reset_pending;
  logic        [  FUNCS-1:0] reset_pick;
  logic        [ FUNC_W-1:0] reset_pick_func;
  logic                      reset_waiting;
  logic        [  FUNCS-1:0] fence_pending;
  logic        [  FUNCS-1:0] fence_pick;
  logic        [ FUNC_W-1:0] fence_pick_func;
  logic                      fence_waiting;
  logic                      item_free;
  logic                      item_share;
  logic                      item_slot;
  logic        [SHARE_W-1:0] slot_wait;
  logic                      item_ok;
  logic                      item_ahead;
  logic                      cancel_take;
  logic                      doom_take;
  logic                      fence_take;
  logic                      sweep_take;
  logic                      sweep_reset_take;
  logic                      sweep_abort_take;
  logic                      tmo_fire;
  logic                      issue_take;
  logic                      ctx_read;
  logic        [  TAG_W-1:0] ctx_tag;

  // Reissue cancels, one pending bit per slot
  logic        [   TAGS-1:0] cancel_pending;
  logic        [   TAGS-1:0] cancel_clear;
  logic        [   TAGS-1:0] cancel_waiting;
  logic                      cancel_valid;
  logic        [ SLOT_W-1:0] cancel_slot;
  logic        [ FUNC_W-1:0] cancel_func;

  // Functions whose reset doom has been taken and which are not yet freed
  logic        [  FUNCS-1:0] reset_taken;

  // Sweep of doomed tags
  logic        [   TAGS-1:0] sweep_busy_mask;
  logic        [   TAGS-1:0] sweep_reset_live;
  logic        [   TAGS-1:0] sweep_abort_live;
  logic                      sweep_reset_pick_valid;
  logic        [  TAG_W-1:0] sweep_reset_pick;
  logic                      sweep_reset_load;
  logic                      sweep_abort_pick_valid;
  logic        [  TAG_W-1:0] sweep_abort_pick;
  logic                      sweep_abort_load;
  logic                      sweep_reset_valid;
  logic        [  TAG_W-1:0] sweep_reset_tag;
  logic                      sweep_abort_valid;
  logic        [  TAG_W-1:0] sweep_abort_tag;
  logic        [  TAG_W-1:0] sweep_tag;

  // Event stage
  logic                      ev_valid;
  event_kind_e               ev_kind;
  logic                      ev_has_tag;
  event_ctx_t                ev_ctx;
  logic        [ SLOT_W-1:0] ev_cancel_slot;
  logic                      ev_sweep_item;
  logic        [ FUNC_W-1:0] fence_func;
  logic                      seen_received;
  logic                      stream_abort;

  // Halted streams, as this unit sees them
  logic        [STREAMS-1:0] halted;
  logic        [STREAMS-1:0] halted_input_q;
  logic        [STREAMS-1:0] halt_set;
  logic        [STREAMS-1:0] halt_drop;

  // Fields this unit does not read
  logic                      unused_fields;

  assign unused_fields = ^{
    issue.addr_lo,
    issue.length,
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
    issue.tag,
    issue.slot,
    issue.stream,
    issue.func,
    tag_release_tag,
    tmo.tag,
    reset_evt_func,
    func_free_func,
    ri_cancel
  };

  // ---------------------------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------------------------

  // Pick the lowest function reset waiting for its doom, and for its fence
  // A function reset is split in two events. The doom makes no writer item, so it is taken at
  // once and the function's tags stop accepting completions a few cycles after the register
  // write. The fence follows in an item slot, behind every writer item of a completion accepted
  // before the doom.
  always_comb begin
    reset_pick      = '0;
    reset_pick_func = '0;
    fence_pick      = '0;
    fence_pick_func = '0;
    for (int unsigned f = FUNCS; f > 0; f--) begin
      if (reset_pending[f-1]) begin
        reset_pick      = '0;
        reset_pick[f-1] = 1'b1;
        reset_pick_func = FUNC_W'(f - 1);
      end
      if (fence_pending[f-1]) begin
        fence_pick      = '0;
        fence_pick[f-1] = 1'b1;
        fence_pick_func = FUNC_W'(f - 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_pending <= '0;
      fence_pending <= '0;
    end else begin
      reset_pending <= (reset_pending & ~(doom_take ? reset_pick : '0)) |
                       (reset_evt_valid ? FUNCS'(1) << reset_evt_func[FUNC_W-1:0] : '0);
      fence_pending <= (fence_pending & ~(fence_take ? fence_pick : '0)) |
                       (doom_take ? reset_pick : '0);
    end
  end

  // Keep each cancelled reissue until the event stage takes it
  // A taken cancel is cleared from the event stage's registered slot, a cycle after its take,
  // because the pick's own index settles late and as a clear it missed the clock. The pick tree
  // leaves a taken member out of its next pick by itself, so it reads the pending bits as they
  // stand.
  assign cancel_clear   = (ev_valid && (ev_kind == EVENT_CANCEL)) ? TAGS'(1) << ev_cancel_slot : '0;
  assign cancel_waiting = cancel_pending & ~cancel_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_pending <= '0;
    end else begin
      cancel_pending <= cancel_waiting |
                        (ri_cancel_valid ? TAGS'(1) << ri_cancel.slot[SLOT_W-1:0] : '0);
    end
  end

  gfr_pick_tree #(
      .N           (TAGS),
      .GROUP       (PICK_GROUP),
      .MEMBER_STAGE(1'b1)
  ) u_cancel_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (cancel_pending),
      .take (cancel_take),
      .valid(cancel_valid),
      .index(cancel_slot)
  );

  // Function of each cancelled reissue, in one bank per member place of a pick group
  // Every bank is read at the picked group when a cancel is taken, and the event stage selects
  // the member from the registered slot. The member pick settles late in the cycle, and as a
  // RAM address it missed the clock.
  logic [PICK_GROUP-1:0]             cancel_bank_we;
  logic [PICK_GROUP-1:0][FUNC_W-1:0] cancel_bank_func;

  for (genvar m = 0; m < PICK_GROUP; m++) begin : g_cancel_func
    assign cancel_bank_we[m] = ri_cancel_valid && (ri_cancel.slot[MEMBER_W-1:0] == MEMBER_W'(m));

    gfr_ram_1r1w #(
        .WIDTH(FUNC_W),
        .DEPTH(PICK_GROUPS)
    ) u_ram (
        .clk  (clk),
        .we   (cancel_bank_we[m]),
        .waddr(ri_cancel.slot[SLOT_W-1:MEMBER_W]),
        .wdata(ri_cancel.func[FUNC_W-1:0]),
        .re   (cancel_take),
        .raddr(cancel_slot[SLOT_W-1:MEMBER_W]),
        .rdata(cancel_bank_func[m])
    );
  end

  assign cancel_func = cancel_bank_func[ev_cancel_slot[MEMBER_W-1:0]];

  // Mark the functions whose reset event has been taken, until their free step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_taken <= '0;
    end else begin
      reset_taken <= (reset_taken & ~(func_free_valid ? FUNCS'(1) << func_free_func[FUNC_W-1:0] :
                                      '0)) | (doom_take ? reset_pick : '0);
    end
  end

  // Sweep the doomed tags. Reset and abort dooms have their own trees, because only an abort doom
  // makes a writer item. Each tree loads its pick into a register, and the event stage takes the
  // tag from there, so the pick never reaches the event context address or the event registers.
  // The tags in both registers and in the event stage are left out of both picks. The timer can
  // still take a tag in the cycle in which it is loaded, and the event stage then finds it no longer
  // active when the sweep comes.
  assign sweep_busy_mask = (ev_has_tag ? TAGS'(1) << ev_tag : '0) |
      (sweep_reset_valid ? TAGS'(1) << sweep_reset_tag : '0) |
      (sweep_abort_valid ? TAGS'(1) << sweep_abort_tag : '0);
  assign sweep_reset_live = sweep_reset_req & ~sweep_busy_mask;
  assign sweep_abort_live = sweep_abort_req & ~sweep_busy_mask;

  gfr_pick_tree #(
      .N           (TAGS),
      .GROUP       (PICK_GROUP),
      .MEMBER_STAGE(1'b1)
  ) u_sweep_reset_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (sweep_reset_live),
      .take (sweep_reset_load),
      .valid(sweep_reset_pick_valid),
      .index(sweep_reset_pick)
  );

  gfr_pick_tree #(
      .N           (TAGS),
      .GROUP       (PICK_GROUP),
      .MEMBER_STAGE(1'b1)
  ) u_sweep_abort_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (sweep_abort_live),
      .take (sweep_abort_load),
      .valid(sweep_abort_pick_valid),
      .index(sweep_abort_pick)
  );

  // Load a pick whenever its register is empty or taken
  assign sweep_reset_load = sweep_reset_pick_valid && (!sweep_reset_valid || sweep_reset_take);
  assign sweep_abort_load = sweep_abort_pick_valid && (!sweep_abort_valid || sweep_abort_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_reset_valid <= 1'b0;
      sweep_reset_tag   <= '0;
      sweep_abort_valid <= 1'b0;
      sweep_abort_tag   <= '0;
    end else begin
      if (sweep_reset_load) begin
        sweep_reset_valid <= 1'b1;
        sweep_reset_tag   <= sweep_reset_pick;
      end else if (sweep_reset_take) begin
        sweep_reset_valid <= 1'b0;
      end
      if (sweep_abort_load) begin
        sweep_abort_valid <= 1'b1;
        sweep_abort_tag   <= sweep_abort_pick;
      end else if (sweep_abort_take) begin
        sweep_abort_valid <= 1'b0;
      end
    end
  end

  // Give events that make a writer item a slot only in a cycle without a completion beat and
  // with the report queue nearly empty. A slot is forced after SHARE_CYCLES cycles without one,
  // so a sweep still ends one read in every SHARE_CYCLES + 1 cycles under continuous completions.
  assign item_free  = rpt_low && !cpl_accept;
  assign item_share = (slot_wait == SHARE_W'(SHARE_CYCLES));
  assign item_slot  = item_free || item_share;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wait <= '0;
    end else if (item_ok) begin
      slot_wait <= '0;
    end else if (!item_share) begin
      slot_wait <= slot_wait + 1'b1;
    end
  end

  // Take one event a cycle: a reset doom, a cancel, a reset fence, a reset-doomed tag, an
  // abort-doomed tag, then a timer event. While the writer's report queue is near full, or no
  // item slot is given, only the events that make no writer item are taken (reset dooms,
  // reset-doomed tags and quarantine ends), so a function reset still sweeps its tags while
  // another function's abort waits. Cancels go ahead of the fence, so none of the function is
  // left waiting at its free step.
  assign reset_waiting = (reset_pending != '0);
  assign fence_waiting = (fence_pending != '0);
  assign doom_take = ready && reset_waiting;
  assign item_ok = ready && !rpt_hold && item_slot && !doom_take;
  assign item_ahead = item_ok && (cancel_valid || fence_waiting);
  assign cancel_take = item_ok && cancel_valid;
  assign fence_take = item_ok && !cancel_valid && fence_waiting;
  assign sweep_reset_take = ready && !doom_take && !item_ahead && sweep_reset_valid;
  assign sweep_abort_take = item_ok && !item_ahead && !sweep_reset_valid && sweep_abort_valid;
  assign sweep_take = sweep_reset_take || sweep_abort_take;
  assign sweep_tag = sweep_reset_take ? sweep_reset_tag : sweep_abort_tag;
  assign tmo_ready        = ready && !doom_take && !item_ahead && !sweep_reset_valid &&
      (item_ok ? !sweep_abort_valid : (tmo.kind == TMO_QUAR_END));
  assign tmo_fire = tmo_valid && tmo_ready;
  assign issue_take = issue_valid && issue.has_tag;

  // Issue-time fields for timer events and the sweep
  assign ctx_read = sweep_take || tmo_fire;
  assign ctx_tag = sweep_take ? sweep_tag : tmo.tag[TAG_W-1:0];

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
      .re(ctx_read),
      .raddr(ctx_tag),
      .rdata(ev_ctx)
  );

  // Register the events for the event stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid       <= 1'b0;
      ev_kind        <= EVENT_EXPIRE;
      ev_has_tag     <= 1'b0;
      ev_tag         <= '0;
      ev_cancel_slot <= '0;
      ev_sweep_item  <= 1'b0;
      doom_func      <= '0;
      fence_func     <= '0;
      iss_valid      <= 1'b0;
      iss_tag        <= '0;
      iss_func       <= '0;
      iss_stream     <= '0;
      iss_received   <= 1'b0;
      rel_valid      <= 1'b0;
      rel_tag        <= '0;
      free_valid     <= 1'b0;
      free_func      <= '0;
    end else begin
      ev_valid   <= doom_take || cancel_take || fence_take || sweep_take || tmo_fire;
      ev_has_tag <= sweep_take || tmo_fire;
      iss_valid  <= issue_take;
      rel_valid  <= tag_release_valid;
      free_valid <= func_free_valid;
      if (doom_take) begin
        ev_kind   <= EVENT_RESET;
        doom_func <= reset_pick_func;
      end else if (cancel_take) begin
        ev_kind        <= EVENT_CANCEL;
        ev_cancel_slot <= cancel_slot;
      end else if (fence_take) begin
        ev_kind    <= EVENT_FENCE;
        fence_func <= fence_pick_func;
      end else if (sweep_take) begin
        ev_kind       <= EVENT_SWEEP;
        ev_tag        <= sweep_tag;
        ev_sweep_item <= sweep_abort_take;
      end else if (tmo_fire) begin
        ev_kind <= (tmo.kind == TMO_QUAR_END) ? EVENT_QUAR_END : EVENT_EXPIRE;
        ev_tag  <= tmo.tag[TAG_W-1:0];
      end
      if (issue_take) begin
        iss_tag      <= issue.tag[TAG_W-1:0];
        iss_func     <= issue.func[FUNC_W-1:0];
        iss_stream   <= issue.stream[STREAM_W-1:0];
        iss_received <= issue.flush;
      end
      if (tag_release_valid) begin
        rel_tag <= tag_release_tag[TAG_W-1:0];
      end
      if (func_free_valid) begin
        free_func <= func_free_func[FUNC_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------------------------

  // A completion and an event that reach this stage together are applied completion first, so
  // an expiry sees the bytes of a completion accepted in the same cycle. Within the events the
  // order is the taken event, tag release, function free, issue. The outcome leaves in the next
  // cycle together with the completion's own items, behind them.
  assign seen_received  = (cpl_valid && (cpl_tag == ev_tag)) ? cpl_received : ev_received;
  assign quar_end_event = ev_valid && (ev_kind == EVENT_QUAR_END);
  assign stream_abort   = (stream_cfg[ev_ctx.stream].policy == POLICY_ABORT) || ev_ctx.reissued;

  // Decide the event
  always_comb begin
    ev_quarantine   = 1'b0;
    ev_free         = 1'b0;
    doom_valid      = 1'b0;
    send_reset      = 1'b0;
    send_fence      = 1'b0;
    send_end        = 1'b0;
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
            // A doomed tag is handled as the sweep would handle it
            if (ev_doomed) begin
              send_end = ev_abort_doom;
            end else if (!stream_abort) begin
              send_reset          = 1'b1;
              ev_evt.read_timeout = 1'b1;
            end else begin
              send_abort          = 1'b1;
              send_end            = 1'b1;
              ev_evt.read_timeout = 1'b1;
              ev_evt.stream_abort = 1'b1;
            end
          end
        end
        // A tag from the reset register has no item slot. If it has been doomed by an abort
        // since it was picked, which takes a timer event and a new issue of the tag, it is left
        // for the abort tree.
        EVENT_SWEEP: begin
          if (ev_active && ev_doomed && !seen_received && (ev_sweep_item || !ev_abort_doom)) begin
            ev_quarantine   = 1'b1;
            send_quarantine = 1'b1;
            send_end        = ev_abort_doom;
          end
        end
        // A cancel of a function whose reset event has passed is dropped, because its end
        // item would follow the fence and reach a slot that the free step gives away
        EVENT_CANCEL: begin
          send_end  = !reset_taken[cancel_func];
          send_slot = ev_cancel_slot;
          send_func = cancel_func;
        end
        EVENT_QUAR_END: begin
          if (ev_quarantined) begin
            ev_free       = 1'b1;
            send_quar_end = 1'b1;
          end
        end
        EVENT_FENCE: begin
          send_fence = 1'b1;
          send_func  = fence_func;
        end
        default: begin
          doom_valid = 1'b1;
        end
      endcase
    end
  end

  assign ev_evt_func = ev_ctx.func;

  // Halt a stream with its abort, and follow the halt input down when software clears it. A read
  // issued for a halted stream is doomed at once, the abort of this cycle included.
  always_comb begin
    halt_set  = send_abort ? STREAMS'(1) << send_stream : '0;
    halt_drop = halted_input_q & ~stream_halted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted         <= '0;
      halted_input_q <= '0;
    end else begin
      halted         <= (halted & ~halt_drop) | halt_set;
      halted_input_q <= stream_halted;
    end
  end

  assign iss_doom = !iss_received && (halted[iss_stream] || halt_set[iss_stream]);

  // Doom a read issued after its function's reset doom
  // The splitter may still send a request that was presented before the reset once the
  // controller accepts it. Its completions are counted late like those of every other read of
  // the function, and the sweep quarantines its tag before the free step.
  assign iss_reset_doom = !iss_received && reset_taken[iss_func];

`ifndef SYNTHESIS
  // The wheel may withdraw a waiting event that went stale, but never replace it
  a_tmo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tmo_valid && !tmo_ready) |=> (!tmo_valid || $stable(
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
      reset_evt_valid |-> !reset_pending[reset_evt_func[FUNC_W-1:0]] &&
      !fence_pending[reset_evt_func[FUNC_W-1:0]] && !reset_taken[reset_evt_func[FUNC_W-1:0]])
  else $error("gfr_check_events: second reset of function %0d before the first", reset_evt_func);

  // A reset doom is taken in the cycle after the event arrives, and never waits for an item slot
  a_doom_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) reset_evt_valid && ready |=> doom_take)
  else $error("gfr_check_events: reset doom of function %0d waited", $past(reset_evt_func));

  // A function's fence follows its doom
  a_fence_after_doom :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_take |-> reset_taken[fence_pick_func] && !reset_pending[fence_pick_func])
  else $error("gfr_check_events: fence of function %0d ahead of its doom", fence_pick_func);

  // A read issued after its function's doom expects no bytes or is doomed at issue
  a_issue_after_doom :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && reset_taken[iss_func] |-> iss_received || iss_reset_doom)
  else $error("gfr_check_events: read of function %0d issued live after its reset doom", iss_func);

  a_cancel_banks :
  assert property (@(posedge clk) (PICK_GROUPS * PICK_GROUP == TAGS) && (PICK_GROUPS > 1))
  else $error("gfr_check_events: %0d tags do not fill pick groups of %0d", TAGS, PICK_GROUP);

  a_cancel_clear_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_clear & ~cancel_pending) == '0)
  else $error("gfr_check_events: cancelled slot %0d was not pending", ev_cancel_slot);

  a_cancel_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_cancel_valid |-> !cancel_waiting[ri_cancel.slot[SLOT_W-1:0]])
  else $error("gfr_check_events: second cancel of slot %0d before the first", ri_cancel.slot);

  // A held tag stays doomed until it is taken, unless the timer took it in the cycle in which it
  // was loaded. An abort doom can turn into a reset doom while its tag is held, never the other
  // way. A stale quarantine end of the tag may pass it, and changes nothing for an active tag.
  logic reset_raced;
  logic abort_raced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_raced <= 1'b0;
      abort_raced <= 1'b0;
    end else begin
      if (sweep_reset_load) begin
        reset_raced <= tmo_fire && (tmo.tag[TAG_W-1:0] == sweep_reset_pick);
      end
      if (sweep_abort_load) begin
        abort_raced <= tmo_fire && (tmo.tag[TAG_W-1:0] == sweep_abort_pick);
      end
    end
  end

  a_sweep_doomed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_take && !(sweep_reset_take ? reset_raced : abort_raced) |->
      (sweep_reset_req[sweep_tag] || (sweep_abort_take && sweep_abort_req[sweep_tag])) &&
      !(ev_has_tag && (ev_kind != EVENT_QUAR_END) && (ev_tag == sweep_tag)))
  else $error("gfr_check_events: sweep of tag %0d that is not waiting", sweep_tag);

  a_sweep_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sweep_reset_valid && sweep_abort_valid && (sweep_reset_tag == sweep_abort_tag)))
  else $error("gfr_check_events: tag %0d held by both sweep picks", sweep_reset_tag);

  a_hold_takes_no_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_hold |-> !(cancel_take || fence_take || sweep_abort_take ||
                     (tmo_fire && (tmo.kind != TMO_QUAR_END))))
  else $error("gfr_check_events: event with a writer item taken while the report queue is held");

  logic held_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_take <= 1'b0;
    end else begin
      held_take <= !item_ok && (doom_take || sweep_take || tmo_fire);
    end
  end

  a_held_event_no_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_take |-> !(send_reset || send_fence || send_end))
  else $error("gfr_check_events: event taken without an item slot made a writer item");

  // An event item leaves beside a completion item only from a forced slot
  logic item_take;
  logic accept_q;
  logic share_q;

  assign item_take = cancel_take || fence_take || sweep_abort_take ||
      (tmo_fire && (tmo.kind != TMO_QUAR_END));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      share_q  <= 1'b0;
    end else begin
      accept_q <= cpl_accept;
      share_q  <= item_share;
    end
  end

  a_slot_takes_no_item :
  assert property (@(posedge clk) disable iff (!rst_n) !item_slot |-> !item_take)
  else $error("gfr_check_events: event with a writer item taken outside an item slot");

  a_item_beside_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((send_reset || send_fence || send_end) && accept_q) |-> share_q)
  else $error("gfr_check_events: event item taken beside a completion beat without a forced slot");

  // Count the cycles an item event waits while the report queue is not held
  logic item_wanted;
  logic [$clog2(SHARE_CYCLES + 2)-1:0] item_wait;

  assign item_wanted = cancel_valid || fence_waiting ||
      (!sweep_reset_valid && (sweep_abort_valid || (tmo_valid && (tmo.kind != TMO_QUAR_END))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_wait <= '0;
    end else if (!item_wanted || item_take) begin
      item_wait <= '0;
    end else if (ready && !rpt_hold && !doom_take) begin
      item_wait <= item_wait + 1'b1;
    end
  end

  a_item_share :
  assert property (@(posedge clk) disable iff (!rst_n) int'(item_wait) <= SHARE_CYCLES)
  else $error("gfr_check_events: item event waited %0d cycles for a slot", item_wait);

  a_reset_sweep_first :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_abort_take |-> !sweep_reset_valid)
  else $error("gfr_check_events: abort-doomed tag swept ahead of a reset-doomed one");

  // Track the function of each pending cancel, to check that none outlives its function's free
  logic [FUNC_W-1:0] cancel_func_seen[TAGS];
  logic              cancel_at_free;

  always_ff @(posedge clk) begin
    if (ri_cancel_valid) begin
      cancel_func_seen[ri_cancel.slot[SLOT_W-1:0]] <= ri_cancel.func[FUNC_W-1:0];
    end
  end

  always_comb begin
    cancel_at_free = 1'b0;
    for (int unsigned i = 0; i < TAGS; i++) begin
      if (func_free_valid && cancel_waiting[i] &&
          (cancel_func_seen[i] == func_free_func[FUNC_W-1:0])) begin
        cancel_at_free = 1'b1;
      end
    end
  end

  a_no_cancel_at_free :
  assert property (@(posedge clk) disable iff (!rst_n) !cancel_at_free)
  else $error("gfr_check_events: function %0d freed with a reissue cancel waiting", func_free_func);

  // The banks give the function recorded with the cancel
  a_cancel_func :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && (ev_kind == EVENT_CANCEL) |-> cancel_func == cancel_func_seen[ev_cancel_slot])
  else $error("gfr_check_events: cancel of slot %0d read the wrong function", ev_cancel_slot);

  // Count the cycles a timer event has waited while nothing holds the event stage. Cancels and
  // doomed tags go first, and there are at most one of each per slot and tag.
  localparam int unsigned TMO_WAIT_BOUND = 2 * TAGS + FUNCS;

  logic [$clog2(TMO_WAIT_BOUND + 2)-1:0] tmo_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_wait <= '0;
    end else if (tmo_valid && item_ok && !tmo_ready) begin
      tmo_wait <= tmo_wait + 1'b1;
    end else if (!tmo_valid || tmo_ready) begin
      tmo_wait <= '0;
    end
  end

  a_tmo_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tmo_wait) <= TMO_WAIT_BOUND)
  else $error("gfr_check_events: timer event waited %0d cycles", tmo_wait);

  // The table applies an abort doom one cycle late, so an expiry of another tag of the stream in
  // that cycle must still find its tag doomed
  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_abort |=> !(send_abort && (send_stream == $past(
      send_stream
  ))))
  else $error("gfr_check_events: stream %0d aborted in two cycles in a row", send_stream);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {send_reset, send_fence, send_end, send_quar_end}
  ) && (!send_quarantine || !send_fence && !send_quar_end) && (!send_abort || send_end))
  else $error("gfr_check_events: more than one event outcome in a cycle");
`endif

endmodule
