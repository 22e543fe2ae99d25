// Triggered-readout testbench on the 64-channel build.
module tb_tdc_trig64;

  tb_tdc_trig #(.NUM_CHANNELS(64)) bench ();

endmodule
