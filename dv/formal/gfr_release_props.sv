// Release progress property

module gfr_release_props #(
    parameter int unsigned STREAMS    = 2,
    parameter int unsigned STREAM_W   = 1,
    parameter int unsigned IDLE_LIMIT = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ STREAMS-1:0] stream_ready,
    input logic                out_free,
    input logic                grant_fire
);

  // Count cycles in which a ready stream waits at a free output and nothing is granted
  logic [STREAMS-1:0][4:0] idle;
  logic                    within_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (grant_fire || !stream_ready[s]) begin
          idle[s] <= '0;
        end else if (out_free && (idle[s] != 5'd31)) begin
          idle[s] <= idle[s] + 5'd1;
        end
      end
    end
  end

  always_comb begin
    within_bound = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      if (int'(idle[s]) > IDLE_LIMIT) begin
        within_bound = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Proof form
  always_comb begin
    if (rst_n) begin
      p5_grant_bound : assert (within_bound);
    end
  end
`else
  // Simulation form
  p5_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n) within_bound)
  else $error("ready stream waited past %0d idle cycles for a grant", IDLE_LIMIT);
`endif

endmodule
