// Clock-gating testbench on the 64-channel build, for tests that need several groups.
module tb_tdc_power64;

  tb_tdc_power #(.NUM_CHANNELS(64)) bench ();

endmodule
