// Free pool proof harness

module gfr_pool_fv #(
    localparam int unsigned ENTRIES     = 8,
    localparam int unsigned QUEUE_DEPTH = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] release_mask,
    input logic               take0,
    input logic               take1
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

  gfr_free_pool #(
      .ENTRIES    (ENTRIES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_mask(release_mask),
      .take0       (take0),
      .take1       (take1),
      .head0       (),
      .head1       (),
      .queued      (),
      .queued_next (),
      .in_use      ()
  );

endmodule
