// Two-channel time-walk measurement: walked pulses against a reference channel, before and after correction.
module tb_walk_measure;

  localparam int NUM_CHANNELS = 2;

  tw_tdc_env #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(384)
  ) env ();

  tdc_walk_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("walk"),
      .DEFAULT_BENCH("walk")
  ) walk ();

endmodule
