// Hit-loss measurement at 64 channels with Poisson hits and a random-ready
// stream, and CONTINUOUS calibration under that load. The module drives the
// environment "env" of tb_tdc64 and runs when bench_selected picks BENCH.
module tdc64_tests #(
    parameter string BENCH = "loss",
    parameter string DEFAULT_BENCH = "loss"
);

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam int NUM_CHANNELS = 64;
  localparam int NUM_TAPS = 384;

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

  // CONTINUOUS CALIBRATION UNDER LOAD
  // Channels 0 to 2 stay quiet until CAL_STAT shows each in COLLECT, then
  // get 2^12 codes from pulses at random phases, so the model builds their
  // tables from the codes it drove and every later hit of theirs is checked
  // against the predicted table. The other 61 channels carry Poisson hits
  // throughout, and the rotation reaches channel 3 last, whose table is not
  // finished within the run.
  localparam int CAL_CHANNELS = 3;
  localparam int HITS_LOG2 = 12;
  localparam int PULSE_SPACING = 5;  // cycles between calibration pulses, two codes each
  localparam int CHUNK_CYCLES = 256;
  localparam int CHUNK_LEAD = 200;  // stimulus is handed to the line this far ahead
  localparam int TABLE_SWAP = 3;  // IRQ_STATUS bit
  localparam int STATE_COLLECT = 2;

  tw_cal_model cal;
  semaphore bus_lock;
  bit watch_swaps;
  int swaps_seen;
  int calibrating = -1;  // channel the test drives codes into
  int refused;

  // The swap monitor and the test share the bus model
  task automatic locked_write(logic [11:0] addr, logic [31:0] data);
    bus_lock.get();
    env.write_reg(addr, data);
    bus_lock.put();
  endtask

  task automatic locked_read(logic [11:0] addr, output logic [31:0] data);
    bus_lock.get();
    env.read_reg(addr, data);
    bus_lock.put();
  endtask

  // Each swap goes to the model with the lookup cycles it can fall between
  task automatic swap_monitor();
    forever begin
      @(negedge env.clk);
      if (!watch_swaps || !env.rst_n || env.irq !== 1'b1) continue;
      begin
        longint seen = env.count;
        int channel = (cal.built != null) ? cal.built.channel : calibrating;
        swaps_seen++;
        if (channel < 0) env.fail($sformatf("cycle %0d: swap with no channel calibrating", seen));
        else cal.on_swap(channel, seen - 4, seen);
        locked_write(IRQ_STATUS, 32'(1 << TABLE_SWAP));
        while (env.irq === 1'b1) @(negedge env.clk);
      end
    end
  endtask

  task automatic wait_collect(int channel, longint limit);
    logic [31:0] value;
    longint stop = env.count + limit;
    forever begin
      locked_read(CAL_STAT, value);
      if (int'(value[9:8]) == STATE_COLLECT && int'(value[5:0]) == channel) break;
      if (env.count > stop) begin
        env.fail(
            $sformatf(
            "channel %0d not in COLLECT within %0d cycles, CAL_STAT %08h", channel, limit, value));
        break;
      end
      repeat (8) @(negedge env.clk);
    end
  endtask

  // Pulses of one to two periods at random phases, two codes each
  task automatic code_pulses(int channel, longint first_cycle, int pulses);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      longint cycle = first_cycle + PULSE_SPACING * pulse;
      real phase = PERIOD_PS * real'($urandom_range(9999)) / 10000.0;
      real rise;
      real fall;
      env.wait_count(cycle - CHUNK_LEAD);
      rise = env.gen.guard(env.gen.cycle_start(cycle) + phase);
      fall = env.gen.guard(rise + PERIOD_PS * (1.0 + 0.5 * real'($urandom_range(999)) / 1000.0));
      if (!env.gen.pulse(channel, rise, fall)) refused++;
    end
  endtask

  // Poisson pulses handed over chunk by chunk, in the background
  task automatic poisson_feed(int channel, longint first_cycle, longint last_cycle, real rate_mhz);
    fork
      begin
        for (longint cycle = first_cycle; cycle < last_cycle; cycle += CHUNK_CYCLES) begin
          longint chunk_end = cycle + CHUNK_CYCLES;
          if (chunk_end > last_cycle) chunk_end = last_cycle;
          env.wait_count(cycle - CHUNK_LEAD);
          void'(env.gen.poisson(channel, cycle, chunk_end, rate_mhz, 1000.0, 12000.0));
        end
      end
    join_none
  endtask

  task automatic test_cal_continuous();
    longint last_cycle;
    longint last_frame;
    int stat_lost_sum;
    int calibrated = 0;
    int near_swap = 0;
    int checked_known = 0;
    env.board.expect_no_loss = 1'b1;
    env.board.max_reports = 20;
    env.sink.ready_percent = 90;
    env.gen.start_guard_ps = 30.0;  // no code at the span's end, where P0 decides lateness
    cal = new(NUM_CHANNELS, NUM_TAPS);
    env.model.cal = cal;
    cal.reset(0);

    // CONTINUOUS from frame 1, every channel enabled
    locked_write(IRQ_ENABLE, 32'(1 << TABLE_SWAP));
    watch_swaps = 1'b1;
    locked_write(CAL_CTRL, cal_ctrl_value(CAL_CONTINUOUS, HITS_LOG2));
    bus_lock.get();
    env.configure('1, EDGES_LEAD_TRAIL, 1'b0);
    bus_lock.put();
    last_cycle = frame_start(12);
    for (int channel = CAL_CHANNELS; channel < NUM_CHANNELS; channel++) begin
      poisson_feed(channel, frame_start(1) + 20, last_cycle, 1.5);
    end

    // ONE EXACT COLLECTION A CHANNEL
    for (int channel = 0; channel < CAL_CHANNELS; channel++) begin
      int pulses = 1 << (HITS_LOG2 - 1);
      int swaps_before = swaps_seen;
      longint start;
      longint stop;
      wait_collect(channel, 3 * FRAME);
      calibrating = channel;
      cal.start_collection(channel, HITS_LOG2, env.count);
      start = env.count + CHUNK_LEAD + 10;
      code_pulses(channel, start, pulses);
      stop = start + PULSE_SPACING * pulses + 2;

      // The channel keeps pulsing through the build and the swap, so its hits
      // meet the swap at the lookup
      poisson_feed(channel, stop, last_cycle, 12.0);
      env.wait_count(stop);
      while (swaps_seen == swaps_before && env.count < stop + 2000) @(negedge env.clk);
      if (swaps_seen == swaps_before) env.fail($sformatf("channel %0d: no swap", channel));
      else if (!cal.has_known_table(channel)) begin
        env.fail($sformatf("channel %0d: the swap did not bring the model's table", channel));
      end
    end

    // FINAL CHECKS
    last_frame = last_cycle / FRAME + 1;
    env.wait_frame_received(last_frame);
    env.stream.poll();
    watch_swaps = 1'b0;
    env.board.check(env.model.epoch, env.model.epoch);
    cal.check_order(env.model.hits, env.model.epoch);
    cal.check_tables(env.model.hits, env.model.epoch);
    env.check_counters(stat_lost_sum);
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      if (!hit.matched) continue;
      if (hit.has_alt) near_swap++;
      if (hit.got_word[53]) continue;
      calibrated++;
      if (cal.tables[hit.channel][hit.used_alt?hit.alt_epoch : hit.table_epoch].known) begin
        checked_known++;
      end
    end
    $display(
        "RESULT test=cal_continuous frames=%0d matched=%0d missing=%0d calibrated=%0d predicted=%0d near_swap=%0d swaps=%0d tables_built=%0d table_pairs=%0d refused=%0d",
        env.stream.frames.size(), env.board.matched, env.board.missing, calibrated, checked_known,
        near_swap, swaps_seen, cal.tables_built, cal.table_pairs_checked, refused);
    if (swaps_seen < CAL_CHANNELS) env.fail($sformatf("%0d swaps seen", swaps_seen));
    if (checked_known < 1000) env.fail("fewer than 1000 hits checked against a predicted table");
    if (refused != 0) env.fail($sformatf("%0d calibration pulses refused", refused));
    env.errors += cal.errors;
    env.conclude("cal_continuous");
  endtask

  initial begin
    string test_name;
    if (bench_selected(BENCH, DEFAULT_BENCH)) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "hit_loss";
      bus_lock = new(1);
      env.max_cycles = 200000;
      env.start(5);
      fork
        swap_monitor();
      join_none
      case (test_name)
        "hit_loss": test_hit_loss();
        "cal_continuous": test_cal_continuous();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    end
  end

endmodule
