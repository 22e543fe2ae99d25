  // TIME-OF-FLIGHT PAIRS
  // Channels 2k and 2k + 1 form pair k on every channel of the build. Each
  // pair sees Poisson pair events at +RATE MHz, and a pair event puts a
  // pulse on A and, four times in five, one on B, up to +SPREAD cycles
  // apart either way, so that some pairs fall outside the window. Triggered
  // readout with windows around each coincidence; every event is matched
  // against the model, and every hit missing from an event must be counted
  // lost.
  task automatic test_tof_pairs();
    real rate_mhz = 0.5;
    int spread = 4;
    int frames = 2;
    int placed = 0;
    int singles = 0;
    longint last;
    void'($value$plusargs("RATE=%f", rate_mhz));
    void'($value$plusargs("SPREAD=%d", spread));
    void'($value$plusargs("FRAMES=%d", frames));
    last = frame_start(longint'(frames + 1));
    env.board.max_reports = 10;
    env.sink.ready_percent = 90;
    allow_drops = 1'b1;
    setup(ALL_CHANNELS, 0, 1'b1, coinc.d_coinc + 100, 200);
    for (int pair = 0; pair < NUM_CHANNELS / 2 && pair < PAIRS; pair++) begin
      set_pair(pair, 2 * pair, 2 * pair + 1);
    end
    set_coinc(SOURCE_EITHER, 2, 20);

    for (int pair = 0; pair < NUM_CHANNELS / 2 && pair < PAIRS; pair++) begin
      real now = real'(frame_start(1) + 50) * PERIOD_PS;
      real stop = real'(last) * PERIOD_PS;
      forever begin
        real uniform = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
        real rise_a;
        real rise_b;
        now += -1.0e6 / rate_mhz * $ln(uniform);
        if (now >= stop) break;
        rise_a = env.gen.guard(now);
        rise_b = env.gen.guard(
            now + (real'($urandom_range(2000 * (2 * spread + 1))) / 2000.0 - real'(spread)) * PERIOD_PS
        );
        if (!env.gen.pulse(2 * pair, rise_a, rise_a + 3000.0 + real'($urandom_range(9000)))) continue;
        if ($urandom_range(4) == 0) begin
          singles++;
          continue;
        end
        if (env.gen.pulse(2 * pair + 1, rise_b, rise_b + 3000.0 + real'($urandom_range(9000))))
          placed++;
      end
    end
    start_triggers(random_times(frame_start(1) + 200, last, 2000, 6000));
    env.wait_count(last + 500);
    $display("RESULT tof_pairs: %0d pair events on both channels, %0d on A alone", placed, singles);
    if (coinc.made < placed / 4) env.fail($sformatf("only %0d internal triggers", coinc.made));
    finish(1'b1);
  endtask
