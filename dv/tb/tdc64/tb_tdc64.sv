// The one 64-channel testbench build. It holds one environment and the test
// modules of every 64-channel bench, each of which reaches the environment
// as "env" and runs only when the run picks it with +BENCH (the hit-loss
// bench when the run names none):
//   loss       tdc64_tests.sv, the runs of dv/tb/tdc64
//   trig       dv/tb/tdc_trig/tdc_trig_tests.sv, the runs of dv/tb/tdc_trig64
//   power      dv/tb/tdc_power/tdc_power_tests.sv, the runs of dv/tb/tdc_power64
//   coinc      dv/tb/tdc_coinc/tdc_coinc_tests.sv, the runs of dv/tb/tdc_coinc64
//   walk       dv/tb/tdc_walk/tdc_walk_tests.sv, the runs of dv/tb/tdc_walk64
//   cluster64  dv/tb/tdc_cluster64/tdc_cluster64_tests.sv, the runs of dv/tb/tdc_cluster64
// A bench directory whose runs use this build names it in its shared_build
// file with the plusarg that picks its module. A new 64-channel test is a
// task in one of these modules, or a new module added here and to files.f.
module tb_tdc64;

  import tw_env_pkg::*;

  localparam int NUM_CHANNELS = 64;
  localparam string DEFAULT_BENCH = "loss";

  tw_tdc_env #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(384)
  ) env ();

  tdc64_tests #(
      .BENCH("loss"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) loss ();
  tdc_trig_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("trig"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) trig ();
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
  tdc_cluster64_tests #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BENCH("cluster64"),
      .DEFAULT_BENCH(DEFAULT_BENCH)
  ) cluster64 ();

  // A run that picks no module would idle until its time limit
  initial begin
    if (!(bench_selected("loss", DEFAULT_BENCH) || bench_selected("trig", DEFAULT_BENCH) ||
          bench_selected("power", DEFAULT_BENCH) || bench_selected("coinc", DEFAULT_BENCH) ||
          bench_selected("walk", DEFAULT_BENCH) ||
          bench_selected("cluster64", DEFAULT_BENCH))) begin
      $fatal(1, "+BENCH names no test module of tb_tdc64");
    end
  end

endmodule
