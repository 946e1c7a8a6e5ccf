// Bank write-queue properties

module gfr_bank_props #(
    parameter int unsigned MARK    = 2,
    parameter int unsigned DEPTH   = 3,
    parameter int unsigned COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] push,
    input logic               done,
    input logic [COUNT_W-1:0] queue_count,
    input logic [COUNT_W-1:0] fill_slot
);

  // Track writes received beyond one a cycle, over the worst window ending now
  logic [2:0] excess;
  logic [2:0] excess_next;
  logic       rate_ok;
  logic       no_overflow;
  logic       bound_ok;

  assign excess_next = ((excess + 3'(push[0]) + 3'(push[1])) > 3'd1) ?
      excess + 3'(push[0]) + 3'(push[1]) - 3'd1 : 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess <= '0;
    end else begin
      excess <= excess_next;
    end
  end

  assign rate_ok     = excess_next <= 3'd1;
  assign no_overflow = (int'(fill_slot) + int'(push[0]) + int'(push[1])) <= DEPTH;
  assign bound_ok    = int'(queue_count) <= MARK + int'(excess);

`ifdef FORMAL
  // Proof form, the writer's rate is an assumption of the unit proof
`ifdef GFR_BANK_UNIT
  always_comb begin
    if (rst_n) begin
      bank_writer_rate : assume (rate_ok);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p3_bank_writer_rate : assert (rate_ok);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      p3_bank_no_overflow : assert (no_overflow);
      p3_bank_bound : assert (bound_ok);
    end
  end
`else
  // Simulation form
  p3_bank_writer_rate :
  assert property (@(posedge clk) disable iff (!rst_n) rate_ok)
  else $error("bank received more than one write a cycle over a window, plus one");

  p3_bank_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) no_overflow)
  else $error("bank write queue overflow");

  p3_bank_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("bank write queue above the mark plus the writer's excess");
`endif

endmodule
