// Completion space properties

module gfr_space_props
  import gfr_pkg::*;
#(
    parameter  int unsigned DATA_BYTES = 32,
    localparam int unsigned BEAT_OFF_W = $clog2(DATA_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // Completion at the head of its packet, and the read it names
    input logic                    chk_head,
    input logic                    cur_active,
    input logic                    cur_fresh,
    input logic [  READ_LEN_W-1:0] ctx_length,
    input logic [LOWER_ADDR_W-1:0] ctx_addr_lo,
    input logic [  READ_LEN_W-1:0] prior_remaining,
    input logic [  READ_LEN_W-1:0] remaining,

    // Outcome
    input logic                     cpl_touch,
    input logic    [READ_LEN_W-1:0] upd_remaining,
    input logic                     cpl_cw_valid,
    input gfr_cw_t                  cpl_cw
);

  // Keep a read's stored byte count within its length
  logic progress_held;
  logic write_in_read;
  logic progress_falls;

  assign progress_held = !chk_head || !cur_active || cur_fresh || (prior_remaining <= ctx_length);

  // Place every byte of an accepted or ended completion inside the read, counted from the lane of
  // its first host beat
  assign write_in_read = !(chk_head && cpl_cw_valid) ||
      ((32'(cpl_cw.host_off) + 32'(cpl_cw.bytes)) <=
       (32'(ctx_addr_lo[BEAT_OFF_W-1:0]) + 32'(ctx_length)));
  assign progress_falls = !(chk_head && cpl_touch) || (upd_remaining <= remaining);

`ifdef FORMAL
`ifdef GFR_SPACE_UNIT
  always_comb begin
    if (rst_n) begin
      space_progress_held : assume (progress_held);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      p3_space_progress_held : assert (progress_held);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      p3_write_in_read : assert (write_in_read);
      p3_progress_falls : assert (progress_falls);
    end
  end
`else
  p3_space_progress_held :
  assert property (@(posedge clk) disable iff (!rst_n) progress_held)
  else $error("stored byte count %0d above the read length %0d", prior_remaining, ctx_length);

  p3_write_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_in_read)
  else $error("completion bytes %0d at %0d run past the read", cpl_cw.bytes, cpl_cw.host_off);

  p3_progress_falls :
  assert property (@(posedge clk) disable iff (!rst_n) progress_falls)
  else $error("byte count of a read rose from %0d to %0d", remaining, upd_remaining);
`endif

endmodule
