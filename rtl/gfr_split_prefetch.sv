// Splitter prefetch queue

module gfr_split_prefetch #(
    parameter  int unsigned WIDTH   = 9,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pool head
    input  logic             avail,
    input  logic [WIDTH-1:0] pool_head,
    output logic             fetch,

    // Splitter side
    input  logic             take,
    output logic             ready,
    output logic [WIDTH-1:0] head
);

  logic [  DEPTH-1:0][WIDTH-1:0] entry;
  logic [COUNT_W-1:0]            count;
  logic [COUNT_W-1:0]            kept;

  // Fetch on registered room only, so the pool's take stays off the splitter's decisions
  assign fetch = avail && (count < COUNT_W'(DEPTH));
  assign ready = count != '0;
  assign head  = entry[0];
  assign kept  = count - COUNT_W'(take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= kept + COUNT_W'(fetch);
    end
  end

  // Shift out the taken entry and append the fetched one
  always_ff @(posedge clk) begin
    if (take) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        entry[i] <= entry[i+1];
      end
    end
    if (fetch) begin
      entry[kept] <= pool_head;
    end
  end

`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready)
  else $error("gfr_split_prefetch: take from an empty queue");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("gfr_split_prefetch: queue past its depth");

  a_entries_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count == COUNT_W'(2)) |-> entry[0] != entry[1])
  else $error("gfr_split_prefetch: one pool entry queued twice");
`endif

endmodule
