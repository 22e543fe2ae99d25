// Clock gate taken as a wire for the single-clock proofs.
module tw_clock_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_test_mode,
    input  logic i_enable,
    output logic o_clk
);

  // The RAM models act only on their select, which is the gate's enable, so
  // a macro behind an open gate behaves as one behind a closed gate would.
  logic unused;
  assign unused = i_rst_n ^ i_test_mode ^ i_enable;
  assign o_clk  = i_clk;

endmodule
