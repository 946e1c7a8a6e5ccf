// Top-level ingress and output properties

module gfr_top_props #(
    parameter int unsigned DATA_BYTES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic cpl_ready,

    // Output beats
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast,
    input logic [DATA_BYTES-1:0] m_axis_tkeep
);

  // Remember that initialization ended
  logic init_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else if (init_done) begin
      init_seen <= 1'b1;
    end
  end

  logic ready_held;

  assign ready_held = !init_seen || cpl_ready;

  // Place byte k of a descriptor in lane k mod DB, so only a last beat is partial, from lane 0 up
  logic beat_framed;

  assign beat_framed = !(m_axis_tvalid && m_axis_tready) ||
      (m_axis_tlast ? ((m_axis_tkeep & (m_axis_tkeep + DATA_BYTES'(1))) == '0) :
                      (m_axis_tkeep == '1));

`ifdef FORMAL
  // Proof form
  always_comb begin
    if (rst_n) begin
      p3_cpl_ready_held : assert (ready_held);
      p1_beat_framed : assert (beat_framed);
    end
  end
`else
  // Simulation form
  p3_cpl_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_seen |-> cpl_ready)
  else $error("completion ready dropped after initialization");

  p1_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_framed)
  else $error("output beat with TKEEP other than full, or on a last beat from lane 0 up");
`endif

endmodule
