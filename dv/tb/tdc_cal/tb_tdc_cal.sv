// Eight-channel calibration testbench, one test a run selected by +TEST.
module tb_tdc_cal;

  import tw_env_pkg::*;
  import tw_model_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam int NUM_TAPS = 384;
  localparam longint FRAME = 4096;
  localparam real PERIOD_PS = 1739.0;

  // REGISTER OFFSETS
  localparam logic [11:0] CH_EN_LO = 12'h010;
  localparam logic [11:0] MODE = 12'h018;
  localparam logic [11:0] APPLY = 12'h024;
  localparam logic [11:0] CAL_CTRL = 12'h038;
  localparam logic [11:0] CAL_TIMEOUT = 12'h03C;
  localparam logic [11:0] CAL_STAT = 12'h058;
  localparam logic [11:0] ENC_ERR = 12'h064;
  localparam logic [11:0] IRQ_STATUS = 12'h070;
  localparam logic [11:0] IRQ_ENABLE = 12'h074;

  localparam int TABLE_SWAP = 3;  // IRQ_STATUS bit
  localparam int CONTINUOUS = 0;
  localparam int FROZEN = 1;
  localparam int BYPASS = 2;
  localparam int STATE_IDLE = 0;
  localparam int STATE_CLEAR = 1;
  localparam int STATE_COLLECT = 2;
  localparam int STATE_BUILD = 3;

  // CLOCK, RESET AND BLOCK UNDER TEST
  logic clk;
  logic rst_n = 1'b0;
  longint count;
  longint max_cycles = 600000;
  logic test_mode = 1'b0;
  logic trigger = 1'b0;

  tw_apb_if apb (.clk(clk));
  tw_axis_if axis (.clk(clk));

  logic [NUM_CHANNELS*NUM_TAPS-1:0] tdl_snapshot;
  logic [NUM_CHANNELS-1:0] tdl_activity;
  logic [NUM_CHANNELS-1:0] tdl_enable;
  logic tdl_half_res;
  logic irq;

  tw_tdc_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(NUM_TAPS)
  ) harness (
      .clk(clk),
      .rst_n(rst_n),
      .count(count),
      .max_cycles(max_cycles),
      .test_mode(test_mode),
      .trigger(trigger),
      .tdl_snapshot(tdl_snapshot),
      .tdl_activity(tdl_activity),
      .tdl_enable(tdl_enable),
      .tdl_half_res(tdl_half_res),
      .irq(irq),
      .apb(apb),
      .axis(axis)
  );

  // ENVIRONMENT
  tw_apb_bfm bfm;
  tw_axis_sink sink;
  tw_stream_checker stream;
  tw_tdl_model line;
  tw_ref_model model;
  tw_cal_model cal;
  tw_scoreboard board;
  tw_hit_gen gen;
  semaphore apb_lock;
  int errors;
  int checks;
  string test_name;

  // CALIBRATION STATUS AS SEEN
  int stat_channel;
  int stat_state;
  int stat_abandons;
  int active_channel = -1;  // last channel seen in COLLECT or BUILD
  bit watch_swaps;
  int swaps_seen;
  bit poll_status;

  // TARGET RUNS
  longint accuracy_from = -1;
  int accuracy_channel;
  int accuracy_log2;
  longint drift_start = -1;
  longint drift_done;
  int drift_log2;

  function void fail(string text);
    errors++;
    $error("TB %s", text);
  endfunction

  // DELAY-LINE DRIVER
  always @(negedge clk) begin
    if (line != null && rst_n) begin
      line.set_controls(count, 64'(tdl_enable), tdl_half_res);
      line.sample(count);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        tdl_snapshot[channel*NUM_TAPS+:NUM_TAPS] = line.snapshot_of(count - 3, channel);
        tdl_activity[channel] = line.activity_of(count - 2, channel);
      end
      while (line.seen_queue.size() > 0) model.process_edge(line.seen_queue.pop_front());
      model.tick(count - 1);
    end else begin
      tdl_snapshot = '0;
      tdl_activity = '0;
    end
  end

  // APB ACCESS
  // The swap monitor and the test share the bus model, so every access
  // holds the lock.
  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic slverr;
    apb_lock.get();
    bfm.write(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("write 0x%03h: PSLVERR", addr));
    model.apb_write(addr, data, 4'hF, count);
    apb_lock.put();
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    apb_lock.get();
    bfm.read(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read 0x%03h: PSLVERR", addr));
    apb_lock.put();
  endtask

  task automatic read_status();
    logic [31:0] value;
    read_reg(CAL_STAT, value);
    stat_channel = int'(value[5:0]);
    stat_state = int'(value[9:8]);
    stat_abandons = int'(value[31:16]);
    if (value[15:10] != 0 || value[7:6] != 0) fail($sformatf("CAL_STAT %08h: reserved bits", value));
    if (stat_state == STATE_COLLECT || stat_state == STATE_BUILD) active_channel = stat_channel;
  endtask

  // SWAP MONITOR
  // TABLE_SWAP is the only enabled interrupt. Each swap is handed to the
  // model with the lookup cycles it can fall between, and the bit is cleared.
  task automatic swap_monitor();
    forever begin
      @(negedge clk);
      if (!watch_swaps || !rst_n || irq !== 1'b1) continue;
      begin
        longint seen = count;
        int channel = (cal.built != null) ? cal.built.channel : active_channel;
        swaps_seen++;
        if (channel < 0) fail($sformatf("cycle %0d: table swap with no channel under calibration", seen));
        else cal.on_swap(channel, seen - 4, seen);
        write_reg(IRQ_STATUS, 32'(1 << TABLE_SWAP));
        while (irq === 1'b1) @(negedge clk);
      end
    end
  endtask

  task automatic status_poller();
    forever begin
      repeat (64) @(negedge clk);
      if (poll_status && rst_n) read_status();
    end
  endtask

  // HELPERS
  task automatic wait_count(longint target);
    while (count < target) @(negedge clk);
  endtask

  function automatic longint frame_start(longint frame);
    return frame * FRAME;
  endfunction

  task automatic wait_frame_received(longint frame);
    forever begin
      @(negedge clk);
      stream.poll();
      if (stream.frames.size() > 0 && stream.frames[$].epoch == stream.epoch &&
          stream.frames[$].number >= frame) begin
        break;
      end
    end
  endtask

  // Writes the A registers and APPLY; they act from the next boundary
  task automatic configure(logic [7:0] channels, int edge_mode, bit half);
    write_reg(CH_EN_LO, 32'(channels));
    write_reg(MODE, {23'd0, half, 2'd0, 2'(edge_mode), 4'd0});
    write_reg(APPLY, 32'd1);
  endtask

  task automatic set_calibration(int mode, int hits_log2);
    write_reg(CAL_CTRL, {19'd0, 5'(hits_log2), 6'd0, 2'(mode)});
  endtask

  // Polls CAL_STAT until the channel is in COLLECT
  task automatic wait_collect(int channel, longint limit);
    longint stop = count + limit;
    forever begin
      read_status();
      if (stat_state == STATE_COLLECT && stat_channel == channel) break;
      if (count > stop) begin
        fail($sformatf(
             "channel %0d not in COLLECT within %0d cycles (CAL_STAT channel %0d state %0d)",
             channel,
             limit,
             stat_channel,
             stat_state
             ));
        break;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  task automatic wait_swaps(int total, longint limit);
    longint stop = count + limit;
    while (swaps_seen < total && count < stop) @(negedge clk);
    if (swaps_seen < total) fail($sformatf("%0d table swaps seen, %0d expected", swaps_seen, total));
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    sink.active = 1'b0;
    sink.reset();
    repeat (cycles) @(negedge clk);
    line.clear();
    model.reset();
    cal.reset(0);
    stream.reset();
    gen.restart();
    sink.active = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // STIMULUS
  // The line model looks at every edge it holds in every cycle, so long
  // runs of pulses are handed to it in chunks a little ahead of time.
  localparam int CHUNK_CYCLES = 256;
  localparam int CHUNK_LEAD = 200;  // cycles ahead of the count
  int refused;  // pulses the generator did not place
  longint busy_until[NUM_CHANNELS];  // last cycle of a channel's calibration pulses
  int stimulus_epoch;  // a reset ends every pulse process started before it
  localparam int PULSE_SPACING = 4;  // cycles between calibration pulses, two codes each
  // Sweeps keep three codes off both ends of the period, where the model
  // cannot tell whether the block has measured P0 yet
  localparam int SWEEP_FIRST = 3;
  localparam int SWEEP_END_GAP = 3;

  // Pulses whose two edges land at random phases; each gives two codes in
  // LEAD_TRAIL mode and one TOT hit with two codes in TOT mode.
  task automatic code_pulses(int channel, longint first_cycle, int pulses, int spacing,
                             real width_periods);
    busy_until[channel] = first_cycle + spacing * pulses + 2;
    fork
      begin
        int epoch = stimulus_epoch;
        for (int pulse = 0; pulse < pulses; pulse++) begin
          longint cycle = first_cycle + spacing * pulse;
          real phase = PERIOD_PS * real'($urandom_range(9999)) / 10000.0;
          real rise;
          real fall;
          wait_count(cycle - CHUNK_LEAD);
          if (stimulus_epoch != epoch) break;
          rise = gen.guard(gen.cycle_start(cycle) + phase);
          fall = gen.guard(rise + PERIOD_PS * (width_periods + 0.5 * real'($urandom_range(999)) /
                                               1000.0));
          if (!gen.pulse(channel, rise, fall)) begin
            refused++;
            if (refused <= 5) begin
              $display("TB pulse refused: ch %0d cycle %0d rise %.1f fall %.1f", channel, cycle, rise, fall);
            end
          end
        end
      end
    join_none
  endtask

  // Poisson pulses over a range of cycles, chunk by chunk
  task automatic poisson_feed(int channel, longint first_cycle, longint last_cycle, real rate_mhz,
                              real min_width_ps, real max_width_ps);
    fork
      begin
        int epoch = stimulus_epoch;
        for (longint cycle = first_cycle; cycle < last_cycle; cycle += CHUNK_CYCLES) begin
          longint chunk_end = cycle + CHUNK_CYCLES;
          if (chunk_end > last_cycle) chunk_end = last_cycle;
          wait_count(cycle - CHUNK_LEAD);
          if (stimulus_epoch != epoch) break;
          void'(gen.poisson(channel, cycle, chunk_end, rate_mhz, min_width_ps, max_width_ps));
        end
      end
    join_none
  endtask

  // Pulses with both edges at given codes, so that a whole table is read
  task automatic sweep_codes(int channel, longint first_cycle, int first_code, int last_code,
                             int spacing);
    fork
      begin
        int epoch = stimulus_epoch;
        int pulse = 0;
        for (int code = first_code; code <= last_code; code += 2) begin
          longint cycle = first_cycle + spacing * pulse;
          int trail = (code + 1 <= last_code) ? code + 1 : first_code;
          wait_count(cycle - CHUNK_LEAD);
          if (stimulus_epoch != epoch) break;
          void'(gen.pulse(channel, line.time_for_code(channel, cycle, code),
                          line.time_for_code(channel, cycle + 2, trail)));
          pulse++;
        end
      end
    join_none
  endtask

  // Random pulses on other channels, each placed in time order with the
  // calibration pulses still to come on the same channel
  task automatic side_traffic(logic [7:0] channels, longint first_cycle, longint last_cycle,
                              int per_channel);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint first = (busy_until[channel] + 20 > first_cycle) ? busy_until[channel] + 20 : first_cycle;
      longint spacing = (last_cycle - first) / per_channel;
      int lane = channel;
      int epoch = stimulus_epoch;
      if (!channels[channel] || spacing < 8) continue;
      fork
        begin
          for (int pulse = 0; pulse < per_channel; pulse++) begin
            longint cycle = first + pulse * spacing + longint'($urandom_range(int'(spacing / 2)));
            real rise = line.time_for_code(lane, cycle, $urandom_range(250, 5));
            wait_count(cycle - CHUNK_LEAD);
            if (stimulus_epoch != epoch) break;
            void'(gen.pulse(lane, rise, gen.guard(rise + 1000.0 + 10.0 * $urandom_range(300))));
          end
        end
      join_none
    end
  endtask

  // One collection driven exactly: once CAL_STAT shows the channel in
  // COLLECT it gets 2^N codes and nothing else, while other channels carry
  // hits that are checked against their tables. Returns the cycle after the
  // last code.
  task automatic exact_slot(int channel, int hits_log2, logic [7:0] others, bit sweep,
                            output longint slot_end);
    int pulses = 1 << (hits_log2 - 1);
    longint start;
    wait_collect(channel, 8 * FRAME);
    cal.start_collection(channel, hits_log2, count);

    // A burst on another channel ends first, so that the lookup keeps up
    start = count + 20;
    foreach (busy_until[other]) begin
      if (other != channel && busy_until[other] + 10 > start) start = busy_until[other] + 10;
    end
    code_pulses(channel, start, pulses, PULSE_SPACING, 1.0);
    slot_end = start + PULSE_SPACING * pulses + 4;
    others[channel] = 1'b0;

    // One other channel, never the one before, which may still be busy, has
    // its whole table read back
    if (sweep) begin
      int other = (channel + 2) % NUM_CHANNELS;
      if (others[other] && cal.has_known_table(other)) begin
        sweep_codes(other, start + 10, SWEEP_FIRST, line.p0_of(other) - SWEEP_END_GAP, 16);
        others[other] = 1'b0;
      end
    end
    side_traffic(others, start + 10, start + PULSE_SPACING * pulses / 2, 12);
  endtask

  // FINAL CHECKS
  task automatic finish(longint last_frame, int first_epoch);
    logic [31:0] value;
    wait_frame_received(last_frame);
    stream.poll();
    watch_swaps = 1'b0;
    poll_status = 1'b0;
    board.check(first_epoch, model.epoch);
    for (int epoch = first_epoch; epoch <= model.epoch; epoch++) begin
      cal.check_order(model.hits, epoch);
      cal.check_tables(model.hits, epoch);
    end
    read_reg(ENC_ERR, value);
    if (int'(value) != model.enc_err_count) begin
      fail($sformatf("ENC_ERR reads %0d, expected %0d", value, model.enc_err_count));
    end
    begin
      int calibrated = 0;
      int alternatives = 0;
      foreach (model.hits[i]) begin
        if (model.hits[i].matched && !model.hits[i].got_word[53]) calibrated++;
        if (model.hits[i].matched && model.hits[i].has_alt) alternatives++;
      end
      $display(
          "RESULT test=%s frames=%0d matched=%0d missing=%0d calibrated=%0d near_swap=%0d swaps=%0d tables_built=%0d order_checks=%0d table_pairs=%0d abandons=%0d",
          test_name, stream.frames.size(), board.matched, board.missing, calibrated, alternatives,
          swaps_seen, cal.tables_built, cal.order_checked, cal.table_pairs_checked, stat_abandons);
    end
    if (accuracy_from >= 0) write_accuracy();
    if (drift_start >= 0) drift_analysis();
    if (refused != 0) fail($sformatf("%0d calibration pulses refused by the generator", refused));
    if (board.matched == 0) fail("no hit was checked");
    if (checks == 0) fail("no calibration check ran");
    errors += board.errors + stream.errors + sink.errors + cal.errors;
    if (errors != 0) $fatal(1, "TB FAIL %s: %0d errors", test_name, errors);
    $display("TB PASS");
    $finish;
  endtask

  // ACCURACY RESULTS
  // The model's bins and the table as read back through hits, for the
  // prediction that check.py makes

  task automatic write_accuracy();
    string path;
    int file;
    int entries = 0;
    int found[int];
    if (!$value$plusargs("OUT_FILE=%s", path)) path = "tdc_cal_accuracy.out";
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fwrite(file, "hits_log2 %0d\n", accuracy_log2);
    $fwrite(file, "span %0d\n", line.p0_of(accuracy_channel));
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      $fwrite(file, "bin %0d %.6f\n", tap, line.bin_width[accuracy_channel][tap]);
    end
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.channel != accuracy_channel || hit.cycle < accuracy_from || !hit.matched) continue;
      if (hit.got_word[53] || hit.raw_fine_tol != 0 || found.exists(hit.raw_fine)) continue;
      found[hit.raw_fine] = 1;
      $fwrite(file, "table %0d %0d\n", hit.raw_fine, 4096 - int'(hit.got_word[35:24]));
      entries++;
    end
    $fclose(file);
    $display("RESULT accuracy table entries read back: %0d", entries);
    $display("PYCHECK %s", path);
    checks++;
  endtask

  task automatic expect_count(string what, int value, int expected);
    checks++;
    if (value != expected) fail($sformatf("%s: %0d, expected %0d", what, value, expected));
  endtask

  task automatic expect_status(int channel, int state, string when);
    read_status();
    checks++;
    if (stat_state != state || (channel >= 0 && stat_channel != channel)) begin
      fail($sformatf(
           "%s: CAL_STAT channel %0d state %0d, expected channel %0d state %0d",
           when,
           stat_channel,
           stat_state,
           channel,
           state
           ));
    end
  endtask

  // Checks the abandon count only after letting a pending poll finish
  task automatic expect_abandons(int expected, string when);
    read_status();
    expect_count({when, ": CAL_STAT abandon count"}, stat_abandons, expected);
  endtask

  // TESTS
  // Calibration set up in frame 0, channels from frame 2
  task automatic start_calibration(logic [7:0] channels, int edge_mode, bit half, int hits_log2);
    write_reg(IRQ_ENABLE, 32'(1 << TABLE_SWAP));
    watch_swaps = 1'b1;
    set_calibration(CONTINUOUS, hits_log2);
    wait_count(frame_start(1) + 100);
    configure(channels, edge_mode, half);
  endtask

  // Each listed channel calibrated in turn, exactly, with side traffic
  task automatic exact_round(int channels[$], logic [7:0] others, int hits_log2, bit sweep,
                             int burst_pulses);
    foreach (channels[i]) begin
      longint slot_end;
      int swaps_before = swaps_seen;
      exact_slot(channels[i], hits_log2, others, sweep, slot_end);
      if (burst_pulses > 0) begin
        // The channel keeps pulsing through its build and swap
        code_pulses(channels[i], slot_end - 2, burst_pulses, PULSE_SPACING, 1.0);
      end
      wait_count(slot_end);
      wait_swaps(swaps_before + 1, 2000);
      checks++;
      if (cal.tables[channels[i]].size() < 2 || !cal.current(channels[i]).known) begin
        fail($sformatf("channel %0d: the swap did not bring the model's table", channels[i]));
      end
    end
  endtask

  task automatic test_exact();
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 80;
    line.bubble_percent = 30;
    line.meta_percent = 20;
    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0, 1, 2, 3}, 8'h0F, 12, 1'b0, 0);
    exact_round('{0, 1, 2, 3}, 8'h0F, 12, 1'b1, 0);
    side_traffic(8'h0E, count + 100, count + 1500, 20);
    expect_abandons(0, "after two rounds");
    finish(count / FRAME + 2, model.epoch);
  endtask

  task automatic test_burst();
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 80;
    line.bubble_percent = 20;
    start_calibration(8'h0F, 2, 1'b0, 12);
    exact_round('{0, 1, 2, 3}, 8'h0F, 12, 1'b0, 200);
    exact_round('{0, 1, 2, 3}, 8'h0F, 12, 1'b1, 200);
    finish(count / FRAME + 2, model.epoch);
  endtask

  // A quiet enabled channel times out and the rotation moves past it
  localparam int TIMEOUT_UNITS = 3;  // longer than one exact collection

  task automatic test_timeout();
    localparam longint QUIET_CYCLES = TIMEOUT_UNITS * 4096 + NUM_TAPS;
    longint seen_quiet;
    longint seen_next;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 70;
    write_reg(CAL_TIMEOUT, 32'(TIMEOUT_UNITS));
    start_calibration(8'h0F, 1, 1'b0, 12);
    for (int round = 0; round < 2; round++) begin
      exact_round('{0}, 8'h0D, 12, 1'b0, 0);
      wait_collect(1, 2000);
      seen_quiet = count;
      side_traffic(8'h0D, count + 100, count + 3000, 10);
      wait_collect(2, QUIET_CYCLES + 2000);
      seen_next = count;
      checks++;
      if (seen_next - seen_quiet < QUIET_CYCLES - 40 || seen_next - seen_quiet > QUIET_CYCLES + 60) begin
        fail($sformatf(
             "channel 1 COLLECT to channel 2 COLLECT took %0d cycles, expected about %0d",
             seen_next - seen_quiet,
             QUIET_CYCLES
             ));
      end
      expect_abandons(round + 1, "after the quiet channel");
      exact_round('{2, 3}, 8'h0D, 12, 1'b0, 0);
    end
    finish(count / FRAME + 2, model.epoch);
  endtask

  // The channel under calibration is disabled half way; the next table
  // must come from a cleared histogram
  task automatic test_disable();
    longint boundary;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 70;
    line.bubble_percent = 20;
    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0}, 8'h0F, 12, 1'b0, 0);
    wait_collect(1, 2000);
    code_pulses(1, count + 20, 1 << 10, PULSE_SPACING, 1.0);
    wait_count(count + PULSE_SPACING * (1 << 10) + 100);
    boundary = (count / FRAME + 1) * FRAME;
    configure(8'h0D, 1, 1'b0);
    wait_count(boundary + 10);
    expect_status(-1, STATE_CLEAR, "after disabling channel 1");
    expect_abandons(1, "after disabling channel 1");
    exact_round('{2, 3, 0}, 8'h0D, 12, 1'b1, 0);
    finish(count / FRAME + 2, model.epoch);
  endtask

  // A resolution change clears every valid bit; hits stay RAW until their
  // channel has a new table, built from even codes
  task automatic test_resolution();
    longint boundary;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 70;
    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0, 1}, 8'h0F, 12, 1'b0, 0);
    wait_collect(2, 2000);
    boundary = (count / FRAME + 1) * FRAME;
    configure(8'h0F, 1, 1'b1);
    cal.invalidate_all(boundary, boundary + 3);
    side_traffic(8'h0F, boundary - 300, boundary + 300, 8);
    wait_count(boundary + 10);
    expect_abandons(1, "after the resolution change");
    exact_round('{3, 0}, 8'h0F, 12, 1'b1, 0);
    side_traffic(8'h0F, count + 100, count + 1500, 20);
    finish(count / FRAME + 2, model.epoch);
  endtask

  // Mid-collection reset, an APB read in the first cycle after it, then
  // tables built again from nothing
  task automatic test_reset();
    logic [31:0] value;
    logic slverr;
    int first_epoch = model.epoch;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 70;
    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0}, 8'h0F, 12, 1'b0, 0);
    wait_collect(1, 2000);
    code_pulses(1, count + 20, 1 << 10, PULSE_SPACING, 1.0);
    side_traffic(8'h0D, count + 20, count + 2000, 10);
    wait_count(count + 1500);

    watch_swaps = 1'b0;
    apb_lock.get();
    @(negedge clk);
    rst_n = 1'b0;
    stimulus_epoch++;
    foreach (busy_until[channel]) busy_until[channel] = 0;
    sink.active = 1'b0;
    sink.reset();
    repeat (8) @(negedge clk);
    line.clear();
    model.reset();
    cal.reset(0);
    stream.reset();
    gen.restart();
    fork
      begin
        @(negedge clk);
        sink.active = 1'b1;
        rst_n = 1'b1;
      end
      bfm.read(CAL_STAT, value, slverr);
    join
    apb_lock.put();
    checks++;
    if (value !== 32'h0000_0100 || slverr !== 1'b0) begin
      fail($sformatf("first read after reset: CAL_STAT %08h PSLVERR %b", value, slverr));
    end
    foreach (model.hits[i]) begin
      if (model.hits[i].epoch == first_epoch) model.hits[i].may_lose = 1'b1;
    end

    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0, 1}, 8'h0F, 12, 1'b1, 0);
    side_traffic(8'h0F, count + 100, count + 1500, 20);
    finish(count / FRAME + 2, first_epoch);
  endtask

  // FROZEN and BYPASS switched with hits in flight on every boundary
  task automatic test_frozen_bypass();
    longint boundary;
    int modes[3] = '{FROZEN, BYPASS, CONTINUOUS};
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 70;
    start_calibration(8'h0F, 1, 1'b0, 12);
    exact_round('{0, 1, 2, 3}, 8'h0F, 12, 1'b0, 0);
    foreach (modes[i]) begin
      boundary = (count / FRAME + 1) * FRAME;
      set_calibration(modes[i], 12);
      if (modes[i] == FROZEN) cal.abandon();
      for (int channel = 0; channel < 4; channel++) begin
        if (channel == 1 && modes[i] == CONTINUOUS) continue;
        for (int side = -12; side <= 12; side += 6) begin
          real rise = line.time_for_code(channel, boundary + side + channel, 20 + 60 * channel);
          void'(gen.pulse(channel, rise, gen.guard(rise + 1200.0)));
        end
      end
      side_traffic(8'h0D, boundary + 100, boundary + 2500, 10);
      // Leaving CONTINUOUS abandons the collection and runs the clearing pass
      wait_count(boundary + 20);
      if (modes[i] == FROZEN) expect_status(-1, STATE_CLEAR, "after leaving CONTINUOUS");
      wait_count(boundary + NUM_TAPS + 40);
      expect_status(-1, modes[i] == CONTINUOUS ? STATE_COLLECT : STATE_IDLE, "after the mode change");
      if (modes[i] != CONTINUOUS) wait_count(boundary + 3000);
    end
    expect_abandons(1, "after leaving CONTINUOUS");
    exact_round('{1, 2}, 8'h0F, 12, 1'b1, 0);
    finish(count / FRAME + 2, model.epoch);
  endtask

  // Random traffic on every channel; tables are not predicted, only checked
  // against the true edge times, for monotonic codes and RAW before a swap
  task automatic test_random();
    bit half = 1'b0;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 80;
    line.bubble_percent = 20;
    line.meta_percent = 10;
    gen.no_straddle = 1'b1;
    poll_status = 1'b1;
    start_calibration(8'h0F, 1, 1'b0, 12);
    for (int channel = 0; channel < 4; channel++) begin
      poisson_feed(channel, frame_start(2), frame_start(26), 30.0, 600.0, 3000.0);
    end
    for (longint frame = 8; frame < 26; frame += 4) begin
      logic [7:0] channels = 8'($urandom_range(15)) | 8'h01;
      bit next_half = ($urandom_range(2) == 0) ? !half : half;
      wait_count(frame_start(frame) - 1500 + $urandom_range(1000));
      configure(channels, 1, next_half);
      if (next_half != half) cal.invalidate_all(frame_start(frame + 1), frame_start(frame + 1) + 3);
      half = next_half;
    end
    checks++;
    finish(27, model.epoch);
  endtask

  // Bins drift with temperature; CONTINUOUS refresh brings each channel's
  // calibrated error back within bound after its new table

  // RMS of fine minus the true edge time, in LSB, over calibrated hits of
  // a channel in a range of cycles
  function automatic real fine_error_rms(int channel, longint first_cycle, longint last_cycle,
                                         output int hits);
    real sum = 0.0;
    hits = 0;
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      real error_lsb;
      if (hit.channel != channel || !hit.matched || hit.got_word[53]) continue;
      if (hit.cycle < first_cycle || hit.cycle > last_cycle || hit.edge_type == 2) continue;
      error_lsb = real'(hit.got_word[35:24]) - hit.tau_ps * 4096.0 / PERIOD_PS;
      sum += error_lsb * error_lsb;
      hits++;
    end
    return hits > 0 ? $sqrt(sum / real'(hits)) : 0.0;
  endfunction

  // Error a fresh table should show: code density and quantization over
  // the line's bins at the temperature of the run
  function automatic real predicted_error(int channel, int hits_log2);
    real variance = 0.0;
    real low = 0.0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      real high = line.cumulative[channel][tap];
      real width;
      real middle;
      if (low >= PERIOD_PS) break;
      if (high > PERIOD_PS) high = PERIOD_PS;
      width = high - low;
      middle = (low + high) / 2.0 / PERIOD_PS;
      variance += (width / PERIOD_PS) * (middle * (1.0 - middle) * 4096.0 * 4096.0 /
                                         real'(1 << hits_log2) + (width * width / 12.0) *
                                         (4096.0 / PERIOD_PS) ** 2);
      low = high;
    end
    return $sqrt(variance);
  endfunction

  task automatic drift_analysis();
    for (int channel = 0; channel < 2; channel++) begin
      longint refreshed = -1;
      int hits[3];
      real rms[3];
      real bound = 3.0 * predicted_error(channel, drift_log2);
      for (int i = 0; i < cal.tables[channel].size(); i++) begin
        if (cal.tables[channel][i].swap_first > drift_done && refreshed < 0) begin
          refreshed = cal.tables[channel][i].swap_last;
        end
      end
      if (refreshed < 0) begin
        fail($sformatf("channel %0d: no table after the drift", channel));
        continue;
      end
      rms[0] = fine_error_rms(channel, cal.tables[channel][1].swap_last + 200, drift_start - 200,
                              hits[0]);
      rms[1] = fine_error_rms(channel, drift_done + 200, refreshed - 200, hits[1]);
      rms[2] = fine_error_rms(channel, refreshed + 200, count, hits[2]);
      $display(
          "RESULT drift ch %0d: error %.1f LSB before the drift (%0d hits), %.1f after it (%0d), %.1f after the refresh (%0d), bound %.1f",
          channel, rms[0], hits[0], rms[1], hits[1], rms[2], hits[2], bound);
      checks++;
      foreach (hits[i]) begin
        if (hits[i] < 50) fail($sformatf("channel %0d: only %0d hits in drift window %0d", channel, hits[i], i));
      end
      if (rms[0] > bound) fail($sformatf("channel %0d: error %.1f LSB before the drift", channel, rms[0]));
      if (rms[1] <= bound) fail($sformatf("channel %0d: the drift did not show (%.1f LSB)", channel, rms[1]));
      if (rms[2] > bound) fail($sformatf("channel %0d: error %.1f LSB after the refresh", channel, rms[2]));
    end
  endtask

  task automatic test_drift();
    // Poisson bursts at this rate can fill a FIFO; every loss must still be counted
    board.expect_no_loss = 1'b0;
    sink.ready_percent = 95;
    cal.loose_fine_check = 1'b0;
    poll_status = 1'b1;
    drift_log2 = 13;
    start_calibration(8'h03, 1, 1'b0, drift_log2);
    for (int channel = 0; channel < 2; channel++) begin
      poisson_feed(channel, frame_start(2), frame_start(40), 90.0, 600.0, 2500.0);
    end
    wait_swaps(2, 20 * FRAME);
    wait_count(count + 3000);
    drift_start = count;
    for (int step = 1; step <= 4; step++) begin
      wait_count(count + 64);
      line.set_temperature(1.0 + 0.01 * real'(step));
    end
    drift_done = count;
    wait_swaps(4, 20 * FRAME);
    wait_count(count + 4000);
    gen.restart();
    finish(count / FRAME + 2, model.epoch);
  endtask

  // Calibration accuracy target: one table of 2^14 codes at uniform
  // phases, read back code by code while FROZEN
  task automatic test_accuracy();
    localparam int HITS_LOG2 = 14;
    longint boundary;
    board.expect_no_loss = 1'b1;
    sink.ready_percent = 80;
    line.bubble_percent = 30;
    write_reg(IRQ_ENABLE, 32'(1 << TABLE_SWAP));
    watch_swaps = 1'b1;

    // P0 measured first, so that edges at tap 0 come out in their own cycle
    set_calibration(FROZEN, HITS_LOG2);
    wait_count(frame_start(1) + 100);
    configure(8'h01, 1, 1'b0);
    for (int pulse = 0; pulse < 16; pulse++) begin
      void'(gen.pulse_at_code(0, frame_start(2) + 100 + 60 * pulse, 1 + pulse % 2, 20.0 * PERIOD_PS));
    end
    wait_count(frame_start(2) + 1200);
    set_calibration(CONTINUOUS, HITS_LOG2);

    // Uniform phases from here on
    gen.start_guard_ps = 0.0;
    gen.allow_late = 1'b1;
    exact_round('{0}, 8'h01, HITS_LOG2, 1'b0, 0);
    boundary = (count / FRAME + 1) * FRAME;
    set_calibration(FROZEN, HITS_LOG2);
    cal.abandon();
    wait_count(boundary + 100);
    accuracy_channel = 0;
    accuracy_log2 = HITS_LOG2;
    accuracy_from = count;
    sweep_codes(0, count + 50, 0, line.p0_of(0) - 1, 8);
    finish(count / FRAME + 2, model.epoch);
  endtask

  task automatic run_test(string name);
    case (name)
      "exact": test_exact();
      "burst": test_burst();
      "timeout": test_timeout();
      "disable": test_disable();
      "resolution": test_resolution();
      "reset": test_reset();
      "frozen_bypass": test_frozen_bypass();
      "random": test_random();
      "drift": test_drift();
      "accuracy": test_accuracy();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "exact";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    apb_lock = new(1);
    bfm = new(apb);
    sink = new(axis);
    stream = new(sink);
    line = new(NUM_CHANNELS, NUM_TAPS);
    model = new(NUM_CHANNELS);
    cal = new(NUM_CHANNELS, NUM_TAPS);
    model.cal = cal;
    board = new(model, stream);
    gen = new(line);
    // Codes stay clear of the span, where a metastable tap could make an
    // edge look late
    gen.start_guard_ps = 30.0;
    fork
      sink.run();
      stream.run();
      swap_monitor();
      status_poller();
    join_none
    reset_block(5);
    run_test(test_name);
  end

endmodule
