// Completion checker tag table

module gfr_check_tags
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    localparam int unsigned TAG_W = clog2_min1(CFG.tags),
    localparam int unsigned FUNC_W = clog2_min1(CFG.funcs)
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

    // Completion update of chk_tag
    input logic cpl_touch,
    input logic cpl_received,
    input logic cpl_free,

    // Timer event update of ev_tag
    input logic ev_quarantine,
    input logic ev_free,

    // Function reset, release and issue
    input logic              doom_valid,
    input logic [FUNC_W-1:0] doom_func,
    input logic              rel_valid,
    input logic [ TAG_W-1:0] rel_tag,
    input logic              iss_valid,
    input logic [ TAG_W-1:0] iss_tag,
    input logic [FUNC_W-1:0] iss_func
);

  localparam int unsigned TAGS = CFG.tags;

  // A tag is free when it is neither active nor quarantined
  logic [  TAGS-1:0] tag_active;
  logic [  TAGS-1:0] tag_quarantined;
  logic [  TAGS-1:0] tag_fresh;
  logic [  TAGS-1:0] tag_received;
  logic [  TAGS-1:0] tag_doomed;
  logic [FUNC_W-1:0] tag_func         [TAGS];
  logic [  TAGS-1:0] active_next;
  logic [  TAGS-1:0] quarantined_next;
  logic [  TAGS-1:0] fresh_next;
  logic [  TAGS-1:0] received_next;
  logic [  TAGS-1:0] doomed_next;
  logic [  TAGS-1:0] cpl_hit;
  logic [  TAGS-1:0] ev_hit;
  logic [  TAGS-1:0] rel_hit;
  logic [  TAGS-1:0] iss_hit;
  logic [  TAGS-1:0] func_match;

  // Read ports
  assign chk_free        = !tag_active[chk_tag] && !tag_quarantined[chk_tag];
  assign chk_active      = tag_active[chk_tag];
  assign chk_quarantined = tag_quarantined[chk_tag];
  assign chk_fresh       = tag_fresh[chk_tag];
  assign chk_received    = tag_received[chk_tag];
  assign chk_doomed      = tag_doomed[chk_tag];
  assign ev_active       = tag_active[ev_tag];
  assign ev_quarantined  = tag_quarantined[ev_tag];
  assign ev_received     = tag_received[ev_tag];
  assign ev_doomed       = tag_doomed[ev_tag];

  // Decode the tags of this cycle's updates
  assign cpl_hit         = cpl_touch ? TAGS'(1) << chk_tag : '0;
  assign ev_hit          = TAGS'(1) << ev_tag;
  assign rel_hit         = rel_valid ? TAGS'(1) << rel_tag : '0;
  assign iss_hit         = iss_valid ? TAGS'(1) << iss_tag : '0;

  for (genvar i = 0; i < TAGS; i++) begin : g_func_match
    assign func_match[i] = (tag_func[i] == doom_func);
  end

  // Apply the updates of one cycle in order: completion, timer event, function reset, release,
  // issue. A reset marks a tag of the function that still waits for bytes, so that its later
  // completions are discarded and its expiry only quarantines it.
  always_comb begin
    active_next      = tag_active;
    quarantined_next = tag_quarantined;
    fresh_next       = tag_fresh & ~cpl_hit;
    received_next    = tag_received | (cpl_received ? cpl_hit : '0);
    doomed_next      = tag_doomed;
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
    if (doom_valid) begin
      doomed_next = doomed_next | (func_match & active_next & ~received_next);
    end
    active_next      = (active_next & ~rel_hit) | iss_hit;
    quarantined_next = quarantined_next & ~rel_hit & ~iss_hit;
    fresh_next       = fresh_next | iss_hit;
    received_next    = received_next & ~iss_hit;
    doomed_next      = doomed_next & ~iss_hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_active      <= '0;
      tag_quarantined <= '0;
      tag_fresh       <= '0;
      tag_received    <= '0;
      tag_doomed      <= '0;
    end else begin
      tag_active      <= active_next;
      tag_quarantined <= quarantined_next;
      tag_fresh       <= fresh_next;
      tag_received    <= received_next;
      tag_doomed      <= doomed_next;
    end
  end

  // Remember each tag's function for a function reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        tag_func[i] <= '0;
      end
    end else if (iss_valid) begin
      tag_func[iss_tag] <= iss_func;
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
`endif

endmodule
