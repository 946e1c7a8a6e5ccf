// Single-port RAM wrapper

module gfr_ram_sp
  import gfr_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned RAM_ADDR_W = clog2_min1(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [RAM_ADDR_W-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Candidate macros, in order of preference on equal cost
  localparam int unsigned MACRO_256X256 = 0;
  localparam int unsigned MACRO_64X256 = 1;
  localparam int unsigned MACRO_2048X39 = 2;
  localparam int unsigned MACRO_256X32 = 3;
  localparam int unsigned MACRO_128X64 = 4;
  localparam int unsigned MACRO_KINDS = 5;

  // Each tile is charged a fixed area for its halo and pin fan-out, so that a tie in bit area
  // goes to fewer, larger macros (1024-bit buffer banks take four 256x256 macros).
  localparam longint unsigned TILE_OVERHEAD = 100_000;

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      MACRO_64X256: return 64;
      MACRO_2048X39: return 2048;
      MACRO_128X64: return 128;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      MACRO_2048X39: return 39;
      MACRO_256X32: return 32;
      MACRO_128X64: return 64;
      default: return 256;
    endcase
  endfunction

  // Area in thousandths of a square micron, from the Liberty files
  function automatic longint unsigned macro_area(input int unsigned kind);
    case (kind)
      MACRO_64X256: return 1_517_411;
      MACRO_2048X39: return 3_353_857;
      MACRO_256X32: return 343_985;
      MACRO_128X64: return 343_985;
      default: return 2_751_883;
    endcase
  endfunction

  function automatic longint unsigned macro_cost(input int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return 64'(rows * cols) * (macro_area(kind) + TILE_OVERHEAD);
  endfunction

  function automatic int unsigned cheapest_macro();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (macro_cost(kind) < macro_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    // Write the addressed word
    always_ff @(posedge clk) begin
      if (ce && we) begin
        words[addr] <= wdata;
      end
    end

    // Read by select, so an address past the depth reads word 0
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= words[0];
        for (int i = 1; i < DEPTH; i++) begin
          if (addr == RAM_ADDR_W'(i)) begin
            rdata <= words[i];
          end
        end
      end
    end

  end else begin : g_macros
    localparam int unsigned KIND = cheapest_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = clog2_min1(ROWS);
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] read_row;
    logic [  PAD_WIDTH-1:0] pad_wdata;
    logic [  PAD_WIDTH-1:0] row_rdata [ROWS];

    // Widen address and data to whole tiles
    always_comb begin
      full_addr = '0;
      full_addr[RAM_ADDR_W-1:0] = addr;
      pad_wdata = '0;
      pad_wdata[WIDTH-1:0] = wdata;
    end

    // Split the address into row and tile address
    assign tile_addr = full_addr[TILE_ADDR_W-1:0];
    assign row       = full_addr[TILE_ADDR_W+:ROW_W];

    // Remember the row of the last read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_row <= row;
      end
    end

    // Select the row of the last read
    always_comb begin
      rdata = row_rdata[0][WIDTH-1:0];
      for (int r = 1; r < ROWS; r++) begin
        if (read_row == ROW_W'(r)) begin
          rdata = row_rdata[r][WIDTH-1:0];
        end
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = ce && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) ce |-> (int'(addr) < DEPTH))
  else $error("gfr_ram_sp: address %0d past depth %0d", addr, DEPTH);
`endif

endmodule
