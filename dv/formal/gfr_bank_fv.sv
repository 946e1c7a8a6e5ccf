// Bank proof harness

module gfr_bank_fv
  import gfr_pkg::*;
#(
    localparam gfr_cfg_t    CFG       = GFR_CFG_FORMAL,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned LANES     = cfg_lanes(CFG),
    localparam int unsigned ROW_W     = $clog2(cfg_bank_beats(CFG))
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [      1:0]                push_next,
    input logic [      1:0][    ROW_W-1:0] push_row,
    input logic [      1:0][    LANES-1:0] push_lanes,
    input logic [      1:0][    LANES-1:0] push_poison,
    input logic [      1:0][DATA_BITS-1:0] push_data,
    input logic                            rd_valid,
    input logic [ROW_W-1:0]                rd_row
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

  // Deliver each cycle's writes as they were shown a cycle ahead, as the writer's register does
  logic [1:0] push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push <= '0;
    end else begin
      push <= push_next;
    end
  end

  gfr_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_next  (push_next),
      .push_row   (push_row),
      .push_lanes (push_lanes),
      .push_poison(push_poison),
      .push_data  (push_data),
      .done       (),
      .rd_valid   (rd_valid),
      .rd_row     (rd_row),
      .rd_gnt     (),
      .rd_busy    (),
      .rd_rvalid  (),
      .rd_data    (),
      .rd_poison  ()
  );

endmodule
