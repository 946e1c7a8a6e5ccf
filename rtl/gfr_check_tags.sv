// Completion checker tag table

module gfr_check_tags
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned TAGS = CFG.tags,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned TAG_W = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams)
) (
    input logic clk,
    input logic rst_n,

    // Completion read port
    input  logic [TAG_W-1:0] chk_tag,
    output logic             chk_free,
    output logic             chk_active,
    output logic             chk_quarantined,
    output logic             chk_fresh,
    output logic             chk_received,
    output logic             chk_doomed,

    // Event read port
    input  logic [TAG_W-1:0] ev_tag,
    output logic             ev_active,
    output logic             ev_quarantined,
    output logic             ev_received,
    output logic             ev_doomed,
    output logic             ev_abort_doom,

    // Completion update of chk_tag
    input logic cpl_touch,
    input logic cpl_received,
    input logic cpl_free,

    // Event update of ev_tag
    input logic ev_quarantine,
    input logic ev_free,

    // Function reset and stream abort
    input logic                doom_valid,
    input logic [  FUNC_W-1:0] doom_func,
    input logic                abort_valid,
    input logic [STREAM_W-1:0] abort_stream,

    // Release, function free and issue
    input logic                rel_valid,
    input logic [   TAG_W-1:0] rel_tag,
    input logic                free_valid,
    input logic [  FUNC_W-1:0] free_func,
    input logic                iss_valid,
    input logic [   TAG_W-1:0] iss_tag,
    input logic [  FUNC_W-1:0] iss_func,
    input logic [STREAM_W-1:0] iss_stream,
    input logic                iss_received,
    input logic                iss_doom,
    input logic                iss_reset_doom,

    // Doomed tags still to sweep, by doom kind
    output logic [ TAGS-1:0] sweep_reset_req,
    output logic [ TAGS-1:0] sweep_abort_req,
    output logic [FUNCS-1:0] sweep_busy
);

  // A tag is free when it is neither active nor quarantined
  logic [    TAGS-1:0] tag_active;
  logic [    TAGS-1:0] tag_quarantined;
  logic [    TAGS-1:0] tag_fresh;
  logic [    TAGS-1:0] tag_received;
  logic [    TAGS-1:0] tag_doomed;
  logic [    TAGS-1:0] tag_abort;
  logic [  FUNC_W-1:0] tag_func         [TAGS];
  logic [STREAM_W-1:0] tag_stream       [TAGS];
  logic [    TAGS-1:0] active_next;
  logic [    TAGS-1:0] quarantined_next;
  logic [    TAGS-1:0] fresh_next;
  logic [    TAGS-1:0] received_next;
  logic [    TAGS-1:0] doomed_next;
  logic [    TAGS-1:0] abort_next;
  logic [    TAGS-1:0] cpl_hit;
  logic [    TAGS-1:0] ev_hit;
  logic [    TAGS-1:0] rel_hit;
  logic [    TAGS-1:0] iss_hit;
  logic [    TAGS-1:0] reset_match;
  logic [    TAGS-1:0] abort_match;
  logic [    TAGS-1:0] free_match;
  logic [    TAGS-1:0] reset_doom;
  logic [    TAGS-1:0] abort_doom;
  logic [    TAGS-1:0] doom_skip;
  logic [    TAGS-1:0] doomed_now;
  logic [    TAGS-1:0] abort_now;
  logic [    TAGS-1:0] sweep_req;
  logic [   FUNCS-1:0] busy_next;

  // Read ports
  assign chk_free        = !tag_active[chk_tag] && !tag_quarantined[chk_tag];
  assign chk_active      = tag_active[chk_tag];
  assign chk_quarantined = tag_quarantined[chk_tag];
  assign chk_fresh       = tag_fresh[chk_tag];
  assign chk_received    = tag_received[chk_tag];
  assign chk_doomed      = doomed_now[chk_tag];
  assign ev_active       = tag_active[ev_tag];
  assign ev_quarantined  = tag_quarantined[ev_tag];
  assign ev_received     = tag_received[ev_tag];
  assign ev_doomed       = doomed_now[ev_tag];
  assign ev_abort_doom   = abort_now[ev_tag];

  // Decode the tags of this cycle's updates
  assign cpl_hit         = cpl_touch ? TAGS'(1) << chk_tag : '0;
  assign ev_hit          = TAGS'(1) << ev_tag;
  assign rel_hit         = rel_valid ? TAGS'(1) << rel_tag : '0;
  assign iss_hit         = iss_valid ? TAGS'(1) << iss_tag : '0;

  // Register the doom requests
  // A doom is applied one cycle after its event, from the table's registers, to keep the
  // completion verdict and the event context read off the 512 stream and function compares.
  // The tags it hits are shown doomed on both read ports in that cycle, so a completion or an
  // event in the gap sees the table as if the doom had been applied with its event. A tag
  // issued in the request's cycle is left out, because that issue came after the doom. That tag
  // is registered decoded, because a decode behind the register drove every tag's doom bit.
  logic                reset_doom_q;
  logic [  FUNC_W-1:0] reset_doom_func_q;
  logic                abort_doom_q;
  logic [STREAM_W-1:0] abort_doom_stream_q;
  logic [    TAGS-1:0] doom_skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_doom_q        <= 1'b0;
      reset_doom_func_q   <= '0;
      abort_doom_q        <= 1'b0;
      abort_doom_stream_q <= '0;
      doom_skip_q         <= '0;
    end else begin
      reset_doom_q        <= doom_valid;
      reset_doom_func_q   <= doom_func;
      abort_doom_q        <= abort_valid;
      abort_doom_stream_q <= abort_stream;
      doom_skip_q         <= iss_hit;
    end
  end

  for (genvar i = 0; i < TAGS; i++) begin : g_match
    assign reset_match[i] = reset_doom_q && (tag_func[i] == reset_doom_func_q);
    assign abort_match[i] = abort_doom_q && (tag_stream[i] == abort_doom_stream_q);
    assign free_match[i]  = free_valid && (tag_func[i] == free_func);
  end

  // Find the tags that the registered doom hits. A doom marks a tag that still waits for bytes,
  // so that its later completions are discarded and the sweep quarantines it. A reset doom wins
  // over an abort doom, because the reset frees the read's slot and no end item may reach the
  // slot after that.
  assign doom_skip = doom_skip_q;
  assign reset_doom = reset_match & tag_active & ~tag_received & ~doom_skip;
  assign abort_doom = abort_match & tag_active & ~tag_received & ~tag_doomed & ~reset_doom &
      ~doom_skip;
  assign doomed_now = tag_doomed | reset_doom | abort_doom;
  assign abort_now = (tag_abort & ~reset_doom) | abort_doom;

  // Apply the updates of one cycle in order: doom, completion, event, release, function free,
  // issue. The doom comes first because its request is a cycle older than the rest.
  always_comb begin
    active_next      = tag_active;
    quarantined_next = tag_quarantined;
    fresh_next       = tag_fresh & ~cpl_hit;
    received_next    = tag_received | (cpl_received ? cpl_hit : '0);
    doomed_next      = doomed_now;
    abort_next       = abort_now;
    if (cpl_free) begin
      quarantined_next = quarantined_next & ~cpl_hit;
    end
    if (ev_quarantine) begin
      active_next      = active_next & ~ev_hit;
      quarantined_next = quarantined_next | ev_hit;
    end
    if (ev_free) begin
      quarantined_next = quarantined_next & ~ev_hit;
    end
    // A function free ends every active tag of the function. An active tag is never
    // quarantined, so the quarantine update of this cycle is not needed here.
    active_next = active_next & ~rel_hit & ~free_match;
    quarantined_next = quarantined_next & ~rel_hit & ~iss_hit;
    doomed_next = doomed_next & active_next;
    active_next = active_next | iss_hit;
    fresh_next = fresh_next | iss_hit;
    received_next = (received_next & ~iss_hit) | (iss_received ? iss_hit : '0);
    doomed_next = (doomed_next & ~iss_hit) | ((iss_doom || iss_reset_doom) ? iss_hit : '0);
    abort_next = (abort_next & ~iss_hit) | (iss_reset_doom ? '0 : iss_hit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_active      <= '0;
      tag_quarantined <= '0;
      tag_fresh       <= '0;
      tag_received    <= '0;
      tag_doomed      <= '0;
      tag_abort       <= '0;
    end else begin
      tag_active      <= active_next;
      tag_quarantined <= quarantined_next;
      tag_fresh       <= fresh_next;
      tag_received    <= received_next;
      tag_doomed      <= doomed_next;
      tag_abort       <= abort_next;
    end
  end

  // Remember each tag's function and stream for resets and aborts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        tag_func[i]   <= '0;
        tag_stream[i] <= '0;
      end
    end else if (iss_valid) begin
      tag_func[iss_tag]   <= iss_func;
      tag_stream[iss_tag] <= iss_stream;
    end
  end

  // Doomed tags still active wait for the sweep
  assign sweep_req       = tag_doomed & tag_active;
  assign sweep_reset_req = sweep_req & ~tag_abort;
  assign sweep_abort_req = sweep_req & tag_abort;

  // Report per function whether the sweep has work left, one cycle behind the table
  // A reset doom still to be applied counts as work left.
  always_comb begin
    busy_next = reset_doom_q ? FUNCS'(1) << reset_doom_func_q : '0;
    for (int unsigned i = 0; i < TAGS; i++) begin
      busy_next = busy_next | (sweep_req[i] ? FUNCS'(1) << tag_func[i] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy <= '0;
    end else begin
      sweep_busy <= busy_next;
    end
  end

`ifndef SYNTHESIS
  a_state_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_active & tag_quarantined) == '0)
  else $error("gfr_check_tags: tag both active and quarantined");

  a_issue_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iss_valid && !(rel_valid && (rel_tag == iss_tag))) |->
      (!tag_active[iss_tag] && !tag_quarantined[iss_tag] &&
       !(ev_quarantine && (ev_tag == iss_tag))))
  else $error("gfr_check_tags: issue of tag %0d that is not free", iss_tag);

  a_quarantine_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_quarantine |-> (tag_active[ev_tag] && !ev_free))
  else $error("gfr_check_tags: quarantine of tag %0d that is not active", ev_tag);

  a_event_quarantine_end :
  assert property (@(posedge clk) disable iff (!rst_n) ev_free |-> tag_quarantined[ev_tag])
  else $error("gfr_check_tags: quarantine end of tag %0d not in quarantine", ev_tag);

  a_late_quarantine_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_touch && cpl_free) |-> tag_quarantined[chk_tag])
  else $error("gfr_check_tags: quarantine end of tag %0d not in quarantine", chk_tag);

  a_received_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_touch && cpl_received) |-> tag_active[chk_tag])
  else $error("gfr_check_tags: bytes received for tag %0d that is not active", chk_tag);

  a_doomed_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_doomed & tag_received) == '0)
  else $error("gfr_check_tags: doomed tag that has all its bytes");

  a_doomed_active :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_doomed & ~tag_active) == '0)
  else $error("gfr_check_tags: doomed tag that is not active");

  a_flush_issue_not_doomed :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> !(iss_received && (iss_doom || iss_reset_doom)))
  else $error("gfr_check_tags: flush read of tag %0d doomed at issue", iss_tag);

  a_one_doom :
  assert property (@(posedge clk) disable iff (!rst_n) !(doom_valid && abort_valid))
  else $error("gfr_check_tags: reset doom and abort doom in one cycle");

  a_doomed_takes_no_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_touch && cpl_received) |-> !doomed_now[chk_tag])
  else $error("gfr_check_tags: bytes received for doomed tag %0d", chk_tag);

  a_doom_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((reset_doom | abort_doom) & active_next & ~iss_hit & ~doomed_next) == '0)
  else $error("gfr_check_tags: doom of a tag that stays active was lost");

  a_free_not_swept :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !sweep_busy[free_func])
  else $error("gfr_check_tags: function %0d freed with doomed tags left", free_func);
`endif

endmodule
