// Top-level testbench of triggered readout on eight channels: the
// environment and the tests of tdc_trig_tests.sv, which reach it as "env".
module tb_tdc_trig;

  tw_tdc_env #(.NUM_CHANNELS(8)) env ();
  tdc_trig_tests #(.NUM_CHANNELS(8)) bench ();

endmodule
