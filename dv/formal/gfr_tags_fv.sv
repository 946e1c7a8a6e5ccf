// Tag table and tag manager proof harness

module gfr_tags_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG      = GFR_CFG_FORMAL,
    localparam int unsigned TAGS     = CFG.tags,
    localparam int unsigned FUNCS    = CFG.funcs,
    localparam int unsigned TAG_W    = clog2_min1(TAGS),
    localparam int unsigned FUNC_W   = clog2_min1(FUNCS),
    localparam int unsigned STREAM_W = clog2_min1(CFG.streams)
) (
    input logic clk,
    input logic rst_n,

    // Splitter and release side of the tag manager
    input logic              tag_fetch,
    input logic              slot_fetch,
    input logic [ TAG_W-1:0] alloc_tag_idx,
    input logic [ TAG_W-1:0] alloc_slot_idx,
    input logic              alloc_valid,
    input logic [FUNC_W-1:0] alloc_func,
    input logic              alloc_tag,
    input logic              realloc_valid,
    input logic [FUNC_W-1:0] realloc_func,
    input logic [ TAG_W-1:0] realloc_slot,
    input logic              slot_free_valid,
    input logic [ TAG_W-1:0] slot_free_slot,
    input logic [FUNC_W-1:0] slot_free_func,
    input logic              slot_free_tag,
    input logic              func_free_valid,
    input logic [FUNC_W-1:0] func_free_func,
    input logic [ FUNCS-1:0] reset_start,

    // Completion and event side of the tag table
    input logic [   TAG_W-1:0] chk_tag,
    input logic                cpl_touch,
    input logic                cpl_received,
    input logic                cpl_free,
    input logic [   TAG_W-1:0] ev_tag,
    input logic                ev_quarantine,
    input logic                ev_free,
    input logic                doom_valid,
    input logic [  FUNC_W-1:0] doom_func,
    input logic                abort_valid,
    input logic [STREAM_W-1:0] abort_stream,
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

    // Manager side of the links, checked against the table by the property module
    input logic             quar_valid,
    input logic [TAG_W-1:0] quar_tag,
    input logic             quar_end_valid,
    input logic [TAG_W-1:0] quar_end_tag
);

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      start_in_reset : assume (!rst_n);
    end
  end

  // Tag manager
  gfr_slot_free_t                     slot_free;
  logic                               tag_release_valid;
  logic           [MAX_TAG_IDX_W-1:0] tag_release_tag;
  logic                               tag_avail;
  logic                               slot_avail;
  logic                               realloc_avail;
  logic           [MAX_TAG_IDX_W-1:0] tag_head;
  logic           [   MAX_SLOT_W-1:0] slot_head;
  logic           [       FUNC_W-1:0] quar_func;

  always_comb begin
    slot_free          = '0;
    slot_free.slot     = MAX_SLOT_W'(slot_free_slot);
    slot_free.func     = MAX_FUNC_W'(slot_free_func);
    slot_free.free_tag = slot_free_tag;
  end

  gfr_tag_mgr #(
      .CFG(CFG)
  ) u_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .tag_fetch        (tag_fetch),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_func       (MAX_FUNC_W'(alloc_func)),
      .alloc_tag_idx    (MAX_TAG_IDX_W'(alloc_tag_idx)),
      .alloc_slot_idx   (MAX_SLOT_W'(alloc_slot_idx)),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (),
      .realloc_valid    (realloc_valid),
      .realloc_func     (MAX_FUNC_W'(realloc_func)),
      .realloc_slot     (MAX_SLOT_W'(realloc_slot)),
      .func_tags_used   (),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .quar_valid       (quar_valid),
      .quar_tag         (MAX_TAG_IDX_W'(quar_tag)),
      .quar_func        (MAX_FUNC_W'(quar_func)),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (MAX_TAG_IDX_W'(quar_end_tag)),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .func_free_valid  (func_free_valid),
      .func_free_func   (MAX_FUNC_W'(func_free_func)),
      .alloc_tag        (alloc_tag)
  );

  // Checker tag table
  logic [ TAGS-1:0] sweep_reset_req;
  logic [ TAGS-1:0] sweep_abort_req;
  logic [FUNCS-1:0] sweep_busy;

  gfr_check_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk            (clk),
      .rst_n          (rst_n),
      .chk_tag        (chk_tag),
      .chk_free       (),
      .chk_active     (),
      .chk_quarantined(),
      .chk_fresh      (),
      .chk_received   (),
      .chk_doomed     (),
      .ev_tag         (ev_tag),
      .ev_active      (),
      .ev_quarantined (),
      .ev_received    (),
      .ev_doomed      (),
      .ev_abort_doom  (),
      .cpl_touch      (cpl_touch),
      .cpl_received   (cpl_received),
      .cpl_free       (cpl_free),
      .ev_quarantine  (ev_quarantine),
      .ev_free        (ev_free),
      .doom_valid     (doom_valid),
      .doom_func      (doom_func),
      .abort_valid    (abort_valid),
      .abort_stream   (abort_stream),
      .rel_valid      (rel_valid),
      .rel_tag        (rel_tag),
      .free_valid     (free_valid),
      .free_func      (free_func),
      .iss_valid      (iss_valid),
      .iss_tag        (iss_tag),
      .iss_func       (iss_func),
      .iss_stream     (iss_stream),
      .iss_received   (iss_received),
      .iss_doom       (iss_doom),
      .iss_reset_doom (iss_reset_doom),
      .sweep_reset_req(sweep_reset_req),
      .sweep_abort_req(sweep_abort_req),
      .sweep_busy     (sweep_busy)
  );

  // Name the quarantined tag's function from the table, as the checker's context does
  always_ff @(posedge clk) begin
    quar_func <= u_tags.tag_func[ev_tag];
  end

  // Links between the two units, and the properties
  gfr_tag_props #(
      .TAGS (TAGS),
      .FUNCS(FUNCS)
  ) u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .tags_in_use      (u_mgr.tags_in_use),
      .pool_release     (u_mgr.tag_release_mask),
      .slot_take_valid  (alloc_valid),
      .slot_take        (alloc_slot_idx),
      .take_valid       (u_mgr.take_tag),
      .take_tag         (alloc_tag_idx),
      .take_func        (alloc_func),
      .retake_valid     (realloc_valid),
      .retake_tag       (u_mgr.tag_head1),
      .retake_func      (realloc_func),
      .retake_slot      (realloc_slot),
      .slot_free_valid  (slot_free_valid),
      .slot_free_slot   (slot_free_slot),
      .slot_free_func   (slot_free_func),
      .slot_free_tag    (slot_free_tag),
      .slot_func        (u_mgr.slot_func),
      .alloc_hit        (u_mgr.alloc_hit),
      .alloc_func       (u_mgr.alloc_idx_q),
      .mgr_release_valid(tag_release_valid),
      .mgr_release_tag  (TAG_W'(tag_release_tag)),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .reset_start      (reset_start),
      .doom_valid       (doom_valid),
      .doom_func        (doom_func),
      .check_active     (u_tags.tag_active),
      .check_quarantined(u_tags.tag_quarantined),
      .check_received   (u_tags.tag_received),
      .check_doomed     (u_tags.doomed_now),
      .check_func       (u_tags.tag_func),
      .iss_valid        (iss_valid),
      .iss_tag          (iss_tag),
      .iss_func         (iss_func),
      .iss_received     (iss_received),
      .iss_doomed       (iss_doom || iss_reset_doom),
      .rel_valid        (rel_valid),
      .rel_tag          (rel_tag),
      .free_valid       (free_valid),
      .free_func        (free_func),
      .ev_quarantine    (ev_quarantine),
      .ev_free          (ev_free),
      .ev_tag           (ev_tag),
      .cpl_received     (cpl_touch && cpl_received),
      .cpl_free         (cpl_touch && cpl_free),
      .chk_tag          (chk_tag)
  );

  // Read each slot's owner and map choice as the manager does
  // An allocation reaches slot_func and reissued one cycle late, so the manager's readers take
  // the registered allocation in that cycle, and the harness must read the slot the same way.
  logic [TAGS-1:0][FUNC_W-1:0] owner;
  logic [TAGS-1:0]             reissued;

  always_comb begin
    for (int unsigned s = 0; s < TAGS; s++) begin
      owner[s]    = u_mgr.alloc_hit[s] ? u_mgr.alloc_idx_q : u_mgr.slot_func[s];
      reissued[s] = u_mgr.reissued[s] && !u_mgr.alloc_hit[s];
    end
  end

  // Follow the tags and slots that the splitter has prefetched and not yet taken
  logic [TAGS-1:0] tag_fetched;
  logic [TAGS-1:0] slot_fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fetched  <= '0;
      slot_fetched <= '0;
    end else begin
      if (alloc_valid) begin
        slot_fetched[alloc_slot_idx] <= 1'b0;
        if (alloc_tag) begin
          tag_fetched[alloc_tag_idx] <= 1'b0;
        end
      end
      if (tag_fetch) begin
        tag_fetched[tag_head[TAG_W-1:0]] <= 1'b1;
      end
      if (slot_fetch) begin
        slot_fetched[slot_head[TAG_W-1:0]] <= 1'b1;
      end
    end
  end

  // Keep to the protocol that the table's and the manager's own assertions check in simulation
  logic [TAGS-1:0] doomed_now;

  assign doomed_now = u_tags.doomed_now;

  always_comb begin
    if (rst_n) begin
      // Table
      assume (!ev_quarantine || !ev_free);
      assume (!ev_free || u_tags.tag_quarantined[ev_tag]);
      assume (!(cpl_touch && cpl_free) || u_tags.tag_quarantined[chk_tag]);
      assume (!(cpl_touch && cpl_free && ev_free));
      assume (!(cpl_touch && cpl_received) || (u_tags.tag_active[chk_tag] && !doomed_now[chk_tag]));
      assume (!(doom_valid && abort_valid));
      assume (!iss_valid || !(iss_received && (iss_doom || iss_reset_doom)));
      assume (!free_valid || !sweep_busy[free_func]);

      // Manager
      assume (!tag_fetch || tag_avail);
      assume (!slot_fetch || slot_avail);
      assume (!alloc_valid || (slot_fetched[alloc_slot_idx] &&
          (!alloc_tag || tag_fetched[alloc_tag_idx])));
      assume (!slot_free_valid || !slot_fetched[slot_free_slot]);
      assume (!realloc_valid || !slot_fetched[realloc_slot]);
      assume (!realloc_valid || (realloc_avail && u_mgr.slots_in_use[realloc_slot] &&
          !(slot_free_valid && (slot_free_slot == realloc_slot)) &&
          (owner[realloc_slot] == realloc_func)));
      assume (!slot_free_valid || (u_mgr.slots_in_use[slot_free_slot] &&
          (owner[slot_free_slot] == slot_free_func)));
      assume (!u_mgr.clear_valid || (!(slot_free_valid && slot_free_tag &&
          (slot_free_func == u_mgr.clear_idx)) &&
          !(u_mgr.release_pending && (u_mgr.release_func == u_mgr.clear_idx)) &&
          !(u_mgr.return_valid && (u_mgr.return_func == u_mgr.clear_idx))));
    end
  end

  // Strengthen the induction with the state that links the two units
  logic [TAGS-1:0] slot_tag_kept;
  logic [TAGS-1:0] active_charged;
  logic [TAGS-1:0] taken_charged;
  logic [TAGS-1:0] quarantine_uncharged;
  logic [TAGS-1:0] fetched_free;
  logic            offers_kept;

  // The offers are registers loaded from the next counts, so they equal what the counts give
  localparam int unsigned RESERVE = (TAGS / 64 > 2) ? TAGS / 64 : 2;

  assign offers_kept =
      (u_mgr.tag_avail == ((32'(u_mgr.free_tags) > RESERVE) && (32'(u_mgr.tags_queued) >= 2))) &&
      (u_mgr.realloc_avail == (u_mgr.tags_queued != '0)) &&
      (u_mgr.slot_avail == (u_mgr.slots_queued != '0));

  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      logic [TAG_W-1:0] mapped;
      logic             in_flight;
      mapped = reissued[t] ? u_mgr.u_reissue_map.g_flops.words[t] :
          u_mgr.u_issue_map.g_flops.words[t];
      // A slot that a function free returned keeps its stale link until it is taken again
      slot_tag_kept[t] = !(u_mgr.slots_in_use[t] && u_props.slot_owns[t] && !slot_fetched[t]) ||
          ((u_props.slot_tag[t] == mapped) &&
           (u_mgr.tag_func[u_props.slot_tag[t]] == owner[t]) &&
           (u_props.taken[u_props.slot_tag[t]] || u_tags.tag_active[u_props.slot_tag[t]]));
      for (int unsigned other = 0; other < TAGS; other++) begin
        if ((other != t) && u_mgr.slots_in_use[t] && u_props.slot_owns[t] && !slot_fetched[t] &&
            u_mgr.slots_in_use[other] && u_props.slot_owns[other] && !slot_fetched[other] &&
            (u_props.slot_tag[t] == u_props.slot_tag[other])) begin
          slot_tag_kept[t] = 1'b0;
        end
      end
      active_charged[t] = !u_tags.tag_active[t] ||
          (u_mgr.charged[t] && (u_mgr.tag_func[t] == u_tags.tag_func[t]));
      taken_charged[t] = !u_props.taken[t] ||
          (u_mgr.charged[t] && (u_mgr.tag_func[t] == u_props.taken_func[t]) &&
           u_mgr.tags_in_use[t] && !u_tags.tag_active[t] && !u_tags.tag_quarantined[t]);
      in_flight = (u_props.quar_q && (u_props.quar_tag_q == TAG_W'(t))) ||
          (u_mgr.quar_q_valid && (u_mgr.quar_q_tag == TAG_W'(t)));
      quarantine_uncharged[t] = !u_tags.tag_quarantined[t] || !u_mgr.charged[t] || in_flight;

      // A prefetched tag or slot is in use and belongs to nothing else
      fetched_free[t] = (!tag_fetched[t] ||
          (u_mgr.tags_in_use[t] && !u_mgr.charged[t] && !u_props.taken[t] &&
           !u_tags.tag_active[t] && !u_tags.tag_quarantined[t])) &&
          (!slot_fetched[t] ||
          (u_mgr.slots_in_use[t] && !u_mgr.slot_owned[t] && !u_mgr.alloc_hit[t]));
    end
  end

  always_comb begin
    if (rst_n) begin
      tags_state_exclusive : assert ((u_tags.tag_active & u_tags.tag_quarantined) == '0);
      tags_charged_owned : assert ((u_mgr.charged & ~u_mgr.tags_in_use) == '0);
      tags_slot_tag_kept : assert (slot_tag_kept == '1);
      tags_active_charged : assert (active_charged == '1);
      tags_taken_charged : assert (taken_charged == '1);
      tags_quarantine_uncharged : assert (quarantine_uncharged == '1);
      tags_fetched_free : assert (fetched_free == '1);
      tags_offers_kept : assert (offers_kept);
      tags_slot_held : assert ((u_mgr.slots_in_use & ~slot_fetched & ~u_mgr.slot_owned &
                                ~u_mgr.alloc_hit) == '0);
      tags_slot_owned_in_use : assert ((u_mgr.slot_owned & ~u_mgr.slots_in_use) == '0);
    end
  end

endmodule
