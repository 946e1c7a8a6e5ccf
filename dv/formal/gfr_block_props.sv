// Block pool ownership properties

module gfr_block_props #(
    parameter int unsigned BLOCKS = 8,
    parameter int unsigned FUNC_W = 1,
    parameter int unsigned BLK_W  = 3
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             free_valid,
    input logic                    [                FUNC_W-1:0]             free_func,
    input logic                    [gfr_pkg::READ_BLOCKS_W-1:0]             free_nblocks,
    input gfr_pkg::gfr_block_row_t                                          free_row,
    input logic                    [                BLOCKS-1:0]             in_use,
    input logic                    [                BLOCKS-1:0]             owned,
    input logic                    [                BLOCKS-1:0][FUNC_W-1:0] owner
);

  // Check each block a read frees is allocated and owned by the read's function
  logic free_owned;

  always_comb begin
    free_owned = 1'b1;
    if (free_valid) begin
      for (int i = 0; i < gfr_pkg::MAX_READ_BLOCKS; i++) begin
        if (gfr_pkg::READ_BLOCKS_W'(i) < free_nblocks) begin
          if (!in_use[free_row[i][BLK_W-1:0]] || !owned[free_row[i][BLK_W-1:0]] ||
              (owner[free_row[i][BLK_W-1:0]] != free_func)) begin
            free_owned = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
`ifdef GFR_BLOCK_UNIT
  always_comb begin
    if (rst_n) begin
      p4_block_free_owned : assert (free_owned);
    end
  end
`endif
`else
  p4_block_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_owned)
  else $error("block freed that is free or owned by another function");
`endif

endmodule
