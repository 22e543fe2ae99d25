// Hit-loss measurement at 64 channels with Poisson hits and a random-ready stream.
module tb_tdc64;

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam int NUM_CHANNELS = 64;
  localparam int NUM_TAPS = 384;

  tw_tdc_env #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(NUM_TAPS)
  ) env ();

  // HIT-LOSS RUN
  // The pass criteria are the specification's: at 4 MHz no hit is lost, at
  // 8 MHz the loss ratio stays below 1e-3, and every loss is counted.
  task automatic test_hit_loss();
    real rate_mhz;
    int edge_mode;
    int frames;
    int ready_percent;
    longint last_frame;
    int stat_lost_sum;
    real ratio;
    string mode_name;

    rate_mhz = 8.0;
    edge_mode = 0;
    frames = 8;
    ready_percent = 90;
    void'($value$plusargs("RATE=%f", rate_mhz));
    void'($value$plusargs("EDGES=%d", edge_mode));
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("READY=%d", ready_percent));
    mode_name = edge_mode == 2 ? "TOT" : edge_mode == 1 ? "LEAD_TRAIL" : "LEAD";
    env.board.max_reports = 10;
    env.sink.ready_percent = ready_percent;
    env.configure('1, edge_mode, 1'b0);

    // Pulses from 3 to 30 ns, within the default TOT_MAX
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      void'(
          env.gen.poisson(channel, FRAME, FRAME * longint'(frames + 1), rate_mhz, 3000.0, 30000.0));
    end

    last_frame = longint'(frames + 3);
    env.wait_frame_received(last_frame);
    env.stream.poll();
    env.board.check(env.model.epoch, env.model.epoch);
    env.check_counters(stat_lost_sum);

    ratio = real'(env.board.missing) / real'(env.board.matched + env.board.missing);
    $display(
        "MEASURE hit_loss rate=%0.1fMHz mode=%s ready=%0d%% hits=%0d lost=%0d counted=%0d stat_lost=%0d ratio=%0.3e",
        rate_mhz, mode_name, ready_percent, env.board.matched + env.board.missing,
        env.board.missing, env.board.trailer_lost, stat_lost_sum, ratio);

    if (env.board.matched == 0) env.fail("no hit was checked");
    if (edge_mode == 0 && rate_mhz <= 4.0 && env.board.missing != 0) begin
      env.fail($sformatf("%0d hits lost at %0.1f MHz", env.board.missing, rate_mhz));
    end
    if (edge_mode == 0 && ratio >= 1.0e-3) begin
      env.fail($sformatf("loss ratio %0.3e at %0.1f MHz", ratio, rate_mhz));
    end
    env.conclude("hit_loss");
  endtask

  initial begin
    env.max_cycles = 200000;
    env.start(5);
    test_hit_loss();
  end

endmodule
