// Tag and request-slot pools

module gfr_tag_mgr
  import gfr_pkg::*;
#(
    parameter  gfr_cfg_t    CFG   = GFR_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.funcs
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Prefetch into the splitter, and issue from there
    output logic                     tag_avail,
    output logic                     slot_avail,
    output logic [MAX_TAG_IDX_W-1:0] tag_head,
    output logic [   MAX_SLOT_W-1:0] slot_head,
    input  logic                     tag_fetch,
    input  logic                     slot_fetch,
    input  logic                     alloc_valid,
    input  logic [   MAX_FUNC_W-1:0] alloc_func,
    input  logic [MAX_TAG_IDX_W-1:0] alloc_tag_idx,
    input  logic [   MAX_SLOT_W-1:0] alloc_slot_idx,

    // Reissue
    output logic                     realloc_avail,
    output logic [MAX_TAG_IDX_W-1:0] realloc_tag_head,
    input  logic                     realloc_valid,
    input  logic [   MAX_FUNC_W-1:0] realloc_func,
    input  logic [   MAX_SLOT_W-1:0] realloc_slot,

    // Per-function use
    output logic [FUNCS-1:0][QUOTA_W-1:0] func_tags_used,

    // Returns
    input  logic                               slot_free_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The stream and the flush bit are for the splitter.
    input  gfr_slot_free_t                     slot_free,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               quar_valid,
    input  logic           [MAX_TAG_IDX_W-1:0] quar_tag,
    input  logic           [   MAX_FUNC_W-1:0] quar_func,
    input  logic                               quar_end_valid,
    input  logic           [MAX_TAG_IDX_W-1:0] quar_end_tag,
    output logic                               tag_release_valid,
    output logic           [MAX_TAG_IDX_W-1:0] tag_release_tag,

    // Function reset
    input logic                  func_free_valid,
    input logic [MAX_FUNC_W-1:0] func_free_func,

    // Slot-only allocation of flush reads
    input logic alloc_tag
);

  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned TAG_W = clog2_min1(TAGS);
  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned FREE_W = $clog2(TAGS + 1);
  localparam int unsigned RESERVE = (TAGS / 64 > 2) ? TAGS / 64 : 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Pools
  logic [   TAGS-1:0]              tag_release_mask;
  logic [   TAGS-1:0]              slot_release_mask;
  logic [  TAG_W-1:0]              tag_head0;
  logic [  TAG_W-1:0]              tag_head1;
  logic [  TAG_W-1:0]              slot_head0;
  logic [COUNT_W-1:0]              tags_queued;
  logic [COUNT_W-1:0]              slots_queued;
  logic [COUNT_W-1:0]              tags_queued_next;
  logic [COUNT_W-1:0]              slots_queued_next;
  logic [ FREE_W-1:0]              free_tags_next;
  logic [   TAGS-1:0]              tags_in_use;
  logic [   TAGS-1:0]              slots_in_use;
  logic [ FREE_W-1:0]              free_tags;

  // Slot to tag map
  logic [  TAG_W-1:0]              free_slot;
  logic                            map_read;
  logic [  TAG_W-1:0]              issue_map_tag;
  logic [  TAG_W-1:0]              reissue_map_tag;
  logic [   TAGS-1:0]              reissued;
  logic                            release_pending;
  logic                            release_reissued;
  logic [ FUNC_W-1:0]              release_func;
  logic                            return_valid;
  logic [  TAG_W-1:0]              return_tag;
  logic [ FUNC_W-1:0]              return_func;

  // Slot owners
  logic [   TAGS-1:0][ FUNC_W-1:0] slot_func;
  logic [   TAGS-1:0]              slot_owned;
  logic [  TAG_W-1:0]              alloc_tag_at;
  logic [  TAG_W-1:0]              alloc_slot_at;
  logic                            alloc_q;
  logic [  TAG_W-1:0]              alloc_slot_q;
  logic [ FUNC_W-1:0]              alloc_idx_q;
  logic [   TAGS-1:0]              alloc_hit;
  logic                            take_tag;
  logic [   TAGS-1:0]              slot_bulk_mask;
  logic [   TAGS-1:0]              tag_bulk_mask;
  logic [ FREE_W-1:0]              bulk_tags;

  // Charges
  logic [   TAGS-1:0]              charged;
  logic [   TAGS-1:0][ FUNC_W-1:0] tag_func;
  logic [   TAGS-1:0]              charged_d;
  logic [   TAGS-1:0][ FUNC_W-1:0] tag_func_d;
  logic                            quar_uncharge;
  logic                            return_uncharge;
  logic [ FUNC_W-1:0]              quar_owner;
  logic [ FUNC_W-1:0]              return_owner;
  logic                            quar_q_valid;
  logic [  TAG_W-1:0]              quar_q_tag;
  logic [ FUNC_W-1:0]              quar_q_func;
  logic                            quar_end_q_valid;
  logic [  TAG_W-1:0]              quar_end_q_tag;
  logic                            clear_valid;
  logic [ FUNC_W-1:0]              clear_idx;
  logic [ FUNC_W-1:0]              alloc_idx;
  logic [ FUNC_W-1:0]              realloc_idx;
  logic [  FUNCS-1:0][QUOTA_W-1:0] func_tags_used_d;

  assign alloc_idx   = alloc_func[FUNC_W-1:0];
  assign alloc_tag_at  = alloc_tag_idx[TAG_W-1:0];
  assign alloc_slot_at = alloc_slot_idx[TAG_W-1:0];
  assign take_tag    = alloc_valid && alloc_tag;
  assign realloc_idx = realloc_func[FUNC_W-1:0];
  assign free_slot   = slot_free.slot[TAG_W-1:0];

  // Register the checker's and the reset controller's requests, which arrive late in the cycle.
  // They keep their order, since all three take the same delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quar_q_valid     <= 1'b0;
      quar_q_tag       <= '0;
      quar_q_func      <= '0;
      quar_end_q_valid <= 1'b0;
      quar_end_q_tag   <= '0;
      clear_valid      <= 1'b0;
      clear_idx        <= '0;
    end else begin
      quar_q_valid     <= quar_valid;
      quar_q_tag       <= quar_tag[TAG_W-1:0];
      quar_q_func      <= quar_func[FUNC_W-1:0];
      quar_end_q_valid <= quar_end_valid;
      quar_end_q_tag   <= quar_end_tag[TAG_W-1:0];
      clear_valid      <= func_free_valid;
      clear_idx        <= func_free_func[FUNC_W-1:0];
    end
  end

  // Find what a function free returns
  // Every slot the function owns and every tag still charged to it go back in one cycle. Slots
  // and tags prefetched by the splitter are owned by no function and stay out. A tag that the
  // checker quarantines in the same cycle stays out too, because its quarantine takes it over.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      slot_bulk_mask[t] = clear_valid && slots_in_use[t] &&
          (alloc_hit[t] ? (alloc_idx_q == clear_idx) : (slot_owned[t] && (slot_func[t] == clear_idx)));
      tag_bulk_mask[t]  = clear_valid && charged[t] && tag_func[t] == clear_idx &&
          !(quar_q_valid && quar_q_tag == TAG_W'(t));
    end
  end

  assign bulk_tags = clear_valid ? FREE_W'(func_tags_used[clear_idx]) -
      FREE_W'(quar_uncharge && quar_owner == clear_idx) : '0;

  // Return tags and slots
  always_comb begin
    tag_release_mask = tag_bulk_mask;
    if (return_valid) begin
      tag_release_mask[return_tag] = 1'b1;
    end
    if (quar_end_q_valid) begin
      tag_release_mask[quar_end_q_tag] = 1'b1;
    end
    slot_release_mask = slot_bulk_mask;
    if (slot_free_valid) begin
      slot_release_mask[free_slot] = 1'b1;
    end
  end

  // Tag pool, second head for reissue
  gfr_free_pool #(
      .ENTRIES    (TAGS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_tag_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_mask(tag_release_mask),
      .take0       (tag_fetch),
      .take1       (realloc_valid),
      .head0       (tag_head0),
      .head1       (tag_head1),
      .queued      (tags_queued),
      .queued_next (tags_queued_next),
      .in_use      (tags_in_use)
  );

  // Slot pool, one take a cycle so the second head is left open
  /* verilator lint_off PINCONNECTEMPTY */
  gfr_free_pool #(
      .ENTRIES    (TAGS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_slot_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_mask(slot_release_mask),
      .take0       (slot_fetch),
      .take1       (1'b0),
      .head0       (slot_head0),
      .head1       (),
      .queued      (slots_queued),
      .queued_next (slots_queued_next),
      .in_use      (slots_in_use)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count free tags
  assign free_tags_next = free_tags - FREE_W'(tag_fetch) - FREE_W'(realloc_valid) +
      FREE_W'(return_valid) + FREE_W'(quar_end_q_valid) + bulk_tags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_tags <= FREE_W'(TAGS);
    end else begin
      free_tags <= free_tags_next;
    end
  end

  // Offer tags and slots from registers loaded with the next counts, so the splitter's fetch
  // and reissue start early in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_avail     <= 1'b0;
      realloc_avail <= 1'b0;
      slot_avail    <= 1'b0;
    end else begin
      tag_avail     <= (free_tags_next > FREE_W'(RESERVE)) && (tags_queued_next >= COUNT_W'(2));
      realloc_avail <= tags_queued_next != '0;
      slot_avail    <= slots_queued_next != '0;
    end
  end

  // Drive heads
  assign tag_head         = MAX_TAG_IDX_W'(tag_head0);
  assign realloc_tag_head = MAX_TAG_IDX_W'(tag_head1);
  assign slot_head        = MAX_SLOT_W'(slot_head0);

  // Raise init_done once both queues have filled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if ((tags_queued == COUNT_W'(QUEUE_DEPTH)) &&
                 (slots_queued == COUNT_W'(QUEUE_DEPTH))) begin
      init_done <= 1'b1;
    end
  end

  // Map slots to tags, issue and reissue in separate RAMs since both can write in one cycle
  assign map_read = slot_free_valid && slot_free.free_tag;

  gfr_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_issue_map (
      .clk  (clk),
      .we   (take_tag),
      .waddr(alloc_slot_at),
      .wdata(alloc_tag_at),
      .re   (map_read),
      .raddr(free_slot),
      .rdata(issue_map_tag)
  );

  gfr_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_reissue_map (
      .clk  (clk),
      .we   (realloc_valid),
      .waddr(realloc_slot[TAG_W-1:0]),
      .wdata(tag_head1),
      .re   (map_read),
      .raddr(free_slot),
      .rdata(reissue_map_tag)
  );

  // Track which map holds the current tag of each slot, and its owner
  // The allocation is registered before it is written, because its decode reaches every slot.
  // Readers in the next cycle take the registered allocation instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= 1'b0;
      alloc_slot_q <= '0;
      alloc_idx_q  <= '0;
    end else begin
      alloc_q      <= alloc_valid;
      alloc_slot_q <= alloc_slot_at;
      alloc_idx_q  <= alloc_idx;
    end
  end

  always_comb begin
    alloc_hit = '0;
    if (alloc_q) begin
      alloc_hit[alloc_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissued   <= '0;
      slot_func  <= '0;
      slot_owned <= '0;
    end else begin
      slot_owned <= (slot_owned | alloc_hit) & ~slot_release_mask;
      if (alloc_q) begin
        slot_func[alloc_slot_q] <= alloc_idx_q;
        reissued[alloc_slot_q]  <= 1'b0;
      end
      if (realloc_valid) begin
        reissued[realloc_slot[TAG_W-1:0]] <= 1'b1;
      end
    end
  end

  // Read the freed slot's tag, then return it a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending  <= 1'b0;
      release_reissued <= 1'b0;
      release_func     <= '0;
      return_valid     <= 1'b0;
      return_tag       <= '0;
      return_func      <= '0;
    end else begin
      release_pending  <= map_read;
      release_reissued <= reissued[free_slot] && !(alloc_q && (alloc_slot_q == free_slot));
      release_func     <= slot_free.func[FUNC_W-1:0];
      return_valid     <= release_pending;
      return_tag       <= tag_release_tag[TAG_W-1:0];
      return_func      <= release_func;
    end
  end

  assign tag_release_valid = release_pending;
  assign tag_release_tag   = MAX_TAG_IDX_W'(release_reissued ? reissue_map_tag : issue_map_tag);

  // Find charges ended by quarantine or return. A quarantined tag is always still charged, to
  // the function that the checker names (a_quar_owner), so the quarantine takes its owner from
  // the request and leaves the select of one of every tag's charge bits off the counts.
  assign quar_owner        = quar_q_func;
  assign return_owner      = tag_func[return_tag];
  assign quar_uncharge     = quar_q_valid;
  assign return_uncharge   = return_valid && charged[return_tag];

  // Update charge bits, function reset first and new charges last
  always_comb begin
    charged_d  = charged;
    tag_func_d = tag_func;
    if (clear_valid) begin
      for (int t = 0; t < TAGS; t++) begin
        if (tag_func[t] == clear_idx) begin
          charged_d[t] = 1'b0;
        end
      end
    end
    if (quar_q_valid) begin
      charged_d[quar_q_tag] = 1'b0;
    end
    if (return_valid) begin
      charged_d[return_tag] = 1'b0;
    end
    if (take_tag) begin
      charged_d[alloc_tag_at]  = 1'b1;
      tag_func_d[alloc_tag_at] = alloc_idx;
    end
    if (realloc_valid) begin
      charged_d[tag_head1]  = 1'b1;
      tag_func_d[tag_head1] = realloc_idx;
    end
  end

  // Update per-function counts
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      logic [QUOTA_W-1:0] kept;
      kept = func_tags_used[f];
      if (clear_valid && (clear_idx == FUNC_W'(f))) begin
        kept = '0;
      end else begin
        kept = kept - QUOTA_W'(quar_uncharge && (quar_owner == FUNC_W'(f)))
                    - QUOTA_W'(return_uncharge && (return_owner == FUNC_W'(f)));
      end
      func_tags_used_d[f] = kept + QUOTA_W'(take_tag && (alloc_idx == FUNC_W'(f)))
                                 + QUOTA_W'(realloc_valid && (realloc_idx == FUNC_W'(f)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged        <= '0;
      tag_func       <= '0;
      func_tags_used <= '0;
    end else begin
      charged        <= charged_d;
      tag_func       <= tag_func_d;
      func_tags_used <= func_tags_used_d;
    end
  end


`ifndef SYNTHESIS
  int   tags_out;
  logic index_in_range;

  assign tags_out = $countones(tags_in_use);

  // Check index bits above the build's range are zero
  always_comb begin
    index_in_range = 1'b1;
    if (alloc_valid && ((32'(alloc_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (alloc_valid && ((32'(alloc_slot_idx) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (alloc_valid && alloc_tag && ((32'(alloc_tag_idx) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (realloc_valid && ((32'(realloc_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (realloc_valid && ((32'(realloc_slot) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (slot_free_valid && ((32'(slot_free.slot) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (slot_free_valid && ((32'(slot_free.func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (quar_valid && ((32'(quar_tag) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (quar_valid && ((32'(quar_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (quar_end_valid && ((32'(quar_end_tag) >> TAG_W) != 0)) begin
      index_in_range = 1'b0;
    end
    if (func_free_valid && ((32'(func_free_func) >> FUNC_W) != 0)) begin
      index_in_range = 1'b0;
    end
  end

  logic counts_match;
  logic counts_underflow;

  // Check each count equals the tags charged to its function
  always_comb begin
    int charges[FUNCS];
    for (int f = 0; f < FUNCS; f++) begin
      charges[f] = 0;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (charged[t]) begin
        charges[tag_func[t]]++;
      end
    end
    counts_match = 1'b1;
    for (int f = 0; f < FUNCS; f++) begin
      if (int'(func_tags_used[f]) != charges[f]) begin
        counts_match = 1'b0;
      end
    end
  end

  // Check no count goes below zero
  always_comb begin
    counts_underflow = 1'b0;
    for (int f = 0; f < FUNCS; f++) begin
      int decrements;
      decrements = int'(quar_uncharge && (quar_owner == FUNC_W'(f))) +
          int'(return_uncharge && (return_owner == FUNC_W'(f)));
      if (!(clear_valid && (clear_idx == FUNC_W'(f))) &&
          (int'(func_tags_used[f]) < decrements)) begin
        counts_underflow = 1'b1;
      end
    end
  end

  a_fetch_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tag_fetch || tag_avail) && (!slot_fetch || slot_avail))
  else $error("gfr_tag_mgr: fetch without a free tag above the reserve or a free slot");

  // A read takes only a prefetched slot and tag, one that no function owns yet
  a_alloc_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> slots_in_use[alloc_slot_at] && !slot_owned[alloc_slot_at] &&
      !alloc_hit[alloc_slot_at] &&
      (!alloc_tag || (tags_in_use[alloc_tag_at] && !charged[alloc_tag_at])))
  else
    $error(
        "gfr_tag_mgr: read took slot %0d (in use %0b, owned %0b) or tag %0d (in use %0b, charged %0b) that was not prefetched",
        alloc_slot_at,
        slots_in_use[alloc_slot_at],
        slot_owned[alloc_slot_at] || alloc_hit[alloc_slot_at],
        alloc_tag_at,
        tags_in_use[alloc_tag_at],
        charged[alloc_tag_at]
    );

  a_slot_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid |-> slot_owned[free_slot] || alloc_hit[free_slot])
  else $error("gfr_tag_mgr: free of slot %0d, which no read holds", free_slot);

  a_realloc_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      realloc_valid |-> (alloc_hit[realloc_slot[TAG_W-1:0]] ? alloc_idx_q :
      slot_func[realloc_slot[TAG_W-1:0]]) == realloc_idx)
  else $error("gfr_tag_mgr: reissue for slot %0d names another function", realloc_slot);

  a_realloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) realloc_valid |-> realloc_avail)
  else $error("gfr_tag_mgr: realloc with no free tag");

  a_realloc_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      realloc_valid |-> slots_in_use[realloc_slot[TAG_W-1:0]] &&
      !(slot_free_valid && (free_slot == realloc_slot[TAG_W-1:0])))
  else $error("gfr_tag_mgr: realloc for a slot that is free or being freed");

  a_slot_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid |-> slots_in_use[free_slot])
  else $error("gfr_tag_mgr: free of a slot that is not in use");

  a_quar_live :
  assert property (@(posedge clk) disable iff (!rst_n) quar_q_valid |-> tags_in_use[quar_q_tag])
  else $error("gfr_tag_mgr: quarantine of a free tag");

  // A quarantine must reach a tag before any function free of its owner, so the tag is always
  // still charged, and to the function that the checker names
  a_quar_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      quar_q_valid |-> (charged[quar_q_tag] && (quar_q_func == tag_func[quar_q_tag])))
  else
    $error(
        "gfr_tag_mgr: quarantine names function %0d, tag %0d is charged to %0d",
        quar_q_func,
        quar_q_tag,
        tag_func[quar_q_tag]
    );

  a_quar_end_uncharged :
  assert property (@(posedge clk) disable iff (!rst_n)
      quar_end_q_valid |-> tags_in_use[quar_end_q_tag] && !charged[quar_end_q_tag])
  else $error("gfr_tag_mgr: quarantine end of tag %0d that is free or charged", quar_end_q_tag);

  a_no_double_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      (return_valid && quar_end_q_valid) |-> (return_tag != quar_end_q_tag))
  else $error("gfr_tag_mgr: tag %0d returned twice in one cycle", return_tag);

  a_quar_not_returning :
  assert property (@(posedge clk) disable iff (!rst_n)
      (return_valid && quar_q_valid) |-> (return_tag != quar_q_tag))
  else $error("gfr_tag_mgr: quarantine of tag %0d while it returns to the pool", return_tag);

  a_return_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_uncharge |-> (return_func == return_owner))
  else
    $error(
        "gfr_tag_mgr: slot free names function %0d, tag %0d is charged to %0d",
        return_func,
        return_tag,
        return_owner
    );

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_underflow)
  else $error("gfr_tag_mgr: per-function tag count underflow");

  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("gfr_tag_mgr: per-function tag count differs from the charged tags");

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_tags <= FREE_W'(TAGS)) && (int'(free_tags) == TAGS - tags_out))
  else $error("gfr_tag_mgr: free tag count %0d out of step with the pool", free_tags);

  // Track quarantined tags
  logic [TAGS-1:0] quarantined;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantined <= '0;
    end else begin
      if (quar_end_q_valid) begin
        quarantined[quar_end_q_tag] <= 1'b0;
      end
      if (quar_q_valid) begin
        quarantined[quar_q_tag] <= 1'b1;
      end
    end
  end

  a_bulk_not_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_bulk_mask & quarantined) == '0)
  else $error("gfr_tag_mgr: function free of a quarantined tag");

  a_bulk_tags_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bulk_tags) == $countones(tag_bulk_mask))
  else $error("gfr_tag_mgr: function free returns %0d tags, count says %0d",
              $countones(tag_bulk_mask), bulk_tags);

  // Check no tag or slot is returned twice in one cycle
  a_bulk_tag_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(return_valid && tag_bulk_mask[return_tag]) &&
      !(quar_end_q_valid && tag_bulk_mask[quar_end_q_tag]))
  else $error("gfr_tag_mgr: tag returned by a function free and by another path");

  a_bulk_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_free_valid && slot_bulk_mask[free_slot]))
  else $error("gfr_tag_mgr: slot %0d freed by a function free and by a slot free", free_slot);

  // Check no return of the function is under way when it is freed
  // A tag on its way back would be freed again one or two cycles later.
  a_free_after_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid |-> !(slot_free_valid && slot_free.free_tag &&
      slot_free.func[FUNC_W-1:0] == clear_idx) && !(release_pending && release_func == clear_idx) &&
      !(return_valid && return_func == clear_idx))
  else $error("gfr_tag_mgr: function %0d freed with a tag return under way", clear_idx);

  // Check a tag returned by a slot free is still charged
  a_return_charged :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> charged[return_tag])
  else $error("gfr_tag_mgr: slot free returns tag %0d, which is not charged", return_tag);

  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) index_in_range)
  else $error("gfr_tag_mgr: index above the build's range");
`endif

endmodule
