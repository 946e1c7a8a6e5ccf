// Banked reorder buffer

module gfr_buffer
  import gfr_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter type bank_wr_t = gfr_bank_wr_t,
    localparam int unsigned DATA_BITS = CFG.data_bytes * 8,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned LANES = cfg_lanes(CFG),
    localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG)),
    localparam int unsigned BANK_W = $clog2(CFG.banks)
) (
    input logic clk,
    input logic rst_n,

    // Writes
    input  logic     [      1:0]                bwr_valid,
    input  bank_wr_t [      1:0]                bwr,
    input  logic     [      1:0][DATA_BITS-1:0] bwr_data,
    output logic     [BANKS-1:0]                bwr_done,

    // Writes that arrive in the next cycle
    input logic [1:0]             bwr_next_valid,
    input logic [1:0][BANK_W-1:0] bwr_next_bank,

    // Egress reads, one per bank
    input  logic [BANKS-1:0]                  brd_valid,
    input  logic [BANKS-1:0][BANK_ADDR_W-1:0] brd_addr,
    output logic [BANKS-1:0]                  brd_gnt,
    output logic [BANKS-1:0]                  brd_busy,
    output logic [BANKS-1:0]                  brd_rvalid,
    output logic [BANKS-1:0][  DATA_BITS-1:0] brd_data,
    output logic [BANKS-1:0][      LANES-1:0] brd_poison
);

  localparam int unsigned BEAT_ADDR_W = $clog2(cfg_buf_beats(CFG));
  localparam logic [MAX_LANES-1:0] BUS_LANES = MAX_LANES'((1 << LANES) - 1);

  logic [1:0][  BANK_W-1:0] write_bank;
  logic [1:0][BANK_ADDR_W-1:0] write_row;
  logic [1:0][   LANES-1:0] write_lanes;
  logic [1:0][   LANES-1:0] write_poison;

  // Split each write address into bank and row
  for (genvar i = 0; i < 2; i++) begin : g_port
    assign write_bank[i]   = bwr[i].addr[BANK_W-1:0];
    assign write_row[i]    = bwr[i].addr[BEAT_ADDR_W-1:BANK_W];
    assign write_lanes[i]  = bwr[i].lanes[LANES-1:0];
    assign write_poison[i] = bwr[i].poison[LANES-1:0];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [1:0] push;
    logic [1:0] push_next;

    assign push[0] = bwr_valid[0] && (write_bank[0] == BANK_W'(b));
    assign push[1] = bwr_valid[1] && (write_bank[1] == BANK_W'(b));
    assign push_next[0] = bwr_next_valid[0] && (bwr_next_bank[0] == BANK_W'(b));
    assign push_next[1] = bwr_next_valid[1] && (bwr_next_bank[1] == BANK_W'(b));

    gfr_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (push),
        .push_next  (push_next),
        .push_row   (write_row),
        .push_lanes (write_lanes),
        .push_poison(write_poison),
        .push_data  (bwr_data),
        .done       (bwr_done[b]),
        .rd_valid   (brd_valid[b]),
        .rd_row     (brd_addr[b]),
        .rd_gnt     (brd_gnt[b]),
        .rd_busy    (brd_busy[b]),
        .rd_rvalid  (brd_rvalid[b]),
        .rd_data    (brd_data[b]),
        .rd_poison  (brd_poison[b])
    );
  end

`ifndef SYNTHESIS
  initial begin
    a_banks :
    assert (BANK_W >= 1 && BANK_ADDR_W + BANK_W == BEAT_ADDR_W)
    else $error("gfr_buffer: banks must be a power of two, at least two");
  end

  // The writes shown a cycle ahead are the writes that arrive
  logic checks_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_armed <= 1'b0;
    end else begin
      checks_armed <= 1'b1;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_next_checks
    a_next_write :
    assert property (@(posedge clk) disable iff (!rst_n) checks_armed |-> (bwr_valid[i] == $past(
        bwr_next_valid[i]
    )) && (!bwr_valid[i] || (write_bank[i] == $past(
        bwr_next_bank[i]
    ))))
    else $error("gfr_buffer: write on port %0d differs from the write shown a cycle ahead", i);
  end

  for (genvar i = 0; i < 2; i++) begin : g_port_checks
    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        bwr_valid[i] |-> ((bwr[i].addr >> BEAT_ADDR_W) == '0))
    else $error("gfr_buffer: write address %0h past the buffer", bwr[i].addr);

    a_lanes_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        bwr_valid[i] |-> (((bwr[i].lanes | bwr[i].poison) & ~BUS_LANES) == '0))
    else $error("gfr_buffer: write lanes past the bus");

    a_write_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) bwr_valid[i] |-> (write_lanes[i] != '0))
    else $error("gfr_buffer: write with no lane");

    a_poison_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        bwr_valid[i] |-> ((write_poison[i] & ~write_lanes[i]) == '0))
    else $error("gfr_buffer: poison outside the written lanes");
  end
`endif

endmodule
