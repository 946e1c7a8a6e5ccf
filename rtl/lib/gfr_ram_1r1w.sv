// One-read one-write RAM wrapper

module gfr_ram_1r1w
  import gfr_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned RAM_ADDR_W = clog2_min1(DEPTH)
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [RAM_ADDR_W-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [RAM_ADDR_W-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Candidate macros, in order of preference on equal cost
  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_KINDS = 3;

  // Each tile is charged a fixed area for its halo and pin fan-out, so that a tie in bit area
  // goes to fewer, larger macros.
  localparam longint unsigned TILE_OVERHEAD = 100_000;

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      MACRO_64X64: return 64;
      MACRO_32X46: return 32;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      MACRO_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // Area in thousandths of a square micron, from the Liberty files
  function automatic longint unsigned macro_area(input int unsigned kind);
    case (kind)
      MACRO_64X64: return 229_324;
      MACRO_32X46: return 82_413;
      default: return 275_188;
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
      if (we) begin
        words[waddr] <= wdata;
      end
    end

    // Read by select, so an address past the depth reads word 0. A read of the word being
    // written returns the old word, as the macros do.
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= words[0];
        for (int i = 1; i < DEPTH; i++) begin
          if (raddr == RAM_ADDR_W'(i)) begin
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

    logic [FULL_ADDR_W-1:0] full_waddr;
    logic [FULL_ADDR_W-1:0] full_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] last_read_row;
    logic [  PAD_WIDTH-1:0] pad_wdata;
    logic [  PAD_WIDTH-1:0] row_rdata     [ROWS];

    // Widen addresses and data to whole tiles
    always_comb begin
      full_waddr = '0;
      full_waddr[RAM_ADDR_W-1:0] = waddr;
      full_raddr = '0;
      full_raddr[RAM_ADDR_W-1:0] = raddr;
      pad_wdata = '0;
      pad_wdata[WIDTH-1:0] = wdata;
    end

    // Split addresses into row and tile address
    assign tile_waddr = full_waddr[TILE_ADDR_W-1:0];
    assign tile_raddr = full_raddr[TILE_ADDR_W-1:0];
    assign write_row  = full_waddr[TILE_ADDR_W+:ROW_W];
    assign read_row   = full_raddr[TILE_ADDR_W+:ROW_W];

    // Remember the row of the last read
    always_ff @(posedge clk) begin
      if (re) begin
        last_read_row <= read_row;
      end
    end

    // Select the row of the last read
    always_comb begin
      rdata = row_rdata[0][WIDTH-1:0];
      for (int r = 1; r < ROWS; r++) begin
        if (last_read_row == ROW_W'(r)) begin
          rdata = row_rdata[r][WIDTH-1:0];
        end
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_we;
      logic tile_re;

      assign tile_we = we && (write_row == ROW_W'(r));
      assign tile_re = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (KIND == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (pad_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> (int'(waddr) < DEPTH))
  else $error("gfr_ram_1r1w: write address %0d past depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> (int'(raddr) < DEPTH))
  else $error("gfr_ram_1r1w: read address %0d past depth %0d", raddr, DEPTH);
`endif

endmodule
