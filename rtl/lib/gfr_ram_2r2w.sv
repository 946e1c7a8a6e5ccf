// Two-read two-write RAM wrapper

module gfr_ram_2r2w
  import gfr_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned PORTS = 2,
    localparam int unsigned RAM_ADDR_W = clog2_min1(DEPTH)
) (
    input  logic                             clk,
    input  logic [PORTS-1:0]                 we,
    input  logic [PORTS-1:0][RAM_ADDR_W-1:0] waddr,
    input  logic [PORTS-1:0][     WIDTH-1:0] wdata,
    input  logic [PORTS-1:0]                 re,
    input  logic [PORTS-1:0][RAM_ADDR_W-1:0] raddr,
    output logic [PORTS-1:0][     WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    // Write the addressed words, never the same one from both ports
    always_ff @(posedge clk) begin
      for (int p = 0; p < PORTS; p++) begin
        if (we[p]) begin
          words[waddr[p]] <= wdata[p];
        end
      end
    end

    // Read by select, old word on a write to the same word, as the macros do
    for (genvar p = 0; p < PORTS; p++) begin : g_read
      always_ff @(posedge clk) begin
        if (re[p]) begin
          rdata[p] <= words[0];
          for (int i = 1; i < DEPTH; i++) begin
            if (raddr[p] == RAM_ADDR_W'(i)) begin
              rdata[p] <= words[i];
            end
          end
        end
      end
    end

  end else begin : g_banks
    // Split the live-value lookup at groups of 16 entries
    localparam int unsigned LIVE_LOW_W = (RAM_ADDR_W < 4) ? RAM_ADDR_W : 4;
    localparam int unsigned LIVE_GROUP_SIZE = 2 ** LIVE_LOW_W;
    localparam int unsigned LIVE_GROUPS = (DEPTH + LIVE_GROUP_SIZE - 1) / LIVE_GROUP_SIZE;
    localparam int unsigned LIVE_GROUP_W = clog2_min1(LIVE_GROUPS);

    logic [PORTS-1:0][PORTS-1:0][WIDTH-1:0] bank_rdata;
    logic [DEPTH-1:0]                       live;

    // One copy per write port and read port. Copy w, r holds every word that write port w wrote,
    // and read port r reads the copies of both write ports.
    for (genvar w = 0; w < PORTS; w++) begin : g_write
      for (genvar r = 0; r < PORTS; r++) begin : g_read
        gfr_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(DEPTH)
        ) u_bank (
            .clk  (clk),
            .we   (we[w]),
            .waddr(waddr[w]),
            .wdata(wdata[w]),
            .re   (re[r]),
            .raddr(raddr[r]),
            .rdata(bank_rdata[w][r])
        );
      end
    end

    // Record which write port wrote each word last. Like the data, the table is not reset,
    // because a word never written reads as garbage either way.
    always_ff @(posedge clk) begin
      for (int w = 0; w < PORTS; w++) begin
        if (we[w]) begin
          live[waddr[w]] <= (w != 0);
        end
      end
    end

    // The read address arrives late, so its low bits alone pick one entry of each group before the
    // read register, and the group is picked after it, beside the copies' read data. Both halves
    // sample the table at the read, so a read of a word being written sees the old entry and the
    // old word of that port's copy, and returns the old word.
    for (genvar r = 0; r < PORTS; r++) begin : g_live
      logic [LIVE_GROUP_SIZE-1:0] low_hot;
      logic [    LIVE_GROUPS-1:0] group_live;
      logic [    LIVE_GROUPS-1:0] group_live_q;
      logic [   LIVE_GROUP_W-1:0] group;
      logic [   LIVE_GROUP_W-1:0] group_q;
      logic                       live_bit;

      // Decode the low address bits
      always_comb begin
        low_hot = '0;
        low_hot[raddr[r][LIVE_LOW_W-1:0]] = 1'b1;
      end

      // Pick one entry of every group
      always_comb begin
        for (int g = 0; g < LIVE_GROUPS; g++) begin
          group_live[g] = 1'b0;
          for (int i = 0; i < LIVE_GROUP_SIZE; i++) begin
            if (g * LIVE_GROUP_SIZE + i < DEPTH) begin
              group_live[g] = group_live[g] | (low_hot[i] & live[g*LIVE_GROUP_SIZE+i]);
            end
          end
        end
      end

      assign group = LIVE_GROUP_W'(raddr[r] >> LIVE_LOW_W);

      always_ff @(posedge clk) begin
        if (re[r]) begin
          group_live_q <= group_live;
          group_q      <= group;
        end
      end

      // Pick the group and the copy
      assign live_bit = group_live_q[group_q];
      assign rdata[r] = live_bit ? bank_rdata[1][r] : bank_rdata[0][r];
    end
  end

`ifndef SYNTHESIS
  a_write_ports_apart :
  assert property (@(posedge clk) (we[0] && we[1]) |-> (waddr[0] != waddr[1]))
  else $error("gfr_ram_2r2w: both write ports at address %0d", waddr[0]);

  for (genvar p = 0; p < PORTS; p++) begin : g_range
    a_waddr_range :
    assert property (@(posedge clk) we[p] |-> (int'(waddr[p]) < DEPTH))
    else $error("gfr_ram_2r2w: write address %0d past depth %0d", waddr[p], DEPTH);

    a_raddr_range :
    assert property (@(posedge clk) re[p] |-> (int'(raddr[p]) < DEPTH))
    else $error("gfr_ram_2r2w: read address %0d past depth %0d", raddr[p], DEPTH);
  end
`endif

endmodule
