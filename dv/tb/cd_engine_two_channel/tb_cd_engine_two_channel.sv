// Code-density engine testbench at the proof build's two channels and 16 taps.
module tb_cd_engine_two_channel;

  tb_cd_engine #(
      .NUM_CHANNELS(2),
      .NUM_TAPS    (16)
  ) u_bench ();

endmodule
