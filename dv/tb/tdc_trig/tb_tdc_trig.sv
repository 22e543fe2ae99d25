// The one eight-channel testbench build. It holds one environment and the
// test modules of every eight-channel top-level bench, each of which reaches
// the environment as "env" and runs only when the run picks it with +BENCH
// (the triggered bench when the run names none):
//   trig   tdc_trig_tests.sv, the runs of dv/tb/tdc_trig
//   tdc8   dv/tb/tdc8/tdc8_tests.sv, the runs of dv/tb/tdc8
//   regs   dv/tb/tdc_regs/tdc_regs_tests.sv, the runs of dv/tb/tdc_regs
//   cal    dv/tb/tdc_cal/tdc_cal_tests.sv, the runs of dv/tb/tdc_cal
//   power  dv/tb/tdc_power/tdc_power_tests.sv, the runs of dv/tb/tdc_power
//   coinc  dv/tb/tdc_coinc/tdc_coinc_tests.sv, the runs of dv/tb/tdc_coinc
//   walk   dv/tb/tdc_walk/tdc_walk_tests.sv, the runs of dv/tb/tdc_walk
//   cluster dv/tb/tdc_cluster/tdc_cluster_tests.sv, the runs of dv/tb/tdc_cluster
// A bench directory whose runs use this build names it in its shared_build
// file with the plusarg that picks its module.
module tb_tdc_trig;

  import tw_env_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam string DEFAULT_BENCH = "trig";

  tw_tdc_env #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(384)
  ) env ();

  tdc_trig_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("trig"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) trig ();
  tdc8_tests #(
      .BENCH("tdc8"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) tdc8 ();
  tdc_regs_tests #(
      .BENCH("regs"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) regs ();
  tdc_cal_tests #(
      .BENCH("cal"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) cal ();
  tdc_power_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("power"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) power ();
  tdc_coinc_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("coinc"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) coinc ();
  tdc_walk_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("walk"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) walk ();
  tdc_cluster_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("cluster"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) cluster ();

  // A run that picks no module would idle until its time limit
  initial begin
    if (!(bench_selected("trig", DEFAULT_BENCH) || bench_selected("tdc8", DEFAULT_BENCH) ||
          bench_selected("regs", DEFAULT_BENCH) || bench_selected("cal", DEFAULT_BENCH) ||
          bench_selected("power", DEFAULT_BENCH) || bench_selected("coinc", DEFAULT_BENCH) ||
          bench_selected("walk", DEFAULT_BENCH) || bench_selected("cluster", DEFAULT_BENCH))) begin
      $fatal(1, "+BENCH names no test module of tb_tdc_trig");
    end
  end

endmodule
