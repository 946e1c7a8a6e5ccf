// Reset synchronizer

module gfr_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic meta_n;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_n     <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      meta_n     <= 1'b1;
      rst_sync_n <= meta_n;
    end
  end

`ifndef SYNTHESIS
  a_reset_follows :
  assert property (@(posedge clk) !rst_n |-> (rst_sync_n !== 1'b1))
  else $error("gfr_rst_sync: synchronized reset released while reset is asserted");
`endif

endmodule
