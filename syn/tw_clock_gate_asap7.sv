// Clock gate wrapper mapped to the ASAP7 integrated clock gate cell.
module tw_clock_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_test_mode,
    input  logic i_enable,
    output logic o_clk
);

  logic enable_open;

  // Reset forces the gate open so that the synchronous reset reaches every
  // gated register. Test mode goes in through the enable, not the cell's
  // scan enable, to keep one path through the latch.
  assign enable_open = i_enable | i_test_mode | ~i_rst_n;

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (enable_open),
      .SE  (1'b0),
      .GCLK(o_clk)
  );

endmodule
