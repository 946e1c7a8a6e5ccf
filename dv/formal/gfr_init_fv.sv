// Initialization state check

module gfr_init_fv (
    input clk
);

  // Count cycles from the start of reset
  reg [5:0] step = 6'd0;

  always @(posedge clk) begin
    if (step != 6'd63) begin
      step <= step + 6'd1;
    end
  end

  // Compare the design from reset with the planted start. The other inputs of the comparison
  // are left open, so they are free in every cycle.
  wire trigger;

  gfr_init_miter u_miter (
      .in_clk (clk),
      .trigger(trigger)
  );

  always @* begin
    if (step == `GFR_INIT_STEPS) begin
`ifdef GFR_INIT_READ
      init_read_planted : assert (!trigger);
`else
      init_state_planted : assert (!trigger);
`endif
    end
  end

endmodule
