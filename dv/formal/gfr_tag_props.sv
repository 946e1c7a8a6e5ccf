// Tag lifecycle properties

module gfr_tag_props #(
    parameter  int unsigned TAGS   = 8,
    parameter  int unsigned FUNCS  = 2,
    localparam int unsigned TAG_W  = $clog2(TAGS),
    localparam int unsigned FUNC_W = (FUNCS > 1) ? $clog2(FUNCS) : 1,
    // Cycles from a function reset's start to its doom in the tag table: one to enter the reset
    // sequence, one for each function ahead of it at the event port, one to the checker, one to
    // take the doom and one to the event stage
    localparam int unsigned DOOM_BOUND = FUNCS + 3,
    localparam int unsigned AGE_W = $clog2(DOOM_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,

    // Tag manager
    input logic [  TAGS-1:0]             tags_in_use,
    input logic [  TAGS-1:0]             pool_release,
    input logic                          slot_take_valid,
    input logic [ TAG_W-1:0]             slot_take,
    input logic                          take_valid,
    input logic [ TAG_W-1:0]             take_tag,
    input logic [FUNC_W-1:0]             take_func,
    input logic                          retake_valid,
    input logic [ TAG_W-1:0]             retake_tag,
    input logic [FUNC_W-1:0]             retake_func,
    input logic [ TAG_W-1:0]             retake_slot,
    input logic                          slot_free_valid,
    input logic [ TAG_W-1:0]             slot_free_slot,
    input logic [FUNC_W-1:0]             slot_free_func,
    input logic                          slot_free_tag,
    input logic [  TAGS-1:0][FUNC_W-1:0] slot_func,
    input logic [  TAGS-1:0]             alloc_hit,
    input logic [FUNC_W-1:0]             alloc_func,
    input logic                          mgr_release_valid,
    input logic [ TAG_W-1:0]             mgr_release_tag,
    input logic                          quar_valid,
    input logic [ TAG_W-1:0]             quar_tag,
    input logic                          quar_end_valid,
    input logic [ TAG_W-1:0]             quar_end_tag,
    input logic                          func_free_valid,
    input logic [FUNC_W-1:0]             func_free_func,

    // Function reset start and its doom
    input logic [ FUNCS-1:0] reset_start,
    input logic              doom_valid,
    input logic [FUNC_W-1:0] doom_func,

    // Checker tag table
    input logic [  TAGS-1:0] check_active,
    input logic [  TAGS-1:0] check_quarantined,
    input logic [  TAGS-1:0] check_received,
    input logic [  TAGS-1:0] check_doomed,
    input logic [FUNC_W-1:0] check_func       [TAGS],
    input logic              iss_valid,
    input logic [ TAG_W-1:0] iss_tag,
    input logic [FUNC_W-1:0] iss_func,
    input logic              iss_received,
    input logic              iss_doomed,
    input logic              rel_valid,
    input logic [ TAG_W-1:0] rel_tag,
    input logic              free_valid,
    input logic [FUNC_W-1:0] free_func,
    input logic              ev_quarantine,
    input logic              ev_free,
    input logic [ TAG_W-1:0] ev_tag,
    input logic              cpl_received,
    input logic              cpl_free,
    input logic [ TAG_W-1:0] chk_tag
);

  // Follow tags taken from the pool and not yet issued to the checker, and the tag that each
  // slot owns until the tag is quarantined or the slot is freed
  logic [TAGS-1:0]             taken;
  logic [TAGS-1:0][FUNC_W-1:0] taken_func;
  logic [TAGS-1:0]             slot_owns;
  logic [TAGS-1:0][ TAG_W-1:0] slot_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken      <= '0;
      taken_func <= '0;
      slot_owns  <= '0;
      slot_tag   <= '0;
    end else begin
      taken <= taken & ~pool_release & ~(iss_valid ? TAGS'(1) << iss_tag : '0);
      for (int unsigned s = 0; s < TAGS; s++) begin
        if (ev_quarantine && (slot_tag[s] == ev_tag)) begin
          slot_owns[s] <= 1'b0;
        end
      end
      if (slot_free_valid) begin
        slot_owns[slot_free_slot] <= 1'b0;
      end
      if (take_valid) begin
        taken[take_tag]      <= 1'b1;
        taken_func[take_tag] <= take_func;
      end
      if (retake_valid) begin
        taken[retake_tag]      <= 1'b1;
        taken_func[retake_tag] <= retake_func;
        slot_tag[retake_slot]  <= retake_tag;
        slot_owns[retake_slot] <= 1'b1;
      end
      if (slot_take_valid) begin
        slot_tag[slot_take]  <= take_tag;
        slot_owns[slot_take] <= take_valid;
      end
    end
  end

  // Register the updates that cross between the two units
  logic              mgr_release_q;
  logic [ TAG_W-1:0] mgr_release_tag_q;
  logic              func_free_q;
  logic [FUNC_W-1:0] func_free_func_q;
  logic              quar_q;
  logic [ TAG_W-1:0] quar_tag_q;
  logic              quar_end_q;
  logic [ TAG_W-1:0] quar_end_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgr_release_q     <= 1'b0;
      mgr_release_tag_q <= '0;
      func_free_q       <= 1'b0;
      func_free_func_q  <= '0;
      quar_q            <= 1'b0;
      quar_tag_q        <= '0;
      quar_end_q        <= 1'b0;
      quar_end_tag_q    <= '0;
    end else begin
      mgr_release_q     <= mgr_release_valid;
      mgr_release_tag_q <= mgr_release_tag;
      func_free_q       <= func_free_valid;
      func_free_func_q  <= func_free_func;
      quar_q            <= ev_quarantine;
      quar_tag_q        <= ev_tag;
      quar_end_q        <= ev_free || cpl_free;
      quar_end_tag_q    <= cpl_free ? chk_tag : ev_tag;
    end
  end

  // Follow each function from its reset start to its doom, and from its doom to its free
  logic [FUNCS-1:0]            doom_waiting;
  logic [FUNCS-1:0][AGE_W-1:0] doom_age;
  logic [FUNCS-1:0]            doom_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doom_waiting <= '0;
      doom_age     <= '0;
      doom_passed  <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        if (doom_valid && (doom_func == FUNC_W'(f))) begin
          doom_waiting[f] <= 1'b0;
          doom_passed[f]  <= 1'b1;
        end else if (reset_start[f]) begin
          doom_waiting[f] <= 1'b1;
          doom_age[f]     <= '0;
        end else if (doom_waiting[f] && (doom_age[f] <= AGE_W'(DOOM_BOUND))) begin
          doom_age[f] <= doom_age[f] + AGE_W'(1);
        end
        if (free_valid && (free_func == FUNC_W'(f))) begin
          doom_passed[f] <= 1'b0;
        end
      end
    end
  end

  // Links between the tag manager and the checker
  logic release_linked;
  logic free_linked;
  logic quar_linked;
  logic quar_end_linked;
  logic quar_waiting;
  logic issue_taken;
  logic slot_free_done;
  logic slot_free_owner;
  logic reset_drained;
  logic reset_doom_soon;
  logic reset_issue_doomed;

  always_comb begin
    logic [TAG_W-1:0] freed;
    release_linked = (rel_valid == mgr_release_q) && (!rel_valid || (rel_tag == mgr_release_tag_q));
    free_linked = (free_valid == func_free_q) && (!free_valid || (free_func == func_free_func_q));
    quar_linked = (quar_valid == quar_q) && (!quar_valid || (quar_tag == quar_tag_q));
    quar_end_linked = (quar_end_valid == quar_end_q) &&
        (!quar_end_valid || (quar_end_tag == quar_end_tag_q));
    quar_waiting = !ev_quarantine || (check_active[ev_tag] && !check_received[ev_tag] &&
        !(cpl_received && (chk_tag == ev_tag)));
    issue_taken = !iss_valid || (taken[iss_tag] && (iss_func == taken_func[iss_tag]));

    // A slot frees only a tag that it still owns and that has all its bytes, so no expiry can
    // quarantine the tag on its way back to the pool
    freed = slot_tag[slot_free_slot];
    slot_free_done = !(slot_free_valid && slot_free_tag) ||
        (slot_owns[slot_free_slot] && check_active[freed] && check_received[freed]);

    // Name the slot's owner on a slot free, which the manager takes from the registered
    // allocation in the cycle after it
    slot_free_owner = !slot_free_valid || (slot_free_func ==
        (alloc_hit[slot_free_slot] ? alloc_func : slot_func[slot_free_slot]));

    // Free a function only once its sweep is over and its reads left have all their bytes, and
    // issue none of its reads around the free
    reset_drained = 1'b1;
    if (func_free_valid) begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (check_active[t] && (check_func[t] == func_free_func) && !check_received[t]) begin
          reset_drained = 1'b0;
        end
      end
      if (iss_valid && (iss_func == func_free_func)) begin
        reset_drained = 1'b0;
      end
    end
    if (free_valid && iss_valid && (iss_func == free_func)) begin
      reset_drained = 1'b0;
    end

    // Doom a function's tags within DOOM_BOUND cycles of its reset start, whatever the splitter
    // still holds, and issue a read of the function from its doom to its free only doomed or
    // expecting no bytes. Together they stop the function's tags taking completions soon after
    // the register write.
    reset_doom_soon = 1'b1;
    for (int unsigned f = 0; f < FUNCS; f++) begin
      if (doom_waiting[f] && (doom_age[f] >= AGE_W'(DOOM_BOUND))) begin
        reset_doom_soon = 1'b0;
      end
    end
    reset_issue_doomed = !iss_valid || iss_received || iss_doomed ||
        !(doom_passed[iss_func] || (doom_valid && (doom_func == iss_func)));
  end

  // Every tag of a function past its doom that still expects bytes is doomed
  logic reset_tags_doomed;

  always_comb begin
    reset_tags_doomed = 1'b1;
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (check_active[t] && !check_received[t] && doom_passed[check_func[t]] &&
          !check_doomed[t]) begin
        reset_tags_doomed = 1'b0;
      end
    end
  end

  // Keep a tag live in the checker in use in the pool, and issue only free tags
  logic live_owned;
  logic issue_free;

  assign live_owned = ((check_active | check_quarantined) & ~tags_in_use) == '0;
  assign issue_free = !iss_valid || (rel_valid && (rel_tag == iss_tag)) ||
      (!check_active[iss_tag] && !check_quarantined[iss_tag]);

`ifdef FORMAL
`ifdef GFR_TAGS_UNIT
  // The tags harness assumes the slot free's owner itself. Assumed here as well, the same rule
  // slowed its induction more than threefold. The function reset rules are checked at the top
  // only, because with them the tags job's induction did not finish within 2,700 s.
  always_comb begin
    if (rst_n) begin
      tags_release_linked : assume (release_linked);
      tags_free_linked : assume (free_linked);
      tags_quar_linked : assume (quar_linked);
      tags_quar_end_linked : assume (quar_end_linked);
      tags_quar_waiting : assume (quar_waiting);
      tags_issue_taken : assume (issue_taken);
      tags_slot_free_done : assume (slot_free_done);
      tags_reset_drained : assume (reset_drained);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p2_tags_release_linked : assert (release_linked);
      p2_tags_free_linked : assert (free_linked);
      p2_tags_quar_linked : assert (quar_linked);
      p2_tags_quar_end_linked : assert (quar_end_linked);
      p2_tags_quar_waiting : assert (quar_waiting);
      p2_tags_issue_taken : assert (issue_taken);
      p2_tags_slot_free_done : assert (slot_free_done);
      p2_tags_slot_free_owner : assert (slot_free_owner);
      p2_tags_reset_drained : assert (reset_drained);
      p2_tags_reset_doom_soon : assert (reset_doom_soon);
      p2_tags_reset_issue_doomed : assert (reset_issue_doomed);
      p2_reset_tags_doomed : assert (reset_tags_doomed);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      p2_live_tag_owned : assert (live_owned);
      p2_issue_free_tag : assert (issue_free);
    end
  end
`else
  p2_tags_release_linked :
  assert property (@(posedge clk) disable iff (!rst_n) release_linked)
  else $error("checker release out of step with the tag manager");

  p2_tags_free_linked :
  assert property (@(posedge clk) disable iff (!rst_n) free_linked)
  else $error("checker function free out of step with the tag manager");

  p2_tags_quar_linked :
  assert property (@(posedge clk) disable iff (!rst_n) quar_linked)
  else $error("tag manager quarantine out of step with the checker");

  p2_tags_quar_end_linked :
  assert property (@(posedge clk) disable iff (!rst_n) quar_end_linked)
  else $error("tag manager quarantine end out of step with the checker");

  p2_tags_quar_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) quar_waiting)
  else $error("tag %0d quarantined while not waiting for bytes", ev_tag);

  p2_tags_issue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) issue_taken)
  else $error("tag %0d issued to the checker without being taken from the pool", iss_tag);

  p2_tags_slot_free_done :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_done)
  else $error("slot %0d frees a tag that is not active with all its bytes", slot_free_slot);

  p2_tags_slot_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_owner)
  else
    $error(
        "slot %0d freed for function %0d, which does not own it", slot_free_slot, slot_free_func
    );

  p2_tags_reset_drained :
  assert property (@(posedge clk) disable iff (!rst_n) reset_drained)
  else $error("function %0d freed with a read still waiting for bytes", func_free_func);

  p2_tags_reset_doom_soon :
  assert property (@(posedge clk) disable iff (!rst_n) reset_doom_soon)
  else $error("function reset doom more than %0d cycles after its start", DOOM_BOUND);

  p2_tags_reset_issue_doomed :
  assert property (@(posedge clk) disable iff (!rst_n) reset_issue_doomed)
  else $error("read of function %0d issued live after its reset doom", iss_func);

  p2_reset_tags_doomed :
  assert property (@(posedge clk) disable iff (!rst_n) reset_tags_doomed)
  else $error("tag of a function past its reset doom still takes completions");

  p2_live_tag_owned :
  assert property (@(posedge clk) disable iff (!rst_n) live_owned)
  else $error("tag live in the checker but free in the tag pool");

  p2_issue_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue_free)
  else $error("tag issued while a completion for it can still be accepted");
`endif

endmodule
