// Show-ahead FIFO

module gfr_fifo
  import gfr_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = clog2_min1(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   din,
    input  logic               pop,
    output T                   dout,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  T                 entries   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             do_push;
  logic             do_pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // Qualify requests
  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  // Move pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (do_pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (do_push) begin
      entries[write_ptr] <= din;
    end
  end

  // Select the head entry
  always_comb begin
    dout = entries[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (read_ptr == PTR_W'(i)) begin
        dout = entries[i];
      end
    end
  end

  // Drive flags
  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("gfr_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("gfr_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("gfr_fifo: count past depth");
`endif

endmodule
