// Clock-gating testbench at the top level on eight channels: the environment
// and the tests of tdc_power_tests.sv, which reach it as "env".
module tb_tdc_power;

  tw_tdc_env #(
      .NUM_CHANNELS(8),
      .NUM_TAPS(384)
  ) env ();
  tdc_power_tests #(.NUM_CHANNELS(8)) bench ();

endmodule
