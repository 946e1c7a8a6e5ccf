// Buffer writer testbench release rule

package tb_writer_pkg;
  import gfr_pkg::*;

  // Entries that leave the report queue in a cycle, given its two oldest: the head once it is
  // ready, and the entry behind it with the head when that one is ready too, the two naming
  // different slots or one of them a fence, and not both fences. Two completion reports of one
  // slot leave together as one merged report.
  function automatic void release_due(
      input bit head_present, input bit head_ready, input logic [1:0] head_kind,
      input int head_slot, input bit second_present, input bit second_ready,
      input logic [1:0] second_kind, input int second_slot, output int count, output bit merged,
      output bit held_slot, output bit held_fence);
    count      = 0;
    merged     = 1'b0;
    held_slot  = 1'b0;
    held_fence = 1'b0;
    if (!head_present || !head_ready) begin
      return;
    end
    count = 1;
    if (!second_present || !second_ready) begin
      return;
    end
    if (head_kind == RPT_FENCE && second_kind == RPT_FENCE) begin
      held_fence = 1'b1;
    end else if (head_kind != RPT_FENCE && second_kind != RPT_FENCE && head_slot == second_slot)
        begin
      if (head_kind == RPT_BYTES && second_kind == RPT_BYTES) begin
        count  = 2;
        merged = 1'b1;
      end else begin
        held_slot = 1'b1;
      end
    end else begin
      count = 2;
    end
  endfunction

endpackage
