// Tests of triggered readout, one test a run selected by +TEST. The module
// drives the environment "env" of the top that holds it (tb_tdc_trig on
// eight channels, tb_tdc64 on 64), and runs when bench_selected picks BENCH.
module tdc_trig_tests #(
    parameter int NUM_CHANNELS = 8,
    parameter string BENCH = "trig",
    parameter string DEFAULT_BENCH = "trig"
);

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam logic [63:0] ALL_CHANNELS = (NUM_CHANNELS == 64) ? '1 : (64'd1 << NUM_CHANNELS) - 1;
  localparam int CLOCK_PERIOD = 1740;  // harness time units
  localparam longint STAMP_SPAN = 2 ** 20;
  localparam int TRIGGER_FIFO = 16;
  localparam int EVENT_MARGIN = 1032;  // latest close beyond TRIG_WIN
  localparam int SYNC_BOUND = 8;  // cycles from the pin into the trigger FIFO, at most
  localparam int READ_SLACK = 600;  // a group may still read a window after its trailer
  localparam int OUTPUT_SLACK = 64;  // words between the merger and the port
  localparam int TRAILER_SLACK = 96;  // cycles from a close to its trailer on a ready stream
  localparam int IDLE_BEFORE_SKIP = 8;  // idle cycles before the line model is skipped

  localparam int IRQ_HIT_LOST = 0;
  localparam int IRQ_TRIG_LOST = 1;

  typedef longint cycle_list_t[$];

  bit active;  // this module's bench is the one the run picked
  string test_name;
  bit fast_quiet;  // skip the line model while every line is idle
  int idle_cycles;  // cycles the line model has been idle
  bit check_close;  // the stream is always ready, so events must close within their bound
  longint stall_start;  // the one stall that the close check allows
  longint stall_end = -1;
  int first_epoch;
  longint triggers_fired;  // pulses since the last reset
  bit switches_queued;  // readout switches share the trigger FIFO, so the test checks drops itself

  // QUIET LINES
  // An idle line shows zeros, so long quiet stretches skip the line and
  // reference models, but only once the snapshots still on their way to the
  // port are quiet too. New edges are placed ahead of their cycle, so the
  // driver resumes in time.
  function automatic bit line_idle();
    if (env.line.seen_queue.size() != 0) return 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (env.line.edges[channel].size() != 0 || env.line.base_level[channel] ||
          env.line.held_level[channel] || env.line.last_tap0[channel]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(env.line_driven) begin
    if (active && env.line != null) begin
      idle_cycles = (env.rst_n && line_idle()) ? idle_cycles + 1 : 0;
      env.drive_line = !(fast_quiet && idle_cycles > IDLE_BEFORE_SKIP);
      if (!env.drive_line) begin
        env.tdl_snapshot = '0;
        env.tdl_activity = '0;
      end
    end
  end

  // HELPERS
  task automatic reset_block(int cycles);
    env.reset_block(cycles);
    triggers_fired = 0;
  endtask

  // Triggered readout from the next frame boundary
  task automatic setup(logic [63:0] channels, int edge_mode, int latency, int window);
    env.write_reg(CH_EN_LO, channels[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, channels[63:32]);
    env.write_reg(MODE, mode_value(1'b1, edge_mode, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.write_reg(TRIG_LAT, 32'(latency));
    env.write_reg(TRIG_WIN, 32'(window));
  endtask

  task automatic hits(logic [63:0] channels, longint first_cycle, longint last_cycle,
                      real rate_mhz);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channels[channel]) begin
        void'(env.gen.poisson(channel, first_cycle, last_cycle, rate_mhz, 1000.0, 20000.0));
      end
    end
  endtask

  // Pulses of every channel a few cycles either side of a cycle
  task automatic hits_around(longint cycle);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int side = -4; side <= 4; side += 4) begin
        void'(env.gen.pulse_at_code(channel, cycle + side + channel % 2, 20 + (29 * channel) % 250,
                                    1200.0));
      end
    end
  endtask

  // TRIGGERS
  // The pulse rises at a random phase of a cycle, so the stamp is the count
  // of that cycle.
  task automatic fire(int high_cycles, int low_cycles);
    int phase = $urandom_range(CLOCK_PERIOD - 100, 20);
    @(posedge env.clk);
    #(phase);
    env.trigger = 1'b1;
    if (env.rst_n) begin
      void'(env.model.add_trigger(env.count));
      triggers_fired++;
    end
    #(high_cycles * CLOCK_PERIOD);
    env.trigger = 1'b0;
    #(low_cycles * CLOCK_PERIOD);
  endtask

  task automatic trigger_train(cycle_list_t cycles, int high_cycles, int low_cycles);
    foreach (cycles[i]) begin
      env.wait_count(cycles[i] - 1);
      fire(high_cycles, low_cycles);
    end
  endtask

  function automatic cycle_list_t random_times(longint first_cycle, longint last_cycle, int min_gap,
                                               int max_gap);
    cycle_list_t cycles;
    longint cycle = first_cycle + longint'($urandom_range(max_gap, 0));
    while (cycle < last_cycle) begin
      cycles.push_back(cycle);
      cycle += longint'($urandom_range(max_gap, min_gap));
    end
    return cycles;
  endfunction

  task automatic start_triggers(cycle_list_t cycles);
    fork
      trigger_train(cycles, 2, 2);
    join_none
  endtask

  function automatic int events_received();
    int total = 0;
    foreach (env.stream.frames[i]) begin
      if (env.stream.frames[i].epoch == env.stream.epoch && env.stream.frames[i].is_event) total++;
    end
    return total;
  endfunction

  function automatic int triggered_fired();
    int total = 0;
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].epoch == env.model.epoch && env.model.triggers[i].triggered)
        total++;
    end
    return total;
  endfunction

  function automatic bit event_received(longint number);
    foreach (env.stream.frames[i]) begin
      if (env.stream.frames[i].epoch == env.stream.epoch && env.stream.frames[i].is_event &&
          longint'(env.stream.frames[i].number) == number) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_frame_received(longint frame);
    forever begin
      @(negedge env.clk);
      env.stream.poll();
      if (env.stream.frames.size() > 0 && env.stream.frames[$].epoch == env.stream.epoch &&
          !env.stream.frames[$].is_event && env.stream.frames[$].number >= frame) begin
        break;
      end
    end
  endtask

  // Waits until every trigger of triggered mode has its event or is counted
  // dropped
  task automatic drain_events(longint limit);
    logic [31:0] lost;
    longint started = env.count;
    forever begin
      repeat (256) @(negedge env.clk);
      env.stream.poll();
      env.read_reg(TRIG_LOST, lost);
      if (events_received() + int'(lost) >= triggered_fired()) break;
      if (env.count - started > limit) begin
        env.fail($sformatf(
                 "%0d events and %0d dropped of %0d triggers after %0d cycles",
                 events_received(),
                 lost,
                 triggered_fired(),
                 limit
                 ));
        break;
      end
    end
  endtask

  // One more trigger after the traffic, whose trailer carries every loss
  // still to be reported
  task automatic last_event(longint limit);
    tw_trigger_event final_trigger;
    longint started;
    drain_events(limit);
    fire(2, 2);
    final_trigger = env.model.triggers[$];
    started = env.count;
    while (!event_received(
        final_trigger.number
    )) begin
      @(negedge env.clk);
      env.stream.poll();
      if (env.count - started > limit) begin
        env.fail($sformatf("event %0d of the last trigger not received", final_trigger.number));
        break;
      end
    end
  endtask

  // FINAL CHECKS
  function automatic void note_trailers();
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      if (trigger_item.epoch != env.model.epoch || trigger_item.received == null) continue;
      trigger_item.trailer_count = longint'(trigger_item.received.trailer_cycle) - env.sink_offset;
    end
  endfunction

  // Frames are sent for exactly the triggerless frames
  function automatic void check_frames_sent();
    bit seen[longint];
    longint last = -1;
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      longint  number = longint'(frame.number);
      if (frame.epoch != env.stream.epoch || frame.is_event) continue;
      seen[number] = 1'b1;
      if (number > last) last = number;
      if (env.model.cfg_at(frame_start(number)).triggered) begin
        env.fail($sformatf("frame %0d sent in triggered mode", number));
      end
    end
    for (longint number = 0; number <= last; number++) begin
      if (!env.model.cfg_at(frame_start(number)).triggered && !seen.exists(number)) begin
        env.fail($sformatf("triggerless frame %0d not sent", number));
      end
    end
  endfunction

  // Frames and events leave in the order of their start: a frame's first
  // cycle, an event's trigger cycle
  function automatic void check_stream_order();
    longint cycle_of  [longint];
    longint last = -1;
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].epoch == env.model.epoch) begin
        cycle_of[env.model.triggers[i].number] = env.model.triggers[i].cycle;
      end
    end
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      longint  key;
      if (frame.epoch != env.stream.epoch) continue;
      if (!frame.is_event) key = frame_start(longint'(frame.number));
      else if (cycle_of.exists(longint'(frame.number))) key = cycle_of[longint'(frame.number)];
      else continue;
      if (key < last) begin
        env.fail($sformatf(
                 "%s %0d (from cycle %0d) sent after one from cycle %0d",
                 frame.is_event ? "event" : "frame",
                 frame.number,
                 key,
                 last
                 ));
      end
      last = key;
    end
  endfunction

  // A trigger must be kept when fewer than 16 earlier triggers can still
  // wait, and dropped when 16 earlier ones surely wait. A trigger waits at
  // least until its window end, and no longer than until every group has
  // read its window after its trailer.
  function automatic void check_drops();
    foreach (env.model.triggers[i]) begin
      tw_trigger_event later = env.model.triggers[i];
      int surely_open = 0;
      int maybe_open = 0;
      if (later.epoch != env.model.epoch || !later.triggered) continue;
      foreach (env.model.triggers[j]) begin
        tw_trigger_event earlier = env.model.triggers[j];
        if (earlier.epoch != env.model.epoch || earlier.number >= later.number) continue;
        if (!earlier.triggered || earlier.received == null) continue;
        if (earlier.stop > later.cycle + SYNC_BOUND) surely_open++;
        if (earlier.trailer_count + READ_SLACK >= later.cycle) maybe_open++;
      end
      if (later.received == null && maybe_open < TRIGGER_FIFO) begin
        env.fail($sformatf(
                 "%s dropped with at most %0d earlier events open", later.describe(), maybe_open));
      end
      if (later.received != null && surely_open >= TRIGGER_FIFO) begin
        env.fail($sformatf("%s kept with %0d earlier events open", later.describe(), surely_open));
      end
    end
  endfunction

  // On an always-ready stream each event's trailer follows its close, which
  // comes at the latest TRIG_WIN + 1,032 cycles after the latest of its
  // trigger, its window end and the previous close. The previous close is
  // bounded by its trailer and by its own bound. Across a stall the trailer
  // may wait for the release and then for every word still queued ahead of
  // it.
  function automatic void check_close_bound();
    longint previous = 0;
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      longint window_end;
      longint bound;
      longint latest;
      int window;
      if (trigger_item.epoch != env.model.epoch || trigger_item.received == null) continue;
      window = env.model.cfg_at(trigger_item.cycle).trig_win;
      window_end = trigger_item.start + window;
      if (trigger_item.stop > window_end) window_end = trigger_item.stop;
      bound = trigger_item.cycle;
      if (window_end > bound) bound = window_end;
      if (previous > bound) bound = previous;
      bound += window + EVENT_MARGIN;
      latest = bound;
      if (stall_end >= 0 && bound + TRAILER_SLACK >= stall_start) begin
        if (latest < stall_end) latest = stall_end;
        latest += words_queued(i, latest);
      end
      latest += TRAILER_SLACK;
      if (trigger_item.trailer_count > latest) begin
        env.fail($sformatf(
                 "%s: trailer at %0d, after its close bound %0d",
                 trigger_item.describe(),
                 trigger_item.trailer_count,
                 latest
                 ));
      end
      previous = (trigger_item.trailer_count < bound) ? trigger_item.trailer_count : bound;
    end
  endfunction

  // Words of the events up to the given trigger whose trailers had not
  // left by a cycle
  function automatic longint words_queued(int last, longint cycle);
    longint words = 0;
    for (int i = 0; i <= last; i++) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      if (trigger_item.epoch != env.model.epoch || trigger_item.received == null) continue;
      if (trigger_item.trailer_count >= cycle) words += trigger_item.received.hits.size() + 2;
    end
    return words;
  endfunction

  function automatic void report_loss(int lost);
    int taken = 0;
    int unmatched = 0;
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == env.model.epoch && env.model.hits[i].triggered) taken++;
    end
    foreach (env.board.unmatched_of[channel]) unmatched += env.board.unmatched_of[channel];
    $display(
        "RESULT triggered hits %0d, %0d of them in some window, %0d lost (%.2e), %0d of %0d hit and event pairs not sent",
        taken, taken - unmatched, lost, taken > 0 ? real'(lost) / real'(taken) : 0.0,
        env.board.event_missing, env.board.event_matched + env.board.event_missing);
  endfunction

  // Output time of each event on the port, from its header to its trailer
  function automatic void report_read_cycles();
    longint total = 0;
    longint longest = 0;
    int events = 0;
    int words = 0;
    foreach (env.model.triggers[i]) begin
      tw_frame received = env.model.triggers[i].received;
      longint  cycles;
      if (env.model.triggers[i].epoch != env.model.epoch || received == null) continue;
      cycles = longint'(received.trailer_cycle - received.header_cycle);
      total += cycles;
      words += received.hits.size();
      if (cycles > longest) longest = cycles;
      events++;
    end
    if (events == 0) return;
    $display("RESULT read cycles per event: mean %.1f longest %0d, hit words per event %.1f",
             real'(total) / real'(events), longest, real'(words) / real'(events));
  endfunction

  task automatic finish(bit lossless);
    logic [31:0] value;
    int stat_sum = 0;
    int trailer_sum = 0;
    int dropped = 0;
    int cut_events = 0;
    env.stream.poll();
    env.board.check(first_epoch, env.model.epoch);
    env.board.check_events(first_epoch, env.model.epoch);
    note_trailers();
    check_frames_sent();
    check_stream_order();
    if (!switches_queued) check_drops();
    if (check_close) check_close_bound();
    foreach (env.board.dropped[i]) begin
      if (env.board.dropped[i].epoch == env.model.epoch) dropped++;
    end
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].received != null && env.model.triggers[i].cut) cut_events++;
    end

    // TRIGGER COUNTERS
    env.read_reg(TRIG_COUNT, value);
    if (longint'(value) != triggers_fired) begin
      env.fail($sformatf("TRIG_COUNT reads %0d, %0d triggers sent", value, triggers_fired));
    end
    env.read_reg(TRIG_LOST, value);
    if (int'(value) != dropped) begin
      env.fail($sformatf("TRIG_LOST reads %0d, %0d events not received", value, dropped));
    end

    // LOST HITS
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      int least = env.board.missing_hits_of[channel] + env.board.missing_of[channel];
      int most = env.board.missing_pairs_of[channel] + env.board.unmatched_of[channel] +
          env.board.missing_of[channel];
      env.read_reg(STAT_LOST + 12'(4 * channel), value);
      stat_sum += int'(value);
      if (lossless && value != 0) env.fail($sformatf("STAT_LOST[%0d] reads %0d", channel, value));
      if (int'(value) < least || int'(value) > most) begin
        env.fail($sformatf(
                 "STAT_LOST[%0d] reads %0d, outside %0d to %0d from the missing hits",
                 channel,
                 value,
                 least,
                 most
                 ));
      end
    end
    foreach (env.stream.frames[i]) begin
      if (env.stream.frames[i].epoch == env.stream.epoch)
        trailer_sum += env.stream.frames[i].lost_count;
    end
    if (trailer_sum != stat_sum) begin
      env.fail($sformatf("trailers count %0d lost hits, STAT_LOST %0d", trailer_sum, stat_sum));
    end

    $display(
        "RESULT test=%s triggers=%0d events=%0d cut=%0d dropped=%0d event_hits=%0d missing_pairs=%0d stat_lost=%0d frame_hits=%0d",
        test_name, triggers_fired, env.board.events_checked, cut_events, dropped,
        env.board.event_matched, env.board.event_missing, stat_sum, env.board.matched);
    report_loss(stat_sum);
    report_read_cycles();
    if (env.board.events_checked == 0 || env.board.event_matched == 0)
      env.fail("no event hit was checked");
    env.conclude(test_name);
  endtask

  // TESTS
  // The bring-up script of the requirements, then 4 MHz pulses on every
  // channel of the group while channels 0 to 3 are enabled. Runs stay far
  // shorter than one table's 2^16 codes, so every hit is RAW.
  task automatic test_bringup();
    logic [31:0] value;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 90;
    env.write_reg(CH_EN_LO, 32'h0000_000F);
    env.write_reg(MODE, mode_value(1'b1, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.write_reg(TRIG_LAT, 32'd5750);
    env.write_reg(TRIG_WIN, 32'd575);
    env.write_reg(CAL_CTRL, 32'h0000_1000);
    env.write_reg(PWR_CTRL, 32'h0000_4001);
    env.read_reg(STAT_LOST + 12'(4 * 5), value);
    if (value != 0) env.fail($sformatf("STAT_LOST[5] reads %0d after the script", value));
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(7), 4.0);
    start_triggers(random_times(frame_start(1) + 200, frame_start(7), 300, 2500));
    env.wait_count(frame_start(7) + 7000);
    last_event(40000);
    finish(1'b1);
  endtask

  // Every channel of the group at 4 MHz, at the lossless limit of R11
  task automatic test_group_limit();
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 90;
    setup(ALL_CHANNELS, 0, 5750, 575);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(8), 4.0);
    start_triggers(random_times(frame_start(2) + 1700, frame_start(8), 200, 3000));
    env.wait_count(frame_start(8) + 7000);
    last_event(40000);
    finish(1'b1);
  endtask

  // Windows of 1,000 cycles with triggers 50 to 600 cycles apart, in
  // LEAD_TRAIL or, with +EDGES=2, TOT mode
  task automatic test_overlap();
    int edge_mode = 1;
    void'($value$plusargs("EDGES=%d", edge_mode));
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 80;
    setup(ALL_CHANNELS, edge_mode, 1500, 1000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(5), 2.0);
    start_triggers(random_times(frame_start(1) + 1600, frame_start(5), 50, 600));
    env.wait_count(frame_start(5) + 2000);
    last_event(40000);
    finish(1'b1);
  endtask

  // Sixteen triggers back to back at TRIG_LAT 5750, twice, and each event
  // closes in time (R10). Queued triggers add their waiting time to the
  // span the buffer must hold, so at 4 MHz hits may be lost and must be
  // counted, while at 2 MHz every matched hit is sent in each event.
  task automatic test_burst(real rate_mhz, bit lossless);
    env.board.expect_no_loss = lossless;
    check_close = 1'b1;
    setup(ALL_CHANNELS, 0, 5750, 575);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(7), rate_mhz);
    env.wait_count(frame_start(3) + 100);
    repeat (16) fire(2, 2);
    env.wait_count(frame_start(5) + 1000);
    repeat (16) fire(2 + $urandom_range(3), 2 + $urandom_range(3));
    env.wait_count(frame_start(7) + 2000);
    last_event(60000);
    finish(lossless);
  endtask

  // TRIG_WIN above TRIG_LAT, with windows whose ends are cut by a TRIG_LAT
  // change and by a change to triggerless mode after their trigger (R20)
  task automatic test_late_end();
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 90;
    env.stream.frame_gaps = 1'b1;
    setup(ALL_CHANNELS, 1, 300, 2000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(8) - 50, 2.0);
    for (longint frame = 3; frame <= 5; frame++) hits_around(frame_start(frame));
    cycles = random_times(frame_start(1) + 400, frame_start(2) + 3000, 300, 1500);
    cycles.push_back(frame_start(3) - 700);
    cycles.push_back(frame_start(3) - 150);
    cycles.push_back(frame_start(3) + 100);
    cycles.push_back(frame_start(3) + 2500);
    cycles.push_back(frame_start(5) - 1500);
    cycles.push_back(frame_start(5) - 500);
    cycles.push_back(frame_start(5) - 10);
    cycles.push_back(frame_start(5) + 200);
    start_triggers(cycles);
    env.wait_count(frame_start(2) + 500);
    env.write_reg(TRIG_LAT, 32'd200);
    env.wait_count(frame_start(4) + 500);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    wait_frame_received(7);
    finish(1'b1);
  endtask

  // Seventeen triggers back to back whose windows end 1,900 cycles in the
  // future, so the seventeenth finds sixteen waiting and is dropped
  task automatic test_burst_drop();
    logic [31:0] value;
    longint drop_number;
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    env.write_reg(IRQ_ENABLE, 32'(1 << IRQ_TRIG_LOST));
    setup(ALL_CHANNELS, 0, 100, 2000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(5), 4.0);

    env.wait_count(frame_start(2) + 1000);
    repeat (16) fire(2, 2);
    if (env.irq !== 1'b0) env.fail("interrupt before any trigger was dropped");
    fire(2, 2);
    drop_number = env.model.triggers[$].number;
    repeat (20) @(negedge env.clk);
    if (env.irq !== 1'b1) env.fail("no interrupt after the seventeenth trigger");
    env.read_reg(IRQ_STATUS, value);
    if (!value[IRQ_TRIG_LOST]) env.fail($sformatf("IRQ_STATUS %0h after a dropped trigger", value));
    env.write_reg(IRQ_STATUS, 32'(1 << IRQ_TRIG_LOST));
    repeat (4) @(negedge env.clk);
    if (env.irq !== 1'b0) env.fail("interrupt still set after its status was cleared");

    // Later triggers carry on after the gap
    env.wait_count(frame_start(3) + 3000);
    fire(2, 2);
    env.wait_count(frame_start(3) + 3400);
    fire(3, 5);
    env.wait_count(frame_start(5) + 2000);
    last_event(60000);
    if (event_received(drop_number)) env.fail($sformatf("event %0d was not dropped", drop_number));
    finish(1'b1);
  endtask

  // TRIG_LAT and TRIG_WIN at their limits, written with every bit set
  task automatic test_limits();
    logic [31:0] value;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 90;
    setup(ALL_CHANNELS, 1, 0, 0);
    env.write_reg(TRIG_LAT, 32'hFFFF_FFFF);
    env.write_reg(TRIG_WIN, 32'hFFFF_FFFF);
    env.read_reg(TRIG_LAT, value);
    if (value != 32'd8191) env.fail($sformatf("TRIG_LAT reads %0d", value));
    env.read_reg(TRIG_WIN, value);
    if (value != 32'd4095) env.fail($sformatf("TRIG_WIN reads %0d", value));
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(9), 0.8);
    start_triggers(random_times(frame_start(1) + 6000, frame_start(9), 1000, 6000));
    env.wait_count(frame_start(9) + 1000);
    drain_events(60000);
    env.write_reg(TRIG_WIN, 32'd0);
    env.wait_count(frame_start(11) + 100);
    fire(2, 2);
    last_event(60000);
    finish(1'b1);
  endtask

  // Windows longer than the latency, across frame boundaries
  task automatic test_frame_cross();
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 85;
    setup(ALL_CHANNELS, 1, 300, 800);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(6), 2.0);
    for (longint frame = 2; frame <= 5; frame++) begin
      hits_around(frame_start(frame));
      cycles.push_back(frame_start(frame) - 250 + longint'($urandom_range(200)));
      cycles.push_back(frame_start(frame) + 250 + longint'($urandom_range(20)));
      cycles.push_back(frame_start(frame) + 1500 + longint'($urandom_range(1000)));
    end
    start_triggers(cycles);
    env.wait_count(frame_start(6) + 1000);
    last_event(40000);
    finish(1'b1);
  endtask

  // Windows across the 20-bit stamp wrap, 256 frames after reset
  task automatic test_stamp_wrap();
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 90;
    env.max_cycles = 1200000;
    fast_quiet = 1'b1;
    setup(ALL_CHANNELS, 1, 2000, 1500);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(3), 2.0);
    start_triggers(random_times(frame_start(1) + 2100, frame_start(3), 300, 1500));
    env.wait_count(STAMP_SPAN - 9000);
    hits(ALL_CHANNELS, STAMP_SPAN - 6000, STAMP_SPAN + 6000, 3.0);
    hits_around(STAMP_SPAN);
    cycles = '{
        STAMP_SPAN - 100,
        STAMP_SPAN + 500,
        STAMP_SPAN + 1000,
        STAMP_SPAN + 1700,
        STAMP_SPAN + 2000,
        STAMP_SPAN + 3500,
        STAMP_SPAN + 5000
    };
    trigger_train(cycles, 2, 2);
    env.wait_count(STAMP_SPAN + 7000);
    last_event(40000);
    finish(1'b1);
  endtask

  // The stream stops for 15,000 cycles (+STALL_CYCLES=N) while triggers keep
  // arriving, so the pending windows hold the buffer full, the trigger FIFO
  // fills and events close at their deadlines (R16). Every hit must be sent
  // or counted, and well after the release nothing is lost.
  task automatic test_stall();
    longint stall_cycles = 15000;
    longint stall_start = frame_start(3) + 500;
    longint release_count;
    longint recovered;
    longint last_cycle;
    longint bound = 0;
    int late_words = 0;
    int closed_in_stall = 0;
    int stall_arrivals = 0;
    void'($value$plusargs("STALL_CYCLES=%d", stall_cycles));
    release_count = stall_start + stall_cycles;
    recovered = release_count + 2000 + 3500 + 3000;
    last_cycle = (release_count / FRAME + 6) * FRAME;
    env.board.expect_no_loss = 1'b1;
    setup(ALL_CHANNELS, 0, 2000, 1500);
    hits(ALL_CHANNELS, frame_start(1) + 50, last_cycle, 6.0);
    start_triggers(random_times(frame_start(1) + 2100, last_cycle, 800, 2000));
    env.wait_count(stall_start);
    env.sink.stall(int'(stall_cycles));
    env.wait_count(last_cycle + 4000);
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == env.model.epoch && env.model.hits[i].cycle < recovered) begin
        env.model.hits[i].may_lose = 1'b1;
      end
      if (env.model.hits[i].cycle >= stall_start && env.model.hits[i].cycle < release_count) begin
        stall_arrivals++;
      end
    end
    last_event(80000);
    env.stream.poll();
    env.board.link_events(first_epoch, env.model.epoch);
    note_trailers();

    // Events whose deadline bound passed during the stall closed then. Those
    // sent wholly after it began can only hold the words that were already
    // between the merger and the port.
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      int window;
      if (trigger_item.epoch != env.model.epoch || trigger_item.received == null) continue;
      if (trigger_item.trailer_count < stall_start) begin
        bound = trigger_item.trailer_count;
        continue;
      end
      window = env.model.cfg_at(trigger_item.cycle).trig_win;
      if (trigger_item.cycle > bound) bound = trigger_item.cycle;
      if (trigger_item.start + window > bound) bound = trigger_item.start + window;
      bound += window + EVENT_MARGIN;
      if (bound >= release_count) break;
      closed_in_stall++;
      if (longint'(trigger_item.received.header_cycle) - env.sink_offset >= stall_start) begin
        late_words += trigger_item.received.hits.size();
      end
    end
    $display(
        "RESULT stall: %0d hits arrived during it, %0d events due to close in it sent %0d hit words",
        stall_arrivals, closed_in_stall, late_words);
    if (closed_in_stall == 0) env.fail("no event was due to close during the stall");
    if (late_words > OUTPUT_SLACK) begin
      env.fail($sformatf("%0d hit words sent in events due to close during the stall", late_words));
    end
    finish(1'b0);
  endtask

  // Triggerless to triggered, a TRIG_LAT change and back, with hits and
  // triggers at every boundary (R8)
  task automatic test_mode_change();
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 85;
    env.stream.frame_gaps = 1'b1;
    env.write_reg(CH_EN_LO, ALL_CHANNELS[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, ALL_CHANNELS[63:32]);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.write_reg(TRIG_LAT, 32'd5750);
    env.write_reg(TRIG_WIN, 32'd575);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(10) - 50, 2.0);
    for (longint frame = 2; frame <= 8; frame++) hits_around(frame_start(frame));

    cycles = '{
        frame_start(2) + 1500,
        frame_start(3) + 20,
        frame_start(3) + 2000,
        frame_start(3) + 5500,
        frame_start(3) + 5900,
        frame_start(5) - 60,
        frame_start(5) - 12,
        frame_start(5) + 10,
        frame_start(5) + 700,
        frame_start(6) + 1000,
        frame_start(7) - 100,
        frame_start(7) - 20,
        frame_start(7) + 10,
        frame_start(7) + 3000
    };
    start_triggers(cycles);
    env.wait_count(frame_start(2) + 500);
    env.write_reg(MODE, mode_value(1'b1, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.wait_count(frame_start(4) + 500);
    env.write_reg(TRIG_LAT, 32'd1000);
    env.wait_count(frame_start(6) + 500);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    wait_frame_received(10);
    finish(1'b1);
  endtask

  // Reset while an event is sent, then a trigger and an APB read in the
  // first cycle after reset. The trigger is taken in triggerless mode and
  // uses up event number 0.
  task automatic test_reset_event();
    cycle_list_t cycles;
    logic [31:0] value;
    logic slverr;
    longint first_cycle = -1;
    first_epoch = env.model.epoch;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 90;
    setup(ALL_CHANNELS, 1, 2000, 1000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(4), 3.0);
    cycles = random_times(frame_start(1) + 2100, frame_start(3) + 600, 300, 900);
    cycles.push_back(frame_start(3) + 934);
    start_triggers(cycles);
    env.wait_count(frame_start(3) + 1234);

    env.enter_reset();
    repeat (8) @(negedge env.clk);
    env.line.clear();
    env.model.reset();
    env.stream.reset();
    env.gen.restart();
    triggers_fired = 0;
    fork
      begin
        @(negedge env.clk);
        env.sink.active = 1'b1;
        env.rst_n = 1'b1;
      end
      env.bfm.read(ID, value, slverr);
      begin
        @(negedge env.clk);
        #($urandom_range(CLOCK_PERIOD / 2 - 100, 100));
        env.trigger = 1'b1;
        first_cycle = env.count;
        void'(env.model.add_trigger(env.count));
        triggers_fired++;
        #(2 * CLOCK_PERIOD);
        env.trigger = 1'b0;
      end
    join
    if (value !== 32'h5457_4443 || slverr !== 1'b0) begin
      env.fail($sformatf("first read after reset: ID %08h PSLVERR %b", value, slverr));
    end
    if (first_cycle != 0) env.fail($sformatf("trigger after reset in cycle %0d", first_cycle));
    @(negedge env.clk);
    env.sink_offset = longint'(env.sink.cycle) - env.count;

    setup(ALL_CHANNELS, 1, 2000, 1000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(4), 3.0);
    start_triggers(random_times(frame_start(1) + 2100, frame_start(4), 300, 900));
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == first_epoch) env.model.hits[i].may_lose = 1'b1;
    end
    env.wait_count(frame_start(4) + 2000);
    last_event(40000);
    finish(1'b1);
  endtask

  // A pulse on the trigger pin across the end of a seven-cycle reset. The
  // pin's level at the last reset edge counts as old, so a pulse that is
  // high there makes no trigger, while one first high at the edge that ends
  // cycle 0 takes number 0 in triggerless mode. Each round then sends one
  // pulse in triggered mode, whose event must carry the next number.
  localparam int PULSE_RESET_CYCLES = 7;

  // rise_cycle 1 to 7 is the reset cycle in which the pin rises, 8 is
  // cycle 0 after reset. The pin falls high_after cycles after the release.
  task automatic pulse_across_reset(int rise_cycle, int high_after);
    longint rise_count = -1;
    env.enter_reset();
    fork
      begin
        if (rise_cycle == 1) begin
          #($urandom_range(CLOCK_PERIOD / 2 - 100, 100));
        end else begin
          repeat (rise_cycle - 1) @(posedge env.clk);
          #($urandom_range(CLOCK_PERIOD - 100, 100));
        end
        env.trigger = 1'b1;
        rise_count = env.count;
        wait (env.rst_n === 1'b1);
        #(high_after * CLOCK_PERIOD);
        env.trigger = 1'b0;
      end
      begin
        repeat (PULSE_RESET_CYCLES) @(negedge env.clk);
        env.leave_reset();
        triggers_fired = 0;
      end
    join
    if (rise_cycle > PULSE_RESET_CYCLES) begin
      if (rise_count != 0) env.fail($sformatf("pin rose in cycle %0d, not 0", rise_count));
      void'(env.model.add_trigger(0));
      triggers_fired++;
    end
    @(negedge env.clk);
    env.sink_offset = longint'(env.sink.cycle) - env.count;
  endtask

  task automatic test_reset_pulse();
    localparam int LATENCY = 1000;
    localparam int WINDOW = 400;
    logic [31:0] value;
    env.board.expect_no_loss = 1'b1;
    for (int round = 0; round < 4; round++) begin
      int rise_cycle;
      int high_after = $urandom_range(8, 3);
      longint trigger_cycle;
      longint expected_count;
      tw_trigger_event pulse;
      case (round)
        0: rise_cycle = 5;
        1: rise_cycle = PULSE_RESET_CYCLES;
        2: rise_cycle = $urandom_range(PULSE_RESET_CYCLES, 1);
        default: rise_cycle = PULSE_RESET_CYCLES + 1;
      endcase
      expected_count = (rise_cycle > PULSE_RESET_CYCLES) ? 1 : 0;
      $display("reset_pulse round %0d: pin rises in %s, falls %0d cycles after the release", round,
               rise_cycle > PULSE_RESET_CYCLES ? "cycle 0" : $sformatf("reset cycle %0d", rise_cycle),
               high_after);
      pulse_across_reset(rise_cycle, high_after);

      env.wait_count(200);
      env.read_reg(TRIG_COUNT, value);
      if (longint'(value) != expected_count || triggers_fired != expected_count) begin
        env.fail($sformatf("round %0d: TRIG_COUNT reads %0d after the reset pulse, expected %0d",
                           round, value, expected_count));
      end

      // One pulse in triggered mode, with hits in its window
      setup(ALL_CHANNELS, 1, LATENCY, WINDOW);
      trigger_cycle = frame_start(1) + 1200 + longint'($urandom_range(300));
      hits(ALL_CHANNELS, trigger_cycle - LATENCY - 100, trigger_cycle - LATENCY + WINDOW + 100, 3.0);
      env.wait_count(trigger_cycle - 1);
      fire(2, 2);
      pulse = env.model.triggers[$];
      if (pulse.cycle != trigger_cycle || pulse.number != expected_count) begin
        env.fail($sformatf("round %0d: %s fired, expected cycle %0d number %0d", round,
                           pulse.describe(), trigger_cycle, expected_count));
      end
      while (events_received() == 0 && env.count < trigger_cycle + WINDOW + EVENT_MARGIN + 200) begin
        @(negedge env.clk);
        env.stream.poll();
      end
      if (!event_received(pulse.number)) begin
        env.fail($sformatf(
                 "round %0d: no event numbered %0d (%0d events)", round, pulse.number, events_received()
                 ));
      end
      env.read_reg(TRIG_COUNT, value);
      if (longint'(value) != expected_count + 1) begin
        env.fail($sformatf("round %0d: TRIG_COUNT reads %0d after the pulse, expected %0d", round,
                           value, expected_count + 1));
      end
      env.wait_count(env.count + 100);
    end
    finish(1'b1);
  endtask

  // Channels 0 to 7 in triggered mode with pulses at 0.02 a cycle, six pin
  // triggers a thousand cycles apart and a switch to TRIGGERLESS at the
  // boundary after the traffic. The events must all leave before frame 4,
  // the first frame of the new mode. The load lies far above the lossless
  // limit, so hits may be lost if counted.
  task automatic test_switch_behind_events();
    localparam longint FIRST_HIT = frame_start(1) + 2;
    localparam longint LAST_HIT = frame_start(3) + 2;
    localparam real TAP_PS = PERIOD_PS / 268.0;
    cycle_list_t cycles;
    check_close = 1'b1;
    env.board.mixed_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.gen.min_gap_ps = 40.0 * TAP_PS;
    setup(64'h0000_0000_0000_00FF, 1, 3725, 2528);
    env.write_reg(CAL_CTRL, 32'h0000_1002);
    for (int channel = 0; channel < 8; channel++) begin
      void'(env.gen.poisson(channel, FIRST_HIT, LAST_HIT, 0.02e6 / PERIOD_PS, 40.0 * TAP_PS,
                            300.0 * TAP_PS));
    end
    for (int i = 0; i < 6; i++) cycles.push_back(5100 + 1000 * i + longint'($urandom_range(40)));
    start_triggers(cycles);
    env.wait_count(LAST_HIT + 10);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    wait_frame_received(6);
    if (events_received() != 6) env.fail($sformatf("%0d events received, 6 due", events_received()));
    finish(1'b0);
  endtask

  // Every channel at 8 MHz keeps about 700 live hits against the 512-entry
  // buffer (R11). Every loss must be counted and the events go on. From
  // frame 7 the rate drops to 1 MHz, and later hits are all sent.
  task automatic test_above_limit();
    logic [31:0] value;
    longint recovered = frame_start(7) + 5750 + 575 + 3000;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent   = 90;
    env.write_reg(IRQ_ENABLE, 32'(1 << IRQ_HIT_LOST));
    setup(ALL_CHANNELS, 0, 5750, 575);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(7), 8.0);
    hits(ALL_CHANNELS, frame_start(7), frame_start(11), 1.0);
    start_triggers(random_times(frame_start(2) + 1700, frame_start(11), 500, 3000));
    env.wait_count(frame_start(11) + 7000);
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == env.model.epoch && env.model.hits[i].cycle < recovered) begin
        env.model.hits[i].may_lose = 1'b1;
      end
    end
    last_event(60000);
    env.read_reg(IRQ_STATUS, value);
    if (!value[IRQ_HIT_LOST]) env.fail("HIT_LOST not in IRQ_STATUS above the limit");
    if (env.irq !== 1'b1) env.fail("no interrupt for lost hits");
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic [31:0] lost;
      env.read_reg(STAT_LOST + 12'(4 * channel), lost);
      value = (channel == 0) ? lost : value + lost;
    end
    if (value == 0) env.fail("no hit lost above the limit");
    finish(1'b0);
  endtask

  function automatic void note_stall(longint first_cycle, longint cycles);
    stall_start = first_cycle;
    stall_end   = first_cycle + cycles;
  endfunction

  // Every hit of the epoch before a cycle may be lost, if counted
  function automatic void allow_loss_before(longint cycle);
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == env.model.epoch && env.model.hits[i].cycle < cycle) begin
        env.model.hits[i].may_lose = 1'b1;
      end
    end
  endfunction

  task automatic read_lost_total(output int total);
    total = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic [31:0] lost;
      env.read_reg(STAT_LOST + 12'(4 * channel), lost);
      total += int'(lost);
    end
  endtask

  // Windows of 40 cycles that start 0 to 12 cycles into a frame or into a
  // 128-cycle slot of the time index, and are scanned a few tens of cycles
  // later. Hits run for eight frames, so the index holds an older entry for
  // every slot.
  task automatic test_boundary_scan();
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    setup(ALL_CHANNELS, 1, 16, 40);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(10), 4.0);
    for (longint frame = 2; frame <= 9; frame++) hits_around(frame_start(frame));
    for (longint slot = frame_start(2) / 128; slot < frame_start(10) / 128; slot++) begin
      cycles.push_back(slot * 128 + 16 + longint'($urandom_range(12)));
    end
    start_triggers(cycles);
    env.wait_count(frame_start(10) + 200);
    last_event(40000);
    finish(1'b1);
  endtask

  // The buffer overflows in TOT mode, with pulses at 10 MHz and a stall of
  // 8,000 cycles while triggers keep coming. Every loss is counted,
  // events close within their bound, and once the overload has left the
  // latency span nothing is lost.
  task automatic test_full_buffer();
    longint stall_start = frame_start(3) + 500;
    longint recovered = frame_start(6) + 5750 + 575 + 3000;
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    setup(ALL_CHANNELS, 2, 5750, 575);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(6), 10.0);
    hits(ALL_CHANNELS, frame_start(6), frame_start(11), 1.0);
    start_triggers(random_times(frame_start(2) + 1700, frame_start(11), 300, 2500));
    env.wait_count(stall_start);
    env.sink.stall(8000);
    note_stall(stall_start, 8000);
    env.wait_count(frame_start(11) + 7000);
    allow_loss_before(recovered);
    last_event(60000);
    finish(1'b0);
  endtask

  // Hits only inside the windows of the given triggers, so that every hit
  // missing from its events must be counted lost
  task automatic hits_in_windows(cycle_list_t triggers, int latency, int window, real rate_mhz);
    longint first = -1;
    longint last = -1;
    foreach (triggers[i]) begin
      longint start = triggers[i] - latency;
      if (first >= 0 && start > last) begin
        hits(ALL_CHANNELS, first, last, rate_mhz);
        first = -1;
      end
      if (first < 0) first = start;
      if (start + window > last) last = start + window;
    end
    if (first >= 0) hits(ALL_CHANNELS, first, last, rate_mhz);
  endtask

  // Ten triggers 150 cycles apart at TRIG_LAT 5750 wait behind a stall of
  // 12,000 cycles. The last events are read more than 16,384 cycles
  // after their window start. Hits lie only in windows, and every one
  // must be sent once in each of its events or counted lost.
  task automatic test_stall_queue();
    longint stall_start = frame_start(3);
    longint release_count = stall_start + 12000;
    longint recovered = release_count + 5750 + 575 + 3000;
    cycle_list_t cycles;
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    setup(ALL_CHANNELS, 0, 5750, 575);
    cycles = random_times(frame_start(1) + 5800, stall_start - 2000, 800, 2500);
    for (int i = 0; i < 10; i++) cycles.push_back(stall_start + 100 + 150 * i);
    cycles = {cycles, random_times(release_count + 2000, frame_start(10), 800, 2500)};
    hits_in_windows(cycles, 5750, 575, 4.0);
    start_triggers(cycles);
    env.wait_count(stall_start);
    env.sink.stall(12000);
    note_stall(stall_start, 12000);
    env.wait_count(frame_start(10) + 7000);
    allow_loss_before(recovered);
    last_event(60000);
    finish(1'b0);
  endtask

  // Fourteen triggers wait behind a stall when the readout changes to
  // TRIGGERLESS. Their events are sent before the frames, and no event
  // number comes again in the next triggered period. Short pulses then run
  // through the drain of the queue, where the trigger unit goes idle, and a
  // long pulse spans the change back to TRIGGERED. Each must be counted once.
  task automatic test_mode_queue();
    longint change = frame_start(3);
    longint back = frame_start(6);
    int edge_mode = 1;
    real rate_mhz = 3.0;
    void'($value$plusargs("EDGES=%d", edge_mode));
    void'($value$plusargs("RATE=%f", rate_mhz));
    env.board.expect_no_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.max_cycles = 120000;
    setup(ALL_CHANNELS, edge_mode, 1500, 800);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(10) - 50, rate_mhz);
    trigger_train(random_times(frame_start(1) + 1600, frame_start(2) + 3000, 400, 1200), 2, 2);
    env.write_reg(MODE, mode_value(1'b0, edge_mode, 1'b0));
    env.write_reg(APPLY, 32'd1);

    // Queue full at the change
    env.wait_count(change - 300);
    env.sink.stall(1500);
    env.wait_count(change - 200);
    repeat (14) fire(2, 2);

    // Pulses through the idle entry
    env.wait_count(change + 4);
    while (env.count < change + 4000) fire(2, 2);

    // A pulse across the idle exit
    env.wait_count(frame_start(5) + 100);
    env.write_reg(MODE, mode_value(1'b1, edge_mode, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.wait_count(back - 600);
    fire(1200, 2);

    trigger_train(random_times(back + 1600, frame_start(8) - 500, 300, 1200), 2, 2);
    env.write_reg(MODE, mode_value(1'b0, edge_mode, 1'b0));
    env.write_reg(APPLY, 32'd1);
    wait_frame_received(10);
    finish(1'b1);
  endtask

  // TRIG_WIN 2000 above TRIG_LAT 300, 8 MHz on every channel and a stall of
  // 10,000 cycles, so the buffer is full while windows wait. Hits that find
  // no place are counted as they come: at the release STAT_LOST holds every
  // hit of the stall beyond what the buffers, FIFOs and output path hold.
  // After the release the group's later hits are all sent.
  task automatic test_late_full();
    localparam int BUFFER_HITS = 512;
    localparam int FIFO_HITS = 8;
    longint stall_start = frame_start(3);
    longint release_count = stall_start + 10000;
    longint recovered = frame_start(6) + 2400;
    longint read_start = release_count - 60;
    int groups = (NUM_CHANNELS + 7) / 8;
    int arrivals = 0;
    int held_most;
    int lost_seen;
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    setup(ALL_CHANNELS, 0, 300, 2000);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(6), 8.0);
    hits(ALL_CHANNELS, frame_start(6), frame_start(10), 1.0);
    start_triggers(random_times(frame_start(1) + 500, frame_start(10), 1000, 1500));
    env.wait_count(stall_start);
    env.sink.stall(10000);
    note_stall(stall_start, 10000);

    env.wait_count(read_start);
    read_lost_total(lost_seen);
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == env.model.epoch && env.model.hits[i].cycle >= stall_start &&
          env.model.hits[i].cycle < read_start - 20) begin
        arrivals++;
      end
    end
    held_most = groups * BUFFER_HITS + NUM_CHANNELS * FIFO_HITS + OUTPUT_SLACK;
    $display(
        "RESULT late_full: %0d hits in the stall, %0d counted lost at its end, at most %0d held",
        arrivals, lost_seen, held_most);
    if (arrivals <= held_most) env.fail("the stall did not overflow the buffer");
    if (lost_seen < arrivals - held_most) begin
      env.fail($sformatf(
               "%0d hits arrived in the stall and %0d were counted lost, at most %0d can be held",
               arrivals,
               lost_seen,
               held_most
               ));
    end

    env.wait_count(frame_start(10) + 3000);
    allow_loss_before(recovered);
    last_event(60000);
    finish(1'b0);
  endtask

  // Windows at the largest TRIG_LAT and TRIG_WIN, cut at the boundary where
  // triggered readout starts and read thousands of cycles after it, in LEAD
  // mode at 2 MHz, inside the lossless limit. With +STALL_CYCLES=N the
  // stream stalls from just before the second trigger, and with +HALF the
  // resolution changes at frame 3 while its event waits. Above 2 MHz
  // (+RATE=N) the buffer fills, at 6 MHz before the second trigger, so hits
  // may be lost but must be counted. The rate drops to 1 MHz from frame 4 so
  // that every loss is reported in an event trailer.
  task automatic test_cut_late();
    cycle_list_t cycles;
    int stall_cycles = 0;
    real rate_mhz = 2.0;
    bit half_from_3 = $test$plusargs("HALF");
    void'($value$plusargs("STALL_CYCLES=%d", stall_cycles));
    void'($value$plusargs("RATE=%f", rate_mhz));
    env.board.expect_no_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.write_reg(CH_EN_LO, ALL_CHANNELS[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, ALL_CHANNELS[63:32]);
    env.write_reg(MODE, mode_value(1'b0, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    hits(ALL_CHANNELS, frame_start(1) + 50, frame_start(4), rate_mhz);
    hits(ALL_CHANNELS, frame_start(4), frame_start(7) - 50, rate_mhz > 2.0 ? 1.0 : rate_mhz);
    env.wait_count(frame_start(1) + 500);
    env.write_reg(TRIG_LAT, 32'd8191);
    env.write_reg(TRIG_WIN, 32'd4095);
    env.write_reg(MODE, mode_value(1'b1, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    cycles = '{
        frame_start(2) + 2000,
        frame_start(2) + 6700,
        frame_start(2) + 7500,
        frame_start(4) + 100,
        frame_start(4) + 3000,
        frame_start(5) + 2500
    };
    start_triggers(cycles);
    if (half_from_3) begin
      env.wait_count(frame_start(2) + 6000);
      env.write_reg(MODE, mode_value(1'b1, 0, 1'b1));
      env.write_reg(APPLY, 32'd1);
    end
    if (stall_cycles > 0) begin
      env.wait_count(frame_start(2) + 6500);
      env.sink.stall(stall_cycles);
      note_stall(frame_start(2) + 6500, stall_cycles);
    end
    env.wait_count(frame_start(5) + 3000);
    env.write_reg(MODE, mode_value(1'b0, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    wait_frame_received(7);
    if (rate_mhz > 2.0) allow_loss_before(frame_start(5));
    finish(rate_mhz <= 2.0);
  endtask

  // The stream stops in a busy triggerless frame, and the host then toggles
  // the readout mode at 20 boundaries in a row with triggers in three of the
  // triggered frames. Nothing leaves the queue, so the switches count against
  // the 16 trigger places and the 20th switch finds all 32 places taken. The
  // release comes 3,500 cycles before the next boundary, far more than the
  // rest of the blocked frame needs to leave, so the held switch must act
  // there. The block must then run without loss.
  task automatic test_queue_full();
    localparam int QUEUE_PLACES = 32;
    localparam int SWITCHES = 20;
    localparam int LATENCY = 1000;
    localparam int WINDOW = 575;
    longint stall_start = frame_start(2) + 100;
    longint held_boundary = frame_start(2 + SWITCHES);
    longint release_count = held_boundary + 600;
    longint taken_boundary = frame_start(3 + SWITCHES);
    longint last_frame = 3 + SWITCHES + 3;
    int triggers_in[int];
    int places = 0;
    int kept = 0;
    int sent_before = 0;
    int first_after = -1;
    bit numbers_seen[longint];
    cycle_list_t stall_triggers;

    env.board.expect_no_loss = 1'b1;
    env.board.mixed_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.max_cycles = 200000;
    switches_queued = 1'b1;
    check_close = 1'b1;
    fast_quiet = 1'b1;
    triggers_in[3] = 7;
    triggers_in[5] = 8;
    triggers_in[7] = 3;

    // Triggerless from frame 1
    env.write_reg(CH_EN_LO, ALL_CHANNELS[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, ALL_CHANNELS[63:32]);
    env.write_reg(MODE, mode_value(1'b0, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.write_reg(TRIG_LAT, 32'(LATENCY));
    env.write_reg(TRIG_WIN, 32'(WINDOW));

    // Hits on the even channels, a burst in the blocked frame
    for (int channel = 0; channel < NUM_CHANNELS; channel += 2) begin
      void'(env.gen.poisson(channel, frame_start(1) + 50, frame_start(last_frame + 2), 0.4, 1000.0,
                            20000.0));
    end
    hits(ALL_CHANNELS, frame_start(2) + 300, frame_start(2) + 1800, 6.0);

    env.wait_count(stall_start);
    env.sink.stall(int'(release_count - stall_start));
    note_stall(stall_start, release_count - stall_start);

    // One switch at every boundary, triggers mid-frame
    foreach (triggers_in[frame]) begin
      hits_around(frame_start(frame) + 1200 - LATENCY + 250);
      for (int i = 0; i < triggers_in[frame]; i++) begin
        stall_triggers.push_back(frame_start(frame) + 1200 + 350 * i);
      end
    end
    start_triggers(stall_triggers);
    for (int switch_index = 1; switch_index <= SWITCHES; switch_index++) begin
      env.wait_count(frame_start(2 + switch_index) - 1500);
      env.write_reg(MODE, mode_value(switch_index % 2 == 1, 0, 1'b0));
      env.write_reg(APPLY, 32'd1);
    end
    if (env.count >= held_boundary - 100) env.fail("last switch written too late");
    env.model.defer_readout(held_boundary, taken_boundary);

    // Normal readout after the release
    env.wait_count(frame_start(last_frame - 1) - 1500);
    env.write_reg(MODE, mode_value(1'b1, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    start_triggers(random_times(
                   frame_start(last_frame - 1) + 1200, frame_start(last_frame + 1), 600, 1500));
    env.wait_count(frame_start(last_frame + 1) + 2000);
    allow_loss_before(taken_boundary);
    last_event(60000);
    env.stream.poll();
    env.board.link_events(first_epoch, env.model.epoch);

    // QUEUE PLACES
    // Each switch from the first boundary of the stall takes a place, and a
    // trigger is kept only while fewer than 16 places are taken.
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      bit expect_kept;
      if (trigger_item.epoch != env.model.epoch || !trigger_item.triggered) continue;
      if (trigger_item.cycle < frame_start(3) || trigger_item.cycle >= release_count) continue;
      places = kept + int'((trigger_item.cycle - frame_start(2)) / FRAME);
      expect_kept = places < TRIGGER_FIFO;
      if (expect_kept) kept++;
      if ((trigger_item.received != null) != expect_kept) begin
        env.fail($sformatf(
                 "%s %s with %0d places taken",
                 trigger_item.describe(),
                 expect_kept ? "dropped" : "kept",
                 places
                 ));
      end
    end
    places = kept + SWITCHES - 1;
    if (places != QUEUE_PLACES) env.fail($sformatf("%0d places taken at the held switch", places));

    // WHERE THE HELD SWITCH ACTED
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      if (frame.epoch != env.stream.epoch) continue;
      if (frame.is_event) begin
        if (numbers_seen.exists(longint'(frame.number))) begin
          env.fail($sformatf("event %0d sent twice", frame.number));
        end
        numbers_seen[longint'(frame.number)] = 1'b1;
        continue;
      end
      if (frame.number >= held_boundary / FRAME && frame.number < taken_boundary / FRAME) begin
        sent_before++;
      end
      if (frame.number >= taken_boundary / FRAME && first_after < 0)
        first_after = int'(frame.number);
    end
    $display(
        "RESULT queue_full: %0d triggers kept in the stall, switch held from frame %0d acted at frame %0d",
        kept, held_boundary / FRAME, first_after);
    if (sent_before != 0)
      env.fail($sformatf("%0d frames sent while the switch was held", sent_before));
    if (first_after != taken_boundary / FRAME) begin
      env.fail(
          $sformatf(
          "first frame after the held switch is %0d, %0d due", first_after, taken_boundary / FRAME
          ));
    end
    finish(1'b0);
  endtask

  // APPLY reads 1 while written values are not yet active. The model's
  // answer is taken at the read's first cycle, far from any boundary.
  task automatic check_apply(string when);
    logic [31:0] value;
    logic [31:0] expected = {31'd0, env.model.apply_reads(env.count)};
    env.read_reg(APPLY, value);
    if (value !== expected) begin
      env.fail($sformatf("APPLY reads %0h %s, expected %0h", value, when, expected));
    end
  endtask

  // The queue is filled as in queue_full, so the switch to TRIGGERLESS
  // applied for frame 22 finds all 32 places taken and waits while the
  // stream stays stalled. A further APPLY in frame 22 keeps that switch and
  // changes the channels and edges, so its values wait as well. The APPLY
  // in frame 23 asks for the mode in force, TRIGGERED, so its values need no
  // place and are active from frame 24 with no switch. After the release
  // the block must run triggered on the new channels and edges until the
  // plain switch at frame 28. With +KEEP_WAITING the APPLY of frame 23 is
  // left out, and the values of frame 22 must become active together at
  // frame 25, the first boundary after the release. A plain switch then
  // brings back TRIGGERED for frames 26 and 27.
  task automatic test_queue_apply();
    localparam int SWITCHES = 20;
    localparam int LATENCY = 1000;
    localparam int WINDOW = 575;
    localparam logic [63:0] FEWER_CHANNELS = 64'h0F0F_0F0F_0F0F_0F0F;
    logic [63:0] fewer = ALL_CHANNELS & FEWER_CHANNELS;
    longint stall_start = frame_start(2) + 100;
    longint held_boundary = frame_start(2 + SWITCHES);
    longint back_boundary = held_boundary + 2 * FRAME;
    longint release_count = back_boundary + 600;
    longint free_boundary = back_boundary + FRAME;
    longint switch_boundary = free_boundary + 3 * FRAME;
    longint last_frame = switch_boundary / FRAME + 2;
    bit keep_waiting = $test$plusargs("KEEP_WAITING");
    longint first_due = keep_waiting ? free_boundary : switch_boundary;
    int triggers_in[int];
    int kept = 0;
    int sent_before = 0;
    int first_after = -1;
    bit numbers_seen[longint];
    cycle_list_t stall_triggers;
    cycle_list_t later_triggers;
    logic [31:0] value;

    env.board.expect_no_loss = 1'b1;
    env.board.mixed_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.max_cycles = 200000;
    switches_queued = 1'b1;
    check_close = 1'b1;
    fast_quiet = 1'b1;
    triggers_in[3] = 7;
    triggers_in[5] = 8;
    triggers_in[7] = 3;
    env.model.queue_full_between(held_boundary, free_boundary);

    // Triggerless from frame 1
    env.write_reg(CH_EN_LO, ALL_CHANNELS[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, ALL_CHANNELS[63:32]);
    env.write_reg(MODE, mode_value(1'b0, 0, 1'b0));
    env.write_reg(APPLY, 32'd1);
    env.write_reg(TRIG_LAT, 32'(LATENCY));
    env.write_reg(TRIG_WIN, 32'(WINDOW));

    // Hits on the even channels, a burst in the blocked frame
    for (int channel = 0; channel < NUM_CHANNELS; channel += 2) begin
      void'(env.gen.poisson(channel, frame_start(1) + 50, frame_start(last_frame + 1), 0.4, 1000.0,
                            20000.0));
    end
    hits(ALL_CHANNELS, frame_start(2) + 300, frame_start(2) + 1800, 6.0);

    env.wait_count(stall_start);
    env.sink.stall(int'(release_count - stall_start));
    note_stall(stall_start, release_count - stall_start);

    // One switch at every boundary, triggers mid-frame
    foreach (triggers_in[frame]) begin
      hits_around(frame_start(frame) + 1200 - LATENCY + 250);
      for (int i = 0; i < triggers_in[frame]; i++) begin
        stall_triggers.push_back(frame_start(frame) + 1200 + 350 * i);
      end
    end
    stall_triggers.push_back(held_boundary + 2500);
    stall_triggers.push_back(held_boundary + FRAME + 2500);
    start_triggers(stall_triggers);
    for (int switch_index = 1; switch_index <= SWITCHES; switch_index++) begin
      env.wait_count(frame_start(2 + switch_index) - 1500);
      env.write_reg(MODE, mode_value(switch_index % 2 == 1, 0, 1'b0));
      env.write_reg(APPLY, 32'd1);
    end
    if (env.count >= held_boundary - 100) env.fail("last switch written too late");

    // Further APPLY that keeps the switch
    env.wait_count(held_boundary + 300);
    check_apply("with the switch waiting");
    env.wait_count(held_boundary + 1000);
    env.write_reg(CH_EN_LO, fewer[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, fewer[63:32]);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    check_apply("after the APPLY that keeps the switch");

    // Further APPLY back to the mode in force
    env.wait_count(held_boundary + FRAME + 300);
    check_apply("with the new values waiting");
    if (!keep_waiting) begin
      env.wait_count(held_boundary + FRAME + 1000);
      env.write_reg(MODE, mode_value(1'b1, 1, 1'b0));
      env.write_reg(APPLY, 32'd1);
      check_apply("after the APPLY back to TRIGGERED");
    end
    env.wait_count(back_boundary + 300);
    check_apply("in the last frame of the stall");
    env.wait_count(free_boundary + 300);
    check_apply("after the first boundary with a free place");

    // Triggered readout after the release, then a plain switch
    if (keep_waiting) begin
      env.write_reg(MODE, mode_value(1'b1, 1, 1'b0));
      env.write_reg(APPLY, 32'd1);
      check_apply("after the switch back to TRIGGERED");
    end
    later_triggers = random_times(keep_waiting ? free_boundary + FRAME + 1200 : free_boundary + 1200,
                                  switch_boundary - 800, 600, 1500);
    hits_in_windows(later_triggers, LATENCY, WINDOW, 2.0);
    start_triggers(later_triggers);
    env.wait_count(switch_boundary - 1500);
    env.write_reg(MODE, mode_value(1'b0, 1, 1'b0));
    env.write_reg(APPLY, 32'd1);
    check_apply("after the plain switch");
    env.wait_count(switch_boundary + 300);
    check_apply("after the plain switch took effect");
    env.read_reg(CH_EN_LO, value);
    if (value !== fewer[31:0]) env.fail($sformatf("CH_EN_LO reads %0h", value));
    wait_frame_received(last_frame);
    allow_loss_before(free_boundary);
    env.stream.poll();
    env.board.link_events(first_epoch, env.model.epoch);

    // QUEUE PLACES
    // Each switch from the first boundary of the stall takes a place up to
    // the 19th, and a trigger is kept only while fewer than 16 places are
    // taken.
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      int places;
      bit expect_kept;
      if (trigger_item.epoch != env.model.epoch || !trigger_item.triggered) continue;
      if (trigger_item.cycle < frame_start(3) || trigger_item.cycle >= release_count) continue;
      places = int'((trigger_item.cycle - frame_start(2)) / FRAME);
      if (places > SWITCHES - 1) places = SWITCHES - 1;
      places += kept;
      expect_kept = places < TRIGGER_FIFO;
      if (expect_kept) kept++;
      if ((trigger_item.received != null) != expect_kept) begin
        env.fail($sformatf(
                 "%s %s with %0d places taken",
                 trigger_item.describe(),
                 expect_kept ? "dropped" : "kept",
                 places
                 ));
      end
    end

    // NO SWITCH WHILE VALUES WAITED
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      if (frame.epoch != env.stream.epoch) continue;
      if (frame.is_event) begin
        if (numbers_seen.exists(longint'(frame.number))) begin
          env.fail($sformatf("event %0d sent twice", frame.number));
        end
        numbers_seen[longint'(frame.number)] = 1'b1;
        continue;
      end
      if (frame.number >= held_boundary / FRAME && frame.number < first_due / FRAME) begin
        sent_before++;
      end
      if (frame.number >= held_boundary / FRAME && first_after < 0) first_after = int'(frame.number);
    end
    $display(
        "RESULT queue_apply: %0d triggers kept in the stall, first frame from frame %0d is %0d, %0d events after the release",
        kept, held_boundary / FRAME, first_after, events_after(release_count));
    if (sent_before != 0) begin
      env.fail($sformatf("%0d frames sent before the switch was due", sent_before));
    end
    if (first_after != first_due / FRAME) begin
      env.fail($sformatf(
               "first frame from frame %0d is %0d, %0d due",
               held_boundary / FRAME,
               first_after,
               first_due / FRAME
               ));
    end
    if (events_after(release_count) == 0) env.fail("no event after the release");
    finish(1'b0);
  endtask

  function automatic int events_after(longint cycle);
    int total = 0;
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].epoch == env.model.epoch && env.model.triggers[i].cycle >= cycle &&
          env.model.triggers[i].received != null) begin
        total++;
      end
    end
    return total;
  endfunction

  // WINDOW END ORDER
  typedef struct {
    int point;
    longint earlier;  // trigger cycles
    longint later;
    longint earlier_end;  // after any cut
    int earlier_latency;  // TRIG_LAT and TRIG_WIN in force at each trigger
    int earlier_window;
    int later_latency;
    int later_window;
  } trigger_pair_t;

  // Pulses on every channel of the group at a window's first cycles, its
  // middle, its last cycles, just before a later window's end and either
  // side of its edges, then two at random cycles around it, in time order
  // per channel. The pulses near the window end keep one pattern and one
  // code at every point, because they set the cycle in which the group
  // passes that end, and the sweep must cross that cycle.
  task automatic hits_near_window(longint start, longint stop, longint later_stop);
    localparam int QUIET_BEFORE_END = 24;
    localparam int QUIET_AFTER_END = 16;
    localparam int END_CODE = 100;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint marks [8];
      longint cycles[$];
      marks[0] = start;
      marks[1] = start + 1;
      marks[2] = start - 1;
      marks[3] = (start + stop) / 2;
      marks[4] = (later_stop > start && later_stop <= stop) ? later_stop - 1 : stop - 5;
      marks[5] = stop - 2;
      marks[6] = stop - 1;
      marks[7] = stop;
      cycles.push_back(marks[channel%8]);
      repeat (2) begin
        longint extra = start - 40 + longint'($urandom_range(int'(stop - start) + 80));
        bit clear = extra < stop - QUIET_BEFORE_END || extra > stop + QUIET_AFTER_END;
        foreach (cycles[i]) begin
          if (extra > cycles[i] - 4 && extra < cycles[i] + 4) clear = 1'b0;
        end
        if (clear) cycles.push_back(extra);
      end
      cycles.sort();
      foreach (cycles[i]) begin
        int code = 20 + $urandom_range(200);
        if (cycles[i] >= stop - QUIET_BEFORE_END && cycles[i] <= stop + QUIET_AFTER_END) begin
          code = END_CODE;
        end
        void'(env.gen.pulse_at_code(channel, cycles[i], code, 1200.0));
      end
    end
  endtask

  // Hits of a window that its event did not carry, matched on channel, edge
  // and offset from the window start
  function automatic int hits_not_sent(tw_trigger_event trigger_item, inout string listing);
    bit used[int];
    int missing = 0;
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      bit found = 1'b0;
      if (hit.epoch != trigger_item.epoch || !hit.triggered) continue;
      if (hit.cycle < trigger_item.first || hit.cycle >= trigger_item.stop) continue;
      foreach (trigger_item.received.hits[w]) begin
        logic [63:0] word = trigger_item.received.hits[w];
        if (found || used.exists(w)) continue;
        if (int'(word[61:56]) != hit.channel || int'(word[55:54]) != hit.edge_type) continue;
        if (longint'(word[47:36]) != hit.cycle - trigger_item.first) continue;
        used[w] = 1'b1;
        found   = 1'b1;
      end
      if (!found) begin
        string edge_name = "LEAD";
        if (hit.edge_type == 1) edge_name = "TRAIL";
        missing++;
        listing = {
          listing,
          $sformatf(
              ", ch %0d %s cycle %0d in event %0d",
              hit.channel,
              edge_name,
              hit.cycle,
              trigger_item.number
          )
        };
      end
    end
    return missing;
  endfunction

  function automatic string window_text(tw_trigger_event trigger_item);
    string cut_text = trigger_item.cut ? " CUT" : "";
    if (trigger_item.stop <= trigger_item.first) begin
      return $sformatf("empty at %0d%s", trigger_item.first, cut_text);
    end
    return $sformatf("%0d to %0d%s", trigger_item.first, trigger_item.stop - 1, cut_text);
  endfunction

  // Every hit of a pair's windows must be in its event or counted lost, in
  // the pair's own trailers or in the next event's. Pairs with a hit not
  // sent or a loss are listed as cases. Returns their number.
  function automatic int check_pairs(trigger_pair_t pairs[$], string way);
    tw_trigger_event by_cycle[longint];
    tw_trigger_event by_number[longint];
    int listed = 0;
    env.stream.poll();
    env.board.link_events(first_epoch, env.model.epoch);
    foreach (env.model.triggers[i]) begin
      tw_trigger_event trigger_item = env.model.triggers[i];
      if (trigger_item.epoch != env.model.epoch) continue;
      env.model.place_window(trigger_item);
      by_cycle[trigger_item.cycle]   = trigger_item;
      by_number[trigger_item.number] = trigger_item;
    end
    foreach (pairs[p]) begin
      tw_trigger_event earlier;
      tw_trigger_event later;
      string listing = "";
      int missing;
      int lost;
      int next_lost = 0;
      if (!by_cycle.exists(pairs[p].earlier) || !by_cycle.exists(pairs[p].later)) begin
        env.fail($sformatf(
                 "point %0d: no triggers stamped %0d and %0d",
                 pairs[p].point,
                 pairs[p].earlier,
                 pairs[p].later
                 ));
        continue;
      end
      earlier = by_cycle[pairs[p].earlier];
      later   = by_cycle[pairs[p].later];
      if (later.stop > earlier.stop) begin
        env.fail($sformatf(
                 "point %0d: %s ends after %s", pairs[p].point, later.describe(), earlier.describe()
                 ));
        continue;
      end
      if (earlier.received == null || later.received == null) begin
        env.fail($sformatf(
                 "point %0d: events %0d and %0d not both received",
                 pairs[p].point,
                 earlier.number,
                 later.number
                 ));
        continue;
      end
      missing = hits_not_sent(earlier, listing) + hits_not_sent(later, listing);
      lost = earlier.received.lost_count + later.received.lost_count;
      if (by_number.exists(later.number + 1) && by_number[later.number+1].received != null) begin
        next_lost = by_number[later.number+1].received.lost_count;
      end
      if (missing > 0 || lost + next_lost > 0) begin
        listed++;
        $display(
            "CASE %s point %0d: trigger %0d (TRIG_LAT %0d TRIG_WIN %0d, window %s) and trigger %0d (TRIG_LAT %0d TRIG_WIN %0d, window %s), later %0d cycles after the earlier window end; %0d hits not sent%s; lost counts %0d and %0d, next event %0d",
            way, pairs[p].point, earlier.cycle, pairs[p].earlier_latency, pairs[p].earlier_window,
            window_text(earlier), later.cycle, pairs[p].later_latency, pairs[p].later_window,
            window_text(later), later.cycle - earlier.stop, missing, listing,
            earlier.received.lost_count, later.received.lost_count, next_lost);
      end
      if (missing > lost + next_lost) begin
        env.fail($sformatf(
                 "point %0d: %0d hits of events %0d and %0d neither sent nor counted lost",
                 pairs[p].point,
                 missing - lost - next_lost,
                 earlier.number,
                 later.number
                 ));
      end
    end
    return listed;
  endfunction

  // Pairs of triggers whose later window ends at or before the earlier
  // window's end, one pair every two frames. The group takes the later window
  // near the cycle in which it passes the earlier window's end, a cycle that
  // cannot be aimed at from the ports, so the later trigger moves by one
  // cycle from pair to pair across it. +WAY picks how the later window ends
  // early:
  //   lower  TRIG_WIN lowered at the boundary between the triggers, so that
  //          the later window ends +END_GAP cycles before the earlier one
  //   zero   TRIG_WIN 0 from that boundary
  //   cut    TRIG_LAT raised at that boundary, so that the later window lies
  //          wholly before it and is empty, and the earlier one is cut there
  task automatic test_window_end_order();
    string way = "lower";
    int points = 44;
    int end_gap = 0;
    int latency = 100;
    int window = 600;
    int lead = 300;  // earlier trigger before the boundary
    int first_offset = -4;  // first later trigger from the earlier window's end
    int later_latency = 1000;
    int listed;
    trigger_pair_t pairs[$];
    void'($value$plusargs("WAY=%s", way));
    void'($value$plusargs("POINTS=%d", points));
    void'($value$plusargs("END_GAP=%d", end_gap));
    case (way)
      "lower": ;
      "zero": begin
        latency = 300;
        window  = 900;
        lead    = 400;
      end
      "cut":   first_offset = 0;
      default: $fatal(1, "unknown way %s", way);
    endcase
    env.board.expect_no_loss = 1'b1;
    check_close = 1'b1;
    fast_quiet = 1'b1;
    env.max_cycles = frame_start(3 + 2 * points) + 100000;
    setup(ALL_CHANNELS, 1, latency, window);

    for (int point = 0; point < points; point++) begin
      trigger_pair_t pair;
      cycle_list_t cycles;
      longint boundary = frame_start(3 + 2 * point);
      longint later_end;
      pair.point = point;
      pair.earlier = boundary - lead;
      pair.earlier_latency = latency;
      pair.earlier_window = window;
      pair.later_latency = latency;
      pair.later_window = window;
      pair.earlier_end = pair.earlier - latency + window;
      if (way == "cut") begin
        pair.earlier_end = boundary;
        pair.later = boundary + first_offset + point;
        pair.later_latency = later_latency;
        later_end = boundary;
      end else begin
        pair.later = pair.earlier_end + first_offset + point;
        pair.later_window = (way == "zero") ? 0 : latency - first_offset - point - end_gap;
        later_end = pair.later - latency + pair.later_window;
      end
      if (pair.later_window < 0 || later_end > pair.earlier_end || pair.later < boundary) begin
        $fatal(1, "point %0d: later trigger %0d with TRIG_WIN %0d does not end early", point,
               pair.later, pair.later_window);
      end

      // Later values from the boundary
      env.wait_count(boundary - FRAME + 100);
      if (way == "cut") env.write_reg(TRIG_LAT, 32'(later_latency));
      else env.write_reg(TRIG_WIN, 32'(pair.later_window));

      env.wait_count(pair.earlier - latency - 300);
      hits_near_window(pair.earlier - latency, pair.earlier_end, later_end);
      cycles = '{pair.earlier, pair.later};
      start_triggers(cycles);
      pairs.push_back(pair);

      // Earlier values back for the next pair
      env.wait_count(boundary + 1000);
      if (way == "cut") env.write_reg(TRIG_LAT, 32'(latency));
      else env.write_reg(TRIG_WIN, 32'(window));
    end

    env.wait_count(frame_start(3 + 2 * points) + 2000);
    last_event(40000);
    listed = check_pairs(pairs, way);
    $display(
        "RESULT window_end_order way=%s: %0d pairs, later trigger %0d to %0d cycles after the earlier window end, %0d pairs listed as cases",
        way, points, pairs[0].later - pairs[0].earlier_end, pairs[$].later - pairs[$].earlier_end,
        listed);
    finish(1'b1);
  endtask

  task automatic run_test(string name);
    case (name)
      "bringup": test_bringup();
      "group_limit": test_group_limit();
      "overlap": test_overlap();
      "burst": test_burst(4.0, 1'b0);
      "burst_lossless": test_burst(2.0, 1'b1);
      "burst_strict": test_burst(4.0, 1'b1);
      "late_end": test_late_end();
      "burst_drop": test_burst_drop();
      "limits": test_limits();
      "frame_cross": test_frame_cross();
      "stamp_wrap": test_stamp_wrap();
      "stall": test_stall();
      "mode_change": test_mode_change();
      "reset_event": test_reset_event();
      "reset_pulse": test_reset_pulse();
      "switch_behind_events": test_switch_behind_events();
      "above_limit": test_above_limit();
      "boundary_scan": test_boundary_scan();
      "full_buffer": test_full_buffer();
      "stall_queue": test_stall_queue();
      "mode_queue": test_mode_queue();
      "late_full": test_late_full();
      "cut_late": test_cut_late();
      "queue_full": test_queue_full();
      "queue_apply": test_queue_apply();
      "window_end_order": test_window_end_order();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    active = bench_selected(BENCH, DEFAULT_BENCH);
    if (active) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
      env.max_cycles = 200000;
      env.build();
      reset_block(5);
      first_epoch = env.model.epoch;
      run_test(test_name);
    end
  end

endmodule
