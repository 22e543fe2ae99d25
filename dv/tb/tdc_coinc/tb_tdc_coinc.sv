// Top-level testbench of the coincidence trigger on eight channels: the
// environment and the tests of tdc_coinc_tests.sv, which reach it as "env".
module tb_tdc_coinc;

  tw_tdc_env #(.NUM_CHANNELS(8)) env ();
  tdc_coinc_tests #(.NUM_CHANNELS(8)) bench ();

endmodule
