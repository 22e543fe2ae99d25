// Clock gate wrapper, behavioral model for simulation and lint.
module tw_clock_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_test_mode,
    input  logic i_enable,
    output logic o_clk
);

  logic enable_latched;

  // The gate is forced open while reset is asserted because the reset is
  // synchronous and must reach every gated register.
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable | i_test_mode | ~i_rst_n;
    end
  end

  assign o_clk = i_clk & enable_latched;

endmodule
