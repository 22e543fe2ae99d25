// Time-walk correction tests at the top level, one test a run selected by +TEST.
// The module drives the environment "env" of the top that holds it, and runs
// when bench_selected picks BENCH.
module tdc_walk_tests #(
    parameter int NUM_CHANNELS = 8,
    parameter string BENCH = "walk",
    parameter string DEFAULT_BENCH = "walk"
);

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam int NUM_TAPS = 384;
  localparam int SEGMENTS = 32;
  localparam int TABLE_SWAP = 3;  // IRQ_STATUS bit
  int cal_log2 = 12;  // +CAL_LOG2
  localparam int CAL_SPACING = 4;  // cycles between calibration pulses, two codes each
  localparam int CLOCK_PERIOD = 1740;  // ns of the harness clock
  localparam int FREE = 0;
  localparam int BUSY = 1;
  localparam int EITHER = 2;
  localparam logic [63:0] ALL_CHANNELS = (NUM_CHANNELS == 64) ? '1 : (64'd1 << NUM_CHANNELS) - 1;

  bit active = bench_selected(BENCH, DEFAULT_BENCH);  // the run picked this bench
  string test_name;
  tw_cal_model cal;
  semaphore apb_lock;
  int checks;
  int first_epoch;

  // CALIBRATION
  int cal_channels[$];  // channels calibrated from the model's histogram, in order
  logic [63:0] calibrated;
  bit watch_swaps;
  int swaps_seen;

  // HOST ACCESS RESULTS
  int accesses;
  int refused;  // PSLVERR
  int refused_expected;  // of accesses that had to get PSLVERR
  int either_accesses;  // accesses whose outcome either way was right

  // WORDS SEEN
  int corrected;
  int befores;
  int beyond;
  int below_base;
  int clamped_high;
  int clamped_low;
  int rising_slopes;
  int falling_slopes;
  int uncorrected_tot;
  int borrows;  // corrected hits whose coarse field moved back inside the frame
  int edges_hit[64][SEGMENTS];  // corrected hits with r = 0, per channel and segment
  int inside_hit[64][SEGMENTS];
  int event_duplicates;  // corrected hits seen in two events

  // BUSY STATES SEEN
  // Every busy state the block showed, by PSLVERR in the setup cycle or by
  // WALK_STAT in the first access cycle, is checked against the model's
  // bank rule once the stream of the epoch is known.
  typedef struct {
    int bank;  // 2 for the clearing pass
    longint cycle;
    bit busy;
    string what;
    int rule;  // -1 until checked
  } busy_seen_t;
  busy_seen_t busy_seen[$];
  int rule_busy;
  int rule_free;
  int rule_either;
  int next_sent;  // next sink word to hand to the model

  function automatic void see_busy(int bank, longint cycle, bit busy, string what);
    busy_seen_t seen;
    seen.bank = bank;
    seen.cycle = cycle;
    seen.busy = busy;
    seen.what = what;
    seen.rule = -1;
    busy_seen.push_back(seen);
  endfunction

  // BUS ACCESS
  longint last_setup;

  // The swap monitor and the tests share the bus model, so every access
  // holds the lock. Returns the cycle of the setup phase and the wait states.
  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr, output longint setup,
                          output int waits);
    longint start;
    apb_lock.get();
    @(negedge env.clk);
    start = env.count;
    env.bfm.transfer(is_write, addr, wdata, 4'hF, rdata, slverr);
    setup = start + 1;
    last_setup = setup;
    waits = int'(env.count - start) - 3;
    apb_lock.put();
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    apb_lock.get();
    env.write_reg(addr, data);
    apb_lock.put();
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    apb_lock.get();
    env.read_reg(addr, data);
    apb_lock.put();
  endtask

  // WALK REGISTERS
  // What an access must see: PSLVERR when its bank is busy or, for
  // WALK_DATA, the channel is not in the build. The state of the setup
  // cycle decides; where the model allows either, the access is accepted
  // both ways and the model follows what the block did.
  function automatic int expected_refusal(bit is_write, logic [11:0] addr, longint setup);
    int state;
    case (addr)
      WALK_DATA: begin
        if (env.model.walk.addr_channel >= NUM_CHANNELS) return BUSY;
        return env.model.walk_bank_state(env.model.walk.addr_bank, setup);
      end
      WALK_CTRL0: return is_write ? env.model.walk_bank_state(0, setup) : FREE;
      WALK_CTRL1: return is_write ? env.model.walk_bank_state(1, setup) : FREE;
      WALK_STAT: return is_write ? BUSY : FREE;
      default: return FREE;
    endcase
  endfunction

  // The bank an access depends on, for the check against the rule
  function automatic void see_access(bit is_write, logic [11:0] addr, longint setup, logic slverr,
                                     string what);
    if (slverr !== 1'b0 && slverr !== 1'b1) return;
    if (addr == WALK_DATA && env.model.walk.addr_channel < NUM_CHANNELS) begin
      see_busy(env.model.walk.addr_bank, setup, slverr, what);
    end
    if (is_write && addr == WALK_CTRL0) see_busy(0, setup, slverr, what);
    if (is_write && addr == WALK_CTRL1) see_busy(1, setup, slverr, what);
  endfunction

  function automatic void check_refusal(string what, int expected, logic slverr);
    accesses++;
    if (slverr === 1'b1) refused++;
    if (expected == EITHER) either_accesses++;
    if (expected == BUSY) refused_expected++;
    if (slverr !== 1'b0 && slverr !== 1'b1) env.fail($sformatf("%s: PSLVERR %b", what, slverr));
    else if (expected == BUSY && !slverr) env.fail($sformatf("%s: accepted, PSLVERR expected", what));
    else if (expected == FREE && slverr) env.fail($sformatf("%s: PSLVERR", what));
  endfunction

  task automatic walk_write(logic [11:0] addr, logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    longint setup;
    int waits;
    int expected;
    transfer(1'b1, addr, data, unused, slverr, setup, waits);
    expected = expected_refusal(1'b1, addr, setup);
    see_access(1'b1, addr, setup, slverr, $sformatf("write 0x%03h", addr));
    check_refusal($sformatf("cycle %0d: write 0x%03h %08h", setup, addr, data), expected, slverr);
    if (waits != 0) env.fail($sformatf("write 0x%03h: %0d wait states", addr, waits));
    if (slverr === 1'b0) env.model.apb_write(addr, data, 4'hF, env.count);
  endtask

  // WALK_STAT in the first access cycle, against the model's states
  function automatic void check_stat(logic [31:0] value, longint cycle);
    int clearing = env.model.walk_clearing(cycle);
    see_busy(0, cycle, value[0], "WALK_STAT");
    see_busy(1, cycle, value[1], "WALK_STAT");
    see_busy(2, cycle, value[2], "WALK_STAT");
    for (int bank = 0; bank < 2; bank++) begin
      int state = env.model.walk_bank_state(bank, cycle);
      if (state != EITHER && value[bank] != (state == BUSY)) begin
        env.fail($sformatf("cycle %0d: WALK_STAT %08h, bank %0d busy expected %0d", cycle, value,
                           bank, state == BUSY));
      end
    end
    if (clearing != EITHER && value[2] != (clearing == BUSY)) begin
      env.fail($sformatf("cycle %0d: WALK_STAT %08h, clearing expected %0d", cycle, value,
                         clearing == BUSY));
    end
    if (value[31:3] != 0) env.fail($sformatf("WALK_STAT %08h: unused bits", value));
    checks++;
  endfunction

  task automatic walk_read(logic [11:0] addr, output logic [31:0] data, output logic slverr);
    longint setup;
    int waits;
    int expected;
    logic [31:0] wanted;
    transfer(1'b0, addr, '0, data, slverr, setup, waits);
    expected = expected_refusal(1'b0, addr, setup);
    see_access(1'b0, addr, setup, slverr, $sformatf("read 0x%03h", addr));
    check_refusal($sformatf("cycle %0d: read 0x%03h", setup, addr), expected, slverr);
    if (slverr !== 1'b0) begin
      if (waits != 1) env.fail($sformatf("refused read 0x%03h: %0d wait states", addr, waits));
      return;
    end
    if (addr == WALK_DATA) begin
      if (waits != 2) env.fail($sformatf("WALK_DATA read: %0d wait states, 2 expected", waits));
    end else if (waits != 1) begin
      env.fail($sformatf("read 0x%03h: %0d wait states", addr, waits));
    end
    if (addr == WALK_STAT) begin
      check_stat(data, setup + 1);
      return;
    end
    wanted = env.model.read_back(addr);
    checks++;
    if (data !== wanted) env.fail($sformatf("read 0x%03h: %08h, expected %08h", addr, data, wanted));
    if (addr == WALK_DATA) env.model.walk.data_read_accepted();
  endtask

  // A write whose setup phase falls in the given cycle
  task automatic walk_write_in(longint setup, logic [11:0] addr, logic [31:0] data,
                               output logic slverr);
    env.wait_count(setup - 2);
    walk_write(addr, data, slverr);
    if (last_setup != setup) begin
      env.fail($sformatf("write 0x%03h set up in cycle %0d, not %0d", addr, last_setup, setup));
    end
  endtask

  // One write that must be accepted
  task automatic walk_write_ok(logic [11:0] addr, logic [31:0] data);
    logic slverr;
    walk_write(addr, data, slverr);
    if (slverr) env.fail($sformatf("write 0x%03h refused", addr));
  endtask

  // Every segment of one channel of a free bank, o and m from the lists
  task automatic write_table(int bank, int channel, int offsets[SEGMENTS], int slopes[SEGMENTS]);
    walk_write_ok(WALK_ADDR, walk_addr_value(bank, channel, 0));
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      walk_write_ok(WALK_DATA, walk_data_value(offsets[segment], slopes[segment]));
    end
  endtask

  // A random table of every channel of a free bank, written in one pass of
  // the stepping address
  task automatic write_random_bank(int bank, int slope_limit);
    walk_write_ok(WALK_ADDR, walk_addr_value(bank, 0, 0));
    for (int word = 0; word < NUM_CHANNELS * SEGMENTS; word++) begin
      walk_write_ok(WALK_DATA, walk_data_value($urandom_range(4095),
                                               $urandom_range(2 * slope_limit) - slope_limit));
    end
  endtask

  // Polls WALK_STAT until the bank reads free
  task automatic wait_bank_free(int bank, longint limit);
    logic [31:0] value;
    logic slverr;
    longint stop = env.count + limit;
    forever begin
      walk_read(WALK_STAT, value, slverr);
      if (!value[bank]) break;
      if (env.count > stop) begin
        env.fail($sformatf("bank %0d still busy after %0d cycles", bank, limit));
        break;
      end
    end
  endtask

  // FREEING HEADERS
  // Every transferred word goes to the model for the bank rule. Once a
  // header that frees a bank has been transferred, the online check may
  // expect the bank free: a frame header of number B / 4096 or later, or an
  // event header whose trigger came at B + 8192 or later.
  function automatic void collect_sent();
    while (next_sent < env.sink.words.size()) begin
      tw_axis_word_t word = env.sink.words[next_sent];
      longint cycle = longint'(word.cycle) - env.sink_offset;
      next_sent++;
      env.model.walk_sent_add(cycle, word.data);
      if (word.data[63:62] != 2'b01) continue;
      for (int bank = 0; bank < 2; bank++) begin
        longint left = env.model.walk_left_at(bank, cycle);
        bit frees = 1'b0;
        if (left < 0 || env.model.walk_free_from[bank] >= left) continue;
        if (!word.data[61]) frees = env.model.walk_newer(word.data[39:0], 40'(left / FRAME));
        else begin
          foreach (env.model.triggers[i]) begin
            if (env.model.triggers[i].epoch == env.model.epoch &&
                env.model.triggers[i].number == longint'(word.data[39:0]) &&
                env.model.triggers[i].cycle >= left + 8192) begin
              frees = 1'b1;
            end
          end
        end
        if (frees) env.model.walk_free_from[bank] = cycle;
      end
    end
  endfunction

  task automatic header_monitor();
    forever begin
      @(negedge env.clk);
      if (!env.rst_n) next_sent = env.sink.words.size();
      else collect_sent();
    end
  endtask

  // Checks the busy states seen in this epoch against the model's rule
  function automatic void check_busy_rule();
    longint clear_end = longint'(NUM_CHANNELS * SEGMENTS);
    if (env.rst_n) collect_sent();
    foreach (busy_seen[i]) begin
      string why;
      if (busy_seen[i].rule >= 0) continue;
      if (busy_seen[i].bank == 2) begin
        busy_seen[i].rule = busy_seen[i].cycle < clear_end ? BUSY : FREE;
        why = $sformatf("clearing pass to cycle %0d", clear_end - 1);
      end else begin
        busy_seen[i].rule = env.model.walk_bank_rule(busy_seen[i].bank, busy_seen[i].cycle, why);
      end
      checks++;
      if (busy_seen[i].rule == EITHER) rule_either++;
      else if (busy_seen[i].rule == BUSY) rule_busy++;
      else rule_free++;
      if (busy_seen[i].rule != EITHER && busy_seen[i].busy != (busy_seen[i].rule == BUSY)) begin
        env.fail($sformatf("cycle %0d: %s shows %s %s, the rule says %s (%s)", busy_seen[i].cycle,
                           busy_seen[i].what,
                           busy_seen[i].bank == 2 ? "the clearing pass" :
                           $sformatf("bank %0d", busy_seen[i].bank),
                           busy_seen[i].busy ? "busy" : "free",
                           busy_seen[i].rule == BUSY ? "busy" : "free", why));
      end
    end
    $display("RESULT bank rule: %0d states busy by the rule, %0d free, %0d either", rule_busy,
             rule_free, rule_either);
  endfunction

  // Cycles of a bank's states seen busy and free by the rule within a range
  function automatic void rule_states(int bank, longint first, longint last, output longint last_busy,
                                      output longint first_free);
    last_busy = -1;
    first_free = -1;
    foreach (busy_seen[i]) begin
      if (busy_seen[i].bank != bank || busy_seen[i].cycle < first || busy_seen[i].cycle > last) continue;
      if (busy_seen[i].rule == BUSY && busy_seen[i].cycle > last_busy) last_busy = busy_seen[i].cycle;
      if (busy_seen[i].rule == FREE && (first_free < 0 || busy_seen[i].cycle < first_free)) begin
        first_free = busy_seen[i].cycle;
      end
    end
  endfunction

  // CALIBRATION
  // Channels get tables from the code-density engine one at a time. Each
  // collection is fed exactly 2^12 codes and nothing else, so the model
  // knows every table entry; then calibration is frozen.
  task automatic swap_monitor();
    forever begin
      @(negedge env.clk);
      if (!watch_swaps || !env.rst_n || env.irq !== 1'b1) continue;
      begin
        longint seen = env.count;
        if (cal.built == null) env.fail($sformatf("cycle %0d: swap of a table the model did not build", seen));
        else cal.on_swap(cal.built.channel, seen - 4, seen);
        swaps_seen++;
        write_reg(IRQ_STATUS, 32'(1 << TABLE_SWAP));
        while (env.irq === 1'b1) @(negedge env.clk);
      end
    end
  endtask

  task automatic wait_collect(int channel, longint limit);
    logic [31:0] value;
    longint stop = env.count + limit;
    forever begin
      read_reg(CAL_STAT, value);
      if (value[9:8] == 2'd2 && int'(value[5:0]) == channel) break;
      if (env.count > stop) begin
        env.fail($sformatf("channel %0d not in COLLECT within %0d cycles (CAL_STAT %08h)", channel,
                           limit, value));
        break;
      end
      repeat (8) @(negedge env.clk);
    end
  endtask

  // Pulses whose edges land at random phases, about a period wide
  task automatic code_pulses(int channel, longint first_cycle, int pulses);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      longint cycle = first_cycle + CAL_SPACING * pulse;
      real phase = PERIOD_PS * real'($urandom_range(9999)) / 10000.0;
      real rise = env.gen.guard(env.gen.cycle_start(cycle) + phase);
      real fall = env.gen.guard(rise + PERIOD_PS * (1.0 + 0.5 * real'($urandom_range(999)) / 1000.0));
      if (!env.gen.pulse(channel, rise, fall)) env.fail($sformatf("calibration pulse refused at %0d", cycle));
    end
  endtask

  // Enables the channels in TOT mode with walk off, calibrates the first
  // count of them in turn and freezes calibration from the boundary after.
  // The engine rotates through the enabled channels only.
  task automatic calibrate(logic [63:0] channels, int count);
    int swaps_before;
    write_reg(IRQ_ENABLE, 32'(1 << TABLE_SWAP));
    watch_swaps = 1'b1;
    write_reg(CAL_CTRL, cal_ctrl_value(CAL_CONTINUOUS, cal_log2));
    env.wait_count((env.count / FRAME + 1) * FRAME + 20);
    configure(channels, EDGES_TOT, 1'b0, 1'b0);
    for (int channel = 0; channel < NUM_CHANNELS && cal_channels.size() < count; channel++) begin
      longint start;
      if (!channels[channel]) continue;
      wait_collect(channel, 4 * FRAME);
      cal.start_collection(channel, cal_log2, env.count);
      start = env.count + 300;
      swaps_before = swaps_seen;
      code_pulses(channel, start, 1 << (cal_log2 - 1));
      env.wait_count(start + CAL_SPACING * (1 << (cal_log2 - 1)));
      while (swaps_seen == swaps_before && env.count < start + CAL_SPACING * (1 << (cal_log2 - 1)) + 4000)
        @(negedge env.clk);
      if (swaps_seen == swaps_before || !cal.has_known_table(channel)) begin
        env.fail($sformatf("channel %0d: no table swap with the model's table", channel));
      end
      cal_channels.push_back(channel);
      calibrated[channel] = 1'b1;
    end
    // The next channel collects until FROZEN acts, and gets no code
    write_reg(CAL_CTRL, cal_ctrl_value(CAL_FROZEN, cal_log2));
    env.wait_count((env.count / FRAME + 1) * FRAME + 20);
    watch_swaps = 1'b0;
    write_reg(IRQ_ENABLE, 32'd0);
  endtask

  // HELPERS
  task automatic configure(logic [63:0] channels, int edge_mode, bit walk, bit walk_bank,
                           bit triggered = 1'b0);
    write_reg(CH_EN_LO, channels[31:0]);
    if (NUM_CHANNELS > 32) write_reg(CH_EN_HI, channels[63:32]);
    write_reg(MODE, mode_value(triggered, edge_mode, 1'b0, walk, walk_bank));
    write_reg(APPLY, 32'd1);
  endtask

  // MODE and APPLY only, acting from the next boundary
  task automatic set_mode(int edge_mode, bit walk, bit walk_bank, bit triggered = 1'b0);
    write_reg(MODE, mode_value(triggered, edge_mode, 1'b0, walk, walk_bank));
    write_reg(APPLY, 32'd1);
  endtask

  function automatic longint next_boundary();
    return (env.count / FRAME + 1) * FRAME;
  endfunction

  // Pulse with its leading edge at a code of one cycle and its trailing
  // edge at a code of a later cycle
  function automatic bit coded_pulse(int channel, longint cycle, int lead_code, int cycles,
                                     int trail_code);
    real rise = env.line.time_for_code(channel, cycle, lead_code);
    real fall = env.line.time_for_code(channel, cycle + cycles, trail_code);
    return env.gen.pulse(channel, rise, fall);
  endfunction

  // Width in output LSBs of such a pulse on a calibrated channel
  function automatic int coded_width(int channel, int lead_code, int cycles, int trail_code);
    tw_cal_table table_item = cal.current(channel);
    return cycles * 4096 + table_item.entry[lead_code] - table_item.entry[trail_code];
  endfunction

  // Poisson TOT pulses on the channels over a range of cycles
  task automatic poisson(logic [63:0] channels, longint first_cycle, longint last_cycle,
                         real rate_mhz, real min_width_ps, real max_width_ps);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channels[channel]) begin
        void'(env.gen.poisson(channel, first_cycle, last_cycle, rate_mhz, min_width_ps, max_width_ps));
      end
    end
  endtask

  // Triggers that rise at a random phase of the given cycles
  task automatic fire_at(longint cycle);
    env.wait_count(cycle - 1);
    @(posedge env.clk);
    #($urandom_range(CLOCK_PERIOD - 100, 20));
    env.trigger = 1'b1;
    void'(env.model.add_trigger(env.count));
    #(2 * CLOCK_PERIOD);
    env.trigger = 1'b0;
  endtask

  task automatic trigger_train(longint cycles[$]);
    fork
      foreach (cycles[i]) fire_at(cycles[i]);
    join_none
  endtask

  // FINAL CHECKS
  // Every corrected hit that matched is sorted into the cases it covers
  function automatic void classify_hits(int epoch);
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      int segment;
      int residual;
      int slope_value;
      int unclamped;
      bit below;
      if (hit.epoch != epoch || !hit.matched || hit.edge_type != 2) continue;
      if (!hit.got_sent[50]) begin
        if (!hit.got_sent[53] && !hit.got_sent[51]) uncorrected_tot++;
        continue;
      end
      corrected++;
      if (hit.got_sent[49]) befores++;
      else if (int'(hit.got_word[35:24]) < hit.walk_c) borrows++;
      env.model.walk.classify(hit.epoch, hit.walk_bank, hit.channel, longint'(hit.got_sent[23:0]),
                              hit.cycle, segment, residual, slope_value, unclamped, below);
      if (below) below_base++;
      else if (segment == SEGMENTS) beyond++;
      else if (residual == 0) edges_hit[hit.channel][segment]++;
      else inside_hit[hit.channel][segment]++;
      if (unclamped > 4095) clamped_high++;
      if (unclamped < 0) clamped_low++;
      if (segment < SEGMENTS && residual != 0 && slope_value > 0) rising_slopes++;
      if (segment < SEGMENTS && residual != 0 && slope_value < 0) falling_slopes++;
    end
  endfunction

  function automatic void require(string what, int count, int least = 1);
    checks++;
    if (count < least) env.fail($sformatf("%s: %0d seen, at least %0d expected", what, count, least));
  endfunction

  task automatic wait_frame(longint frame);
    env.wait_frame_received(frame);
    env.stream.poll();
  endtask

  // Checks the stream against the model; the test then adds its own
  // requirements and concludes with done
  task automatic finish(bit lossless, bit events = 1'b0);
    int lost_sum = 0;
    logic [31:0] value;
    env.stream.poll();
    env.board.check(first_epoch, env.model.epoch);
    if (events) begin
      // Event hits are converted as they were looked up, as frame hits are
      foreach (env.model.hits[i]) begin
        if (env.model.hits[i].triggered) env.model.resolve_conversion(env.model.hits[i]);
      end
      env.board.check_events(first_epoch, env.model.epoch);
    end
    classify_hits(env.model.epoch);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      read_reg(STAT_LOST + 12'(4 * channel), value);
      lost_sum += int'(value);
    end
    if (lossless && lost_sum != 0) env.fail($sformatf("%0d hits lost", lost_sum));

    // Every loss is counted in exactly one trailer
    begin
      int trailer_sum = 0;
      foreach (env.stream.frames[i]) begin
        if (env.stream.frames[i].epoch == env.stream.epoch) trailer_sum += env.stream.frames[i].lost_count;
      end
      checks++;
      if (trailer_sum != lost_sum) env.fail($sformatf("trailers count %0d lost hits, STAT_LOST %0d", trailer_sum, lost_sum));
    end
    $display(
        "RESULT test=%s frames=%0d matched=%0d missing=%0d event_words=%0d corrected=%0d before=%0d borrows=%0d below_base=%0d beyond=%0d clamp_high=%0d clamp_low=%0d rising=%0d falling=%0d uncorrected_tot=%0d stat_lost=%0d",
        test_name, env.stream.frames.size(), env.board.matched, env.board.missing,
        env.board.event_matched, corrected, befores, borrows, below_base, beyond, clamped_high,
        clamped_low, rising_slopes, falling_slopes, uncorrected_tot, lost_sum);
    $display("RESULT accesses=%0d refused=%0d refused_expected=%0d either=%0d checks=%0d", accesses,
             refused, refused_expected, either_accesses, checks);
    if (env.board.matched + env.board.event_matched == 0) env.fail("no hit was checked");
  endtask

  task automatic done();
    check_busy_rule();
    $display("RESULT test=%s requirements and checks=%0d", test_name, checks);
    env.errors += cal.errors;
    env.conclude(test_name);
  endtask

  // TESTS
  // Lead and trail codes whose width difference is the same on every
  // calibrated channel, so that one base puts widths of all of them on
  // segment edges
  int lead_code[64];
  int trail_code[64];

  function automatic bit find_codes(int difference, int channel);
    tw_cal_table table_item = cal.current(channel);
    for (int lead = 30; lead < 90; lead++) begin
      for (int trail = 150; trail < 240; trail++) begin
        if (table_item.entry[lead] - table_item.entry[trail] == difference) begin
          lead_code[channel] = lead;
          trail_code[channel] = trail;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // W2: widths below base, on every segment edge, inside every segment, at
  // and beyond the end of the last, with rising and falling slopes and
  // both clamps, on bank 1 at shift 12
  task automatic test_function();
    localparam int BEFORE_CYCLES = 2;  // cycles of a width at base
    int offsets[SEGMENTS];
    int slopes[SEGMENTS];
    int difference;
    int base;
    longint cycle;
    env.board.expect_no_loss = 1'b1;
    calibrate(ALL_CHANNELS, 2);
    lead_code[cal_channels[0]] = 40;
    trail_code[cal_channels[0]] = 200;
    difference = coded_width(cal_channels[0], 40, 0, 200);
    foreach (cal_channels[i]) begin
      if (!find_codes(difference, cal_channels[i])) begin
        env.fail($sformatf("channel %0d: no code pair %0d LSB apart", cal_channels[i], difference));
      end
    end
    base = difference + BEFORE_CYCLES * 4096;

    // Rising slopes on the first channel, falling on the second; segment 5
    // clamps at 4095 and segment 6 at 0; segment 31 is the example of the
    // design review (o 500, m +100)
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      offsets[segment] = 100 * segment + 50;
      slopes[segment]  = 90 + 3 * segment;
    end
    offsets[5] = 4000;
    slopes[5] = 1000;
    offsets[31] = 500;
    slopes[31] = 100;
    write_table(1, cal_channels[0], offsets, slopes);
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      offsets[segment] = 4000 - 100 * segment;
      slopes[segment]  = -80 - 5 * segment;
    end
    offsets[6] = 100;
    slopes[6] = -1000;
    offsets[31] = 700;
    slopes[31] = -100;
    write_table(1, cal_channels[1], offsets, slopes);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(base, 12));
    set_mode(EDGES_TOT, 1'b1, 1'b1);

    // One pulse a width on each channel, spaced so that pulses never meet
    cycle = next_boundary() + 200;
    for (int step = -2; step < SEGMENTS + 8; step++) begin
      int cycles = BEFORE_CYCLES + step;
      foreach (cal_channels[i]) begin
        int channel = cal_channels[i];
        int lead = lead_code[channel];
        int trail = trail_code[channel];
        if (cycles < 1) cycles = 1;
        // On the edge, inside the segment and just below the edge
        if (!coded_pulse(channel, cycle, lead, cycles, trail)) env.fail("edge pulse refused");
        if (!coded_pulse(channel, cycle + cycles + 6, lead, cycles, trail - 60)) begin
          env.fail("inside pulse refused");
        end
        if (!coded_pulse(channel, cycle + 2 * cycles + 12, lead, cycles, trail + 12)) begin
          env.fail("pulse below an edge refused");
        end
      end
      cycle += 3 * (cycles + 6) + 10;
    end
    env.wait_count(cycle + 200);
    wait_frame(env.count / FRAME + 1);
    finish(1'b1);
    require("widths below base", below_base, 4);
    require("widths at and beyond the end of the last segment", beyond, 16);
    require("clamps at 4095", clamped_high);
    require("clamps at 0", clamped_low);
    require("rising slopes", rising_slopes);
    require("falling slopes", falling_slopes);
    foreach (cal_channels[i]) begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        require($sformatf("ch %0d segment %0d edge", cal_channels[i], segment),
                edges_hit[cal_channels[i]][segment]);
        require($sformatf("ch %0d inside segment %0d", cal_channels[i], segment),
                inside_hit[cal_channels[i]][segment]);
      end
    end
    done();
  endtask

  // Random tables at shift 10 and Poisson widths up to 20 ns on both banks
  task automatic test_random();
    longint start;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 70;
    calibrate(ALL_CHANNELS, 2);
    write_random_bank(1, 4095);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value($urandom_range(3000), 10));
    set_mode(EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 4 * FRAME, 3.0, 600.0, 20000.0);
    env.wait_count(start + 20);
    wait_bank_free(0, 2 * FRAME);
    write_random_bank(0, 1000);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value($urandom_range(3000), 13));
    env.wait_count(start + FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b0);
    env.wait_count(start + 2 * FRAME + 20);
    wait_bank_free(1, 2 * FRAME);
    write_random_bank(1, 300);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value($urandom_range(1000), 8));
    set_mode(EDGES_TOT, 1'b1, 1'b1);
    wait_frame(start / FRAME + 5);
    finish(1'b1);
    require("corrected hits", corrected, 100);
    require("rising slopes", rising_slopes);
    require("falling slopes", falling_slopes);
    require("hits beyond the last segment", beyond);
    done();
  endtask

  // EVENT WORDS
  int event_corrected;
  int event_befores;

  // Corrected words of the received events, and corrected hits that two
  // events carry. A copy is the same channel, corrected time and width in
  // another event, with the time taken from the window start of each event.
  function automatic void count_event_words();
    int copies[string];
    foreach (env.stream.frames[f]) begin
      tw_frame frame = env.stream.frames[f];
      longint first = -1;
      if (!frame.is_event || frame.epoch != env.stream.epoch) continue;
      foreach (env.model.triggers[i]) begin
        if (env.model.triggers[i].epoch == env.model.epoch &&
            env.model.triggers[i].number == longint'(frame.number)) begin
          first = env.model.triggers[i].first;
        end
      end
      foreach (frame.hits[h]) begin
        logic [63:0] word = frame.hits[h];
        longint cycle = first + (word[49] ? -1 : longint'(word[47:36]));
        string key = $sformatf("%0d.%0d.%0d.%0d", word[61:56], cycle, word[35:24], word[23:0]);
        if (!word[50]) continue;
        event_corrected++;
        if (word[49]) event_befores++;
        if (first < 0) continue;
        if (copies.exists(key)) begin
          copies[key]++;
          if (copies[key] == 2) event_duplicates++;
        end else begin
          copies[key] = 1;
        end
      end
    end
    $display("RESULT event_corrected=%0d event_before=%0d duplicated=%0d", event_corrected,
             event_befores, event_duplicates);
  endfunction

  // Waits until every trigger has its event
  task automatic wait_events(longint limit);
    longint stop = env.count + limit;
    forever begin
      int received = 0;
      int fired = 0;
      repeat (64) @(negedge env.clk);
      env.stream.poll();
      foreach (env.stream.frames[i]) begin
        if (env.stream.frames[i].is_event && env.stream.frames[i].epoch == env.stream.epoch) received++;
      end
      foreach (env.model.triggers[i]) begin
        if (env.model.triggers[i].epoch == env.model.epoch && env.model.triggers[i].triggered) fired++;
      end
      if (received >= fired) break;
      if (env.count > stop) begin
        env.fail($sformatf("%0d of %0d events received after %0d cycles", received, fired, limit));
        break;
      end
    end
  endtask

  // Pulses of a calibrated channel with the lead at a code of the given cycles
  task automatic pulses_at(int channel, longint cycles[$], int code, int width_cycles);
    foreach (cycles[i]) begin
      if (!coded_pulse(channel, cycles[i], code, width_cycles, 150)) begin
        env.fail($sformatf("pulse at cycle %0d refused", cycles[i]));
      end
    end
  endtask

  function automatic void flat_table(int offset, output int offsets[SEGMENTS],
                                     output int slopes[SEGMENTS]);
    foreach (offsets[segment]) begin
      offsets[segment] = offset;
      slopes[segment]  = 0;
    end
  endfunction

  // BEFORE: borrows inside a frame, at a frame's first cycle and at a
  // window's first cycle. The first calibrated channel has c = 4000 on every
  // width, so nearly every hit borrows, the second c = 0.
  task automatic test_borrow();
    localparam int LATENCY = 1000;
    localparam int WINDOW = 400;
    int offsets[SEGMENTS];
    int slopes[SEGMENTS];
    int borrowing;
    int plain;
    longint start;
    longint frame_cycles[$];
    longint triggers[$];
    env.board.expect_no_loss = 1'b1;
    calibrate(64'h3, 2);
    borrowing = cal_channels[0];
    plain = cal_channels[1];
    flat_table(4000, offsets, slopes);
    write_table(1, borrowing, offsets, slopes);
    flat_table(0, offsets, slopes);
    write_table(1, plain, offsets, slopes);
    set_mode(EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();

    // Frame starts, the cycle after, and inside three frames
    for (int frame = 1; frame <= 3; frame++) begin
      longint first = start + frame * FRAME;
      frame_cycles.push_back(first);
      frame_cycles.push_back(first + 10);
      frame_cycles.push_back(first + 2000);
    end
    pulses_at(borrowing, frame_cycles, 100, 3);
    pulses_at(plain, frame_cycles, 100, 3);
    env.wait_count(start + 4 * FRAME + 100);
    wait_frame(start / FRAME + 4);

    // Window starts in triggered readout
    env.stream.frame_gaps = 1'b1;
    write_reg(TRIG_LAT, 32'(LATENCY));
    write_reg(TRIG_WIN, 32'(WINDOW));
    set_mode(EDGES_TOT, 1'b1, 1'b1, 1'b1);
    start = next_boundary();
    for (int trigger = 0; trigger < 6; trigger++) triggers.push_back(start + 1500 + 700 * trigger);
    frame_cycles.delete();
    foreach (triggers[i]) begin
      frame_cycles.push_back(triggers[i] - LATENCY);
      frame_cycles.push_back(triggers[i] - LATENCY + 150);
    end
    pulses_at(borrowing, frame_cycles, 100, 3);
    pulses_at(plain, frame_cycles, 100, 3);
    trigger_train(triggers);
    env.wait_count(triggers[$] + 100);
    wait_events(4 * FRAME);
    finish_events();
    require("BEFORE in frames", befores, 3);
    require("borrows inside frames", borrows, 6);
    require("BEFORE in events", event_befores, 6);
    require("corrected frame hits", corrected, 18);
    done();
  endtask

  // Frame and event checks with the counts of corrected event words
  task automatic finish_events(bit lossless = 1'b1);
    finish(lossless, 1'b1);
    count_event_words();
  endtask

  // RAW, TOT_OVF, LEAD and LEAD_TRAIL words pass untouched with walk on,
  // and TOT hits with walk off
  int raw_tot;
  int overflow_tot;
  int lead_words;
  int trail_words;
  int walk_off_tot;

  function automatic void count_untouched();
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      if (hit.epoch != env.model.epoch || !hit.matched) continue;
      if (hit.edge_type == 2 && hit.walk && hit.got_sent[53]) raw_tot++;
      if (hit.edge_type == 2 && hit.walk && hit.got_sent[51]) overflow_tot++;
      if (hit.edge_type == 0 && hit.walk) lead_words++;
      if (hit.edge_type == 1 && hit.walk) trail_words++;
      if (hit.edge_type == 2 && !hit.walk && !hit.got_sent[53]) walk_off_tot++;
    end
    $display("RESULT raw_tot=%0d overflow_tot=%0d lead=%0d trail=%0d walk_off_tot=%0d", raw_tot,
             overflow_tot, lead_words, trail_words, walk_off_tot);
  endfunction

  task automatic test_untouched();
    longint start;
    env.board.expect_no_loss = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(500, 10));
    write_reg(TOT_MAX, 32'd20);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 4 * FRAME - 50, 2.0, 600.0, 50000.0);
    env.wait_count(start + 100);
    set_mode(EDGES_LEAD, 1'b1, 1'b1);
    env.wait_count(start + FRAME + 100);
    set_mode(EDGES_LEAD_TRAIL, 1'b1, 1'b1);
    env.wait_count(start + 2 * FRAME + 100);
    set_mode(EDGES_TOT, 1'b0, 1'b1);
    wait_frame(start / FRAME + 4);
    finish(1'b1);
    count_untouched();
    require("corrected TOT hits", corrected, 10);
    require("RAW TOT hits with walk on", raw_tot, 10);
    require("TOT_OVF hits with walk on", overflow_tot, 3);
    require("LEAD hits with walk on", lead_words, 10);
    require("TRAIL hits with walk on", trail_words, 10);
    require("calibrated TOT hits with walk off", walk_off_tot, 10);
    done();
  endtask

  // A hit in overlapping windows is corrected alike in every event, also
  // when the bank changes between the triggers
  task automatic test_overlap();
    longint start;
    longint triggers[$];
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 80;
    env.stream.frame_gaps = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(300, 10));
    write_reg(TRIG_LAT, 32'd1500);
    write_reg(TRIG_WIN, 32'd1000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 4 * FRAME, 2.0, 600.0, 20000.0);
    for (longint cycle = start + 1600; cycle < start + 4 * FRAME; cycle += $urandom_range(600, 50)) begin
      triggers.push_back(cycle);
    end
    trigger_train(triggers);
    // Bank 0 holds the clearing pass's zeros, so its hits are corrected by 0
    env.wait_count(start + 2 * FRAME - 200);
    set_mode(EDGES_TOT, 1'b1, 1'b0, 1'b1);
    env.wait_count(start + 4 * FRAME + 200);
    wait_events(6 * FRAME);
    finish_events();
    require("corrected event words", event_corrected, 50);
    require("corrected hits carried by two events", event_duplicates, 5);
    done();
  endtask

  // W1: bank switch with 16 events queued and the stream stalled, then the
  // old bank rewritten as soon as it reads free. Events close at their
  // deadlines while the stream is stalled, so hits may be lost, and each
  // loss must be counted.
  task automatic test_bank_switch();
    localparam int LATENCY = 2000;
    longint start;
    longint switch_boundary;
    longint triggers[$];
    logic [31:0] value;
    logic slverr;
    env.board.expect_no_loss = 1'b0;
    env.stream.frame_gaps = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(300, 10));
    write_reg(TRIG_LAT, 32'(LATENCY));
    write_reg(TRIG_WIN, 32'd300);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1, 1'b1);
    start = next_boundary();
    env.wait_count(start + 20);
    wait_bank_free(0, 4 * FRAME);
    write_random_bank(0, 2000);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(800, 11));
    start = next_boundary();

    // Sixteen events of bank 1 hits wait behind a stalled stream
    poisson(64'h3, start + 50, start + FRAME + 200, 6.0, 600.0, 20000.0);
    for (int trigger = 0; trigger < 16; trigger++) triggers.push_back(start + LATENCY + 100 + 120 * trigger);
    env.wait_count(start + LATENCY);
    env.sink.stall(FRAME + 2000);
    trigger_train(triggers);
    env.wait_count(triggers[$] + 20);
    set_mode(EDGES_TOT, 1'b1, 1'b0, 1'b1);
    switch_boundary = next_boundary();
    env.wait_count(switch_boundary + 100);
    poisson(64'h3, switch_boundary + 50, switch_boundary + 2 * FRAME, 3.0, 600.0, 20000.0);

    // Words wait ahead of every event header, so bank 1 stays busy
    walk_read(WALK_STAT, value, slverr);
    if (!value[1]) env.fail("bank 1 free while its hits wait in the stalled stream");
    walk_write_ok(WALK_ADDR, walk_addr_value(1, cal_channels[0], 0));
    walk_write(WALK_DATA, walk_data_value(1, 1), slverr);
    if (!slverr) env.fail("write to bank 1 accepted while its hits wait in the stalled stream");
    walk_write(WALK_CTRL1, walk_ctrl_value(0, 8), slverr);
    if (!slverr) env.fail("WALK_CTRL1 write accepted while bank 1 is busy");

    // Stall released; bank 1 rewritten the moment it reads free
    env.sink.stall(0);
    wait_bank_free(1, 4 * FRAME);
    write_random_bank(1, 3000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(0, 9));
    env.wait_count(switch_boundary + 2 * FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b1, 1'b1);
    start = next_boundary();
    poisson(64'h3, start + 50, start + FRAME, 3.0, 600.0, 20000.0);
    triggers.delete();
    for (int trigger = 0; trigger < 8; trigger++) triggers.push_back(start + LATENCY + 100 + 200 * trigger);
    trigger_train(triggers);
    env.wait_count(triggers[$] + 100);
    wait_events(4 * FRAME);
    finish_events(1'b0);
    require("corrected event words", event_corrected, 50);
    require("accesses refused", refused, 2);

    // Bank 1 is freed by the idle readout queue from B + 8208, at most four
    // cycles later. WALK_STAT is polled about every four cycles, so the rule
    // must have decided reads on both sides of that window.
    begin
      longint last_busy;
      longint first_free;
      check_busy_rule();
      rule_states(1, switch_boundary, switch_boundary + 3 * FRAME, last_busy, first_free);
      $display("RESULT bank 1 left at %0d: last read busy by the rule at %0d, first free at %0d",
               switch_boundary, last_busy, first_free);
      require("bank 1 busy by the rule within 16 cycles of B + 8208",
              int'(last_busy >= switch_boundary + 8192));
      require("bank 1 free by the rule within 16 cycles of B + 8212",
              int'(first_free >= 0 && first_free <= switch_boundary + 8228));
    end
    done();
  endtask

  // A switch back to a bank that is still busy from the switch before: it
  // is in force again at once, and the bank just left is busy from the new
  // boundary by the same rule. Windows hold hits of all three periods.
  task automatic test_switch_back();
    localparam int LATENCY = 2000;
    longint start;
    longint back;
    longint last_busy;
    longint first_free;
    longint triggers[$];
    logic [31:0] value;
    logic slverr;
    env.board.expect_no_loss = 1'b1;
    env.stream.frame_gaps = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(300, 10));
    write_reg(TRIG_LAT, 32'(LATENCY));
    write_reg(TRIG_WIN, 32'd300);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1, 1'b1);
    start = next_boundary();
    env.wait_count(start + 20);
    wait_bank_free(0, 4 * FRAME);
    write_random_bank(0, 2000);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(800, 11));
    env.wait_count(next_boundary() + 20);
    start = next_boundary();
    poisson(64'h3, start + 50, start + 3 * FRAME, 4.0, 600.0, 20000.0);
    for (longint cycle = start + LATENCY + 100; cycle < start + 4 * FRAME; cycle += 200) begin
      triggers.push_back(cycle);
    end
    trigger_train(triggers);

    // Bank 0 from the first boundary, bank 1 again from the second
    env.wait_count(start + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b0, 1'b1);
    env.wait_count(start + FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b1, 1'b1);
    back = start + 2 * FRAME;
    env.wait_count(back + 50);
    walk_read(WALK_STAT, value, slverr);
    if (value[1:0] != 2'b11) env.fail($sformatf("WALK_STAT %0h after the switch back", value));
    walk_write_ok(WALK_ADDR, walk_addr_value(0, cal_channels[0], 0));
    walk_write(WALK_DATA, walk_data_value(1, 1), slverr);
    if (!slverr) env.fail("write to bank 0 accepted right after it was left");

    // Bank 0 is freed by the idle queue or a late enough event
    wait_bank_free(0, 4 * FRAME);
    write_random_bank(0, 3000);
    env.wait_count(triggers[$] + 100);
    wait_events(4 * FRAME);
    finish_events();
    require("corrected event words", event_corrected, 50);
    check_busy_rule();
    rule_states(0, back, back + 200, last_busy, first_free);
    require("bank 0 busy by the rule after the switch back", int'(last_busy >= 0));
    rule_states(1, back, back + 200, last_busy, first_free);
    require("bank 1 busy by the rule after the switch back", int'(last_busy >= 0));
    done();
  endtask

  // W1 in triggered readout while triggers keep coming. The stream stalls
  // from shortly before the switch's boundary plus 8192 cycles until after
  // it, so events wait in the trigger queue and it never drains. The old
  // bank must then read free as soon as the event of the first trigger from
  // boundary + 8192 has left, which the header monitor tells the model.
  task automatic test_switch_triggered();
    localparam int LATENCY = 1500;
    localparam int LATENCY_SPAN = 8192;  // TRIG_LAT_MAX + 1
    longint start;
    longint switch_boundary;
    longint triggers[$];
    longint cycle;
    longint freed;
    env.board.expect_no_loss = 1'b0;
    env.stream.frame_gaps = 1'b1;
    write_reg(TRIG_LAT, 32'(LATENCY));
    write_reg(TRIG_WIN, 32'd600);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b0, 1'b1);
    start = next_boundary();
    env.wait_count(start + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b1, 1'b1);
    switch_boundary = next_boundary();
    poisson(ALL_CHANNELS, switch_boundary + 50, switch_boundary + 3 * FRAME, 2.0, 600.0, 8000.0);

    // Gaps of at most 300 cycles, so a trigger waits in every stalled stretch
    cycle = switch_boundary + LATENCY + 100;
    while (cycle < switch_boundary + 3 * FRAME) begin
      triggers.push_back(cycle);
      cycle += $urandom_range(300, 100);
    end
    trigger_train(triggers);
    env.wait_count(switch_boundary + LATENCY_SPAN - 300);
    env.sink.stall(1800);
    wait_bank_free(0, 2 * FRAME);
    freed = env.count;
    checks++;
    if (freed >= triggers[$]) env.fail($sformatf("bank 0 read free at %0d, after the last trigger", freed));
    env.wait_count(triggers[$] + 100);
    wait_events(4 * FRAME);
    checks++;
    if (env.model.walk_free_from[0] < switch_boundary) env.fail("no freeing event header seen");
    finish_events(1'b0);
    $display("RESULT freed=%0d switch=%0d free_from=%0d", freed, switch_boundary,
             env.model.walk_free_from[0]);
    done();
  endtask

  // W3: reads and writes of the free bank during TOT traffic with tready
  // toggling and long stalls that fill the stream
  task automatic host_loop(int bank, longint stop);
    logic [31:0] value;
    logic slverr;
    while (env.count < stop) begin
      walk_write_ok(WALK_ADDR, walk_addr_value(bank, $urandom_range(NUM_CHANNELS - 1),
                                               $urandom_range(SEGMENTS - 1)));
      repeat ($urandom_range(6, 1)) begin
        if ($urandom_range(1)) walk_write_ok(WALK_DATA, walk_data_value($urandom_range(4095),
                                                                         $urandom_range(4000) - 2000));
        else walk_read(WALK_DATA, value, slverr);
      end
      walk_read(bank ? WALK_CTRL1 : WALK_CTRL0, value, slverr);
      walk_read(WALK_STAT, value, slverr);

      // The bank in force refuses, and its hits keep their words
      if ($urandom_range(3) == 0) begin
        walk_write_ok(WALK_ADDR, walk_addr_value(1 - bank, $urandom_range(NUM_CHANNELS - 1),
                                                 $urandom_range(SEGMENTS - 1)));
        walk_write(WALK_DATA, walk_data_value($urandom_range(4095), $urandom_range(4000) - 2000),
                   slverr);
        walk_read(WALK_DATA, value, slverr);
        walk_write(bank ? WALK_CTRL0 : WALK_CTRL1, walk_ctrl_value($urandom_range(3000), 9), slverr);
      end
    end
  endtask

  task automatic test_host_traffic();
    longint start;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 50;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 4 * FRAME, 8.0, 600.0, 5000.0);
    env.wait_count(start + 50);
    wait_bank_free(0, 2 * FRAME);
    fork
      host_loop(0, start + 3 * FRAME);
      begin
        for (int stall = 0; stall < 6; stall++) begin
          env.wait_count(start + 300 + stall * 1900);
          env.sink.stall($urandom_range(600, 200));
        end
      end
    join
    set_mode(EDGES_TOT, 1'b1, 1'b0);
    wait_frame(start / FRAME + 5);
    finish(1'b1);
    require("corrected hits", corrected, 200);
    require("host accesses", accesses, 300);
    require("accesses to the bank in force refused", refused_expected, 30);
    done();
  endtask

  // Every PSLVERR case, and that nothing changes
  task automatic test_pslverr();
    longint boundary;
    logic [31:0] value;
    logic slverr;
    logic [31:0] unused;
    longint setup;
    int waits;
    env.wait_count(FRAME / 2);

    // Bank 0 is in force
    walk_write_ok(WALK_ADDR, walk_addr_value(0, 3, 7));
    walk_write(WALK_DATA, walk_data_value(5, 5), slverr);
    walk_read(WALK_DATA, value, slverr);
    walk_write(WALK_CTRL0, walk_ctrl_value(100, 9), slverr);
    walk_read(WALK_CTRL0, value, slverr);
    walk_read(WALK_ADDR, value, slverr);
    walk_write(WALK_STAT, 32'hFFFF_FFFF, slverr);
    walk_read(WALK_STAT, value, slverr);

    // Channel outside the build on the free bank
    walk_write_ok(WALK_ADDR, walk_addr_value(1, NUM_CHANNELS == 64 ? 63 : NUM_CHANNELS, 31));
    if (NUM_CHANNELS < 64) begin
      walk_write(WALK_DATA, walk_data_value(9, 9), slverr);
      walk_read(WALK_DATA, value, slverr);
      walk_read(WALK_ADDR, value, slverr);
      walk_write_ok(WALK_ADDR, walk_addr_value(1, 63, 0));
      walk_write(WALK_DATA, walk_data_value(9, 9), slverr);
      walk_read(WALK_ADDR, value, slverr);
    end

    // Misaligned and partial accesses
    transfer(1'b1, WALK_DATA + 12'd1, 32'h1234_5678, unused, slverr, setup, waits);
    check_refusal("misaligned WALK_DATA write", BUSY, slverr);
    walk_write_ok(WALK_ADDR, walk_addr_value(1, 2, 30));
    apb_lock.get();
    env.bfm.write(WALK_DATA, walk_data_value(4095, -4096), slverr, 4'h1);
    apb_lock.put();
    check_refusal("WALK_DATA write with one strobe", FREE, slverr);
    if (!slverr) env.model.walk.write_accepted(WALK_DATA, walk_data_value(4095, -4096), 4'h1, env.count);
    apb_lock.get();
    env.bfm.write(WALK_CTRL1, walk_ctrl_value(2 ** 21 - 1, 31), slverr, 4'h8);
    apb_lock.put();
    check_refusal("WALK_CTRL1 write with one strobe", FREE, slverr);
    if (!slverr) env.model.walk.write_accepted(WALK_CTRL1, walk_ctrl_value(2 ** 21 - 1, 31), 4'h8, env.count);
    walk_read(WALK_CTRL1, value, slverr);
    walk_write_ok(WALK_ADDR, walk_addr_value(1, 2, 30));
    walk_read(WALK_DATA, value, slverr);
    walk_read(WALK_DATA, value, slverr);
    walk_read(WALK_ADDR, value, slverr);

    // After a switch to bank 1 the roles turn, and bank 0 reads free once
    // the header of the frame after the boundary has left
    set_mode(EDGES_LEAD, 1'b0, 1'b1);
    env.wait_count(next_boundary() + 20);
    walk_write_ok(WALK_ADDR, walk_addr_value(1, 1, 1));
    walk_write(WALK_DATA, walk_data_value(7, 7), slverr);
    walk_read(WALK_DATA, value, slverr);
    walk_write(WALK_CTRL1, walk_ctrl_value(1, 8), slverr);
    wait_bank_free(0, FRAME);
    walk_write_ok(WALK_ADDR, walk_addr_value(0, 1, 1));
    walk_write_ok(WALK_DATA, walk_data_value(7, 7));
    walk_write_ok(WALK_ADDR, walk_addr_value(0, 1, 1));
    walk_read(WALK_DATA, value, slverr);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(1, 8));
    walk_read(WALK_CTRL0, value, slverr);

    // The refused write left its segment of bank 0 at zero
    walk_write_ok(WALK_ADDR, walk_addr_value(0, 3, 7));
    walk_read(WALK_DATA, value, slverr);

    // WALK_ADDR wraps from the build's last word to channel 0
    walk_write_ok(WALK_ADDR, walk_addr_value(0, NUM_CHANNELS - 1, 31));
    walk_read(WALK_DATA, value, slverr);
    walk_read(WALK_ADDR, value, slverr);

    // Shift stored clamped from below
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(5, 3));
    walk_read(WALK_CTRL0, value, slverr);

    // The setup cycle decides: a write set up in the cycle before the
    // boundary that puts its bank in force is taken, one set up in the
    // boundary's own cycle is refused
    env.wait_count(next_boundary() + 20);
    set_mode(EDGES_LEAD, 1'b0, 1'b0);
    boundary = next_boundary();
    walk_write_in(boundary - 1, WALK_CTRL0, walk_ctrl_value(77, 9), slverr);
    if (slverr !== 1'b0) env.fail("WALK_CTRL0 write set up before its bank's boundary refused");
    walk_read(WALK_CTRL0, value, slverr);
    env.wait_count(boundary + 20);
    wait_bank_free(1, FRAME);
    env.wait_count(next_boundary() + 20);
    set_mode(EDGES_LEAD, 1'b0, 1'b1);
    boundary = next_boundary();
    walk_write_in(boundary, WALK_CTRL1, walk_ctrl_value(88, 10), slverr);
    if (slverr !== 1'b1) env.fail("WALK_CTRL1 write set up in its bank's boundary cycle accepted");
    walk_read(WALK_CTRL1, value, slverr);
    wait_frame(env.count / FRAME);
    require("refused accesses", refused, NUM_CHANNELS < 64 ? 12 : 9);
    require("refusals the model required", refused_expected, NUM_CHANNELS < 64 ? 11 : 8);
    check_busy_rule();
    $display("RESULT test=%s accesses=%0d refused=%0d either=%0d checks=%0d", test_name, accesses,
             refused, either_accesses, checks);
    env.errors += env.board.errors;
    env.conclude(test_name);
  endtask

  // Access in the first cycle after reset, WALK_STAT through the clearing
  // pass, and both banks read back as zero after it
  // WALK_STAT is read as 7 there; every other access is refused
  task automatic reset_with_access(bit is_write, logic [11:0] addr, logic [31:0] data);
    logic [31:0] value;
    logic slverr;
    bit served = !is_write && addr == WALK_STAT;
    check_busy_rule();
    busy_seen.delete();
    env.enter_reset();
    repeat (8) @(negedge env.clk);
    apb_lock.get();
    // The setup phase is driven with the reset's release, so the access
    // phase is the first cycle after reset
    fork
      begin
        @(negedge env.clk);
        env.leave_reset();
        cal.reset(0);
      end
      env.bfm.transfer(is_write, addr, data, 4'hF, value, slverr);
    join
    apb_lock.put();
    accesses++;
    if (slverr === 1'b1) refused++;
    if (served && (slverr !== 1'b0 || value !== 32'd7)) begin
      env.fail($sformatf("WALK_STAT in the first cycle after reset: %08h PSLVERR %b", value, slverr));
    end
    if (!served && slverr !== 1'b1) begin
      env.fail($sformatf("access to 0x%03h in the first cycle after reset: PSLVERR %b", addr, slverr));
    end
    @(negedge env.clk);
    env.sink_offset = longint'(env.sink.cycle) - env.count;
  endtask

  task automatic read_bank_zero(int bank);
    logic [31:0] value;
    logic slverr;
    walk_write_ok(WALK_ADDR, walk_addr_value(bank, 0, 0));
    for (int word = 0; word < NUM_CHANNELS * SEGMENTS; word++) begin
      walk_read(WALK_DATA, value, slverr);
      if (slverr) break;
    end
  endtask

  task automatic test_reset_access();
    logic [31:0] value;
    logic slverr;
    reset_with_access(1'b0, WALK_DATA, '0);
    walk_read(WALK_STAT, value, slverr);
    if (value != 32'd7) env.fail($sformatf("WALK_STAT %0h during the clearing pass", value));
    walk_write(WALK_CTRL1, walk_ctrl_value(5, 9), slverr);
    walk_write_ok(WALK_ADDR, walk_addr_value(1, 1, 1));
    walk_write(WALK_DATA, walk_data_value(1, 1), slverr);
    wait_clearing_pass();
    read_bank_zero(1);
    set_mode(EDGES_LEAD, 1'b0, 1'b1);
    env.wait_count(next_boundary() + 20);
    wait_bank_free(0, FRAME);
    read_bank_zero(0);

    // Both banks written, then a reset: the pass clears them again
    write_random_bank(0, 4095);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(1234, 15));
    reset_with_access(1'b1, WALK_CTRL0, walk_ctrl_value(99, 9));
    walk_read(WALK_CTRL0, value, slverr);
    walk_read(WALK_ADDR, value, slverr);
    reset_with_access(1'b1, WALK_DATA, walk_data_value(3, 3));
    walk_read(WALK_ADDR, value, slverr);
    reset_with_access(1'b0, WALK_STAT, '0);
    env.wait_count(NUM_CHANNELS * SEGMENTS + 20);
    read_bank_zero(1);
    set_mode(EDGES_LEAD, 1'b0, 1'b1);
    env.wait_count(next_boundary() + 20);
    wait_bank_free(0, FRAME);
    read_bank_zero(0);
    require("refused accesses", refused, 5);
    check_busy_rule();
    $display("RESULT test=%s accesses=%0d refused=%0d either=%0d checks=%0d", test_name, accesses,
             refused, either_accesses, checks);
    env.errors += env.board.errors;
    env.conclude(test_name);
  endtask

  // ACCESSES CUT BY A RESET
  // Each is served as if set up in the first cycle after reset, which lies
  // in the clearing pass, whatever cycle it was set up in. The WALK_CTRL0
  // write comes right after the WALK_DATA write, whose round leaves bank 1
  // in force, so that bank 0 is free before its reset.
  localparam int CUT_KINDS = 8;
  bit cut_writes[CUT_KINDS] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0};
  logic [11:0] cut_addrs[CUT_KINDS] = '{
      WALK_DATA, WALK_CTRL0, WALK_CTRL1, WALK_STAT, WALK_ADDR, WALK_ADDR, WALK_CTRL0, WALK_DATA
  };
  int in_force;  // MODE.walk_bank active now
  int cut_accesses;

  // One transfer that the master holds through a reset. Counted in falling
  // edges from the call, the setup phase is driven at the first, reset falls
  // at low_from (0 when it is already low) and rises at high_at.
  task automatic held_through_reset(bit is_write, logic [11:0] addr, logic [31:0] data,
                                    int low_from, int high_at, output logic [31:0] rdata,
                                    output logic slverr);
    apb_lock.get();
    fork
      env.bfm.transfer(is_write, addr, data, 4'hF, rdata, slverr);
      begin
        if (low_from > 0) begin
          repeat (low_from - 1) @(negedge env.clk);
          env.enter_reset();
        end
        repeat (high_at - (low_from > 0 ? low_from : 0)) @(negedge env.clk);
        env.leave_reset();
        cal.reset(0);
        in_force = 0;
      end
    join
    apb_lock.put();
    env.sink_offset = longint'(env.sink.cycle) - env.count;
  endtask

  function automatic logic [31:0] cut_write_data(logic [11:0] addr);
    logic [31:0] value;
    case (addr)
      WALK_DATA: return walk_data_value($urandom_range(4095, 1), $urandom_range(8191) - 4096);
      WALK_ADDR: begin
        value = $urandom;
        value[10:5] = 6'($urandom_range(NUM_CHANNELS - 1));
        value[16] = 1'b1;
        return value;
      end
      default:   return walk_ctrl_value($urandom_range(2 ** 21 - 1, 1), $urandom_range(1) ? 9 : 17);
    endcase
  endfunction

  // Polls WALK_STAT through the clearing pass, which must end with bank 0 in force
  task automatic wait_clearing_pass();
    logic [31:0] value;
    logic slverr;
    do walk_read(WALK_STAT, value, slverr); while (env.count < NUM_CHANNELS * SEGMENTS + 20);
    if (value !== 32'd1) env.fail($sformatf("WALK_STAT %08h after the clearing pass", value));
  endtask

  // Registers away from their reset values before the reset, and WALK_ADDR
  // on the free bank, so that a cut access set up in an ordinary cycle would
  // have been served there
  task automatic move_from_reset(logic [11:0] addr, bit is_write);
    int free = 1 - in_force;
    walk_write_ok(free ? WALK_CTRL1 : WALK_CTRL0, cut_write_data(WALK_CTRL0));
    walk_write_ok(WALK_ADDR, walk_addr_value(free, 0, 0));
    repeat (2) walk_write_ok(WALK_DATA, cut_write_data(WALK_DATA));

    // The pass clears the first words first, so a refused write that reached
    // one of them after the reset would survive it
    if (addr == WALK_DATA && is_write) begin
      walk_write_ok(WALK_ADDR, walk_addr_value(free, 0, $urandom_range(1)));
    end else begin
      walk_write_ok(WALK_ADDR, walk_addr_value(
                    free, $urandom_range(NUM_CHANNELS - 1), $urandom_range(SEGMENTS - 1, 1)));
    end
  endtask

  // One cut access and its checks. A transfer set up in an ordinary cycle
  // is cut by a reset of the given cycles, which falls in an access cycle no
  // later than the one that would have had o_pready. A transfer set up in
  // reset is set up the given cycles before the release.
  task automatic cut_round(int kind, bit in_reset, int cycles);
    bit is_write = cut_writes[kind];
    logic [11:0] addr = cut_addrs[kind];
    logic [31:0] data = is_write ? cut_write_data(addr) : 32'd0;
    logic [31:0] rdata;
    logic [31:0] value;
    logic slverr;
    int low_from;
    int high_at;
    int expected;
    string what;

    // BEFORE THE RESET
    move_from_reset(addr, is_write);
    check_busy_rule();
    busy_seen.delete();
    if (in_reset) begin
      // Reset held before the setup, or falling in its cycle
      low_from = (kind + cycles) % 2;
      high_at  = cycles + 1;
      if (low_from == 0) begin
        env.enter_reset();
        repeat ($urandom_range(3)) @(negedge env.clk);
      end
      what = $sformatf("set up %0d cycles before the reset's release", cycles);
    end else begin
      int last_cycle = is_write ? 1 : addr == WALK_DATA ? 3 : 2;
      int access_cycle = 1 + (cycles - 1) % last_cycle;
      low_from = access_cycle + 1;
      high_at = low_from + cycles;
      what = $sformatf("cut in access cycle %0d by a reset of %0d cycles", access_cycle, cycles);
    end
    what = $sformatf("%s 0x%03h %s", is_write ? "write" : "read", addr, what);

    // THE ACCESS
    held_through_reset(is_write, addr, data, low_from, high_at, rdata, slverr);
    cut_accesses++;
    checks++;
    if (env.count != (is_write ? 2 : 3)) begin
      env.fail($sformatf("%s: completed at count %0d, not %0d", what, env.count, is_write ? 2 : 3));
    end
    expected = expected_refusal(is_write, addr, 0);
    see_access(is_write, addr, 0, slverr, what);
    check_refusal(what, expected, slverr);
    if (slverr === 1'b0 && is_write) env.model.apb_write(addr, data, 4'hF, env.count);
    if (slverr === 1'b0 && !is_write) begin
      checks++;
      if (addr == WALK_STAT) begin
        check_stat(rdata, 1);
        if (rdata !== 32'd7) env.fail($sformatf("%s: WALK_STAT %08h, 7 expected", what, rdata));
      end else if (rdata !== env.model.read_back(addr)) begin
        env.fail($sformatf("%s: %08h, expected %08h", what, rdata, env.model.read_back(addr)));
      end
    end

    // AFTER IT
    walk_read(WALK_STAT, value, slverr);
    walk_read(WALK_ADDR, value, slverr);
    wait_clearing_pass();
    walk_read(WALK_CTRL0, value, slverr);
    walk_read(WALK_CTRL1, value, slverr);
    walk_read(WALK_ADDR, value, slverr);
    if (addr == WALK_ADDR && is_write) begin
      walk_read(WALK_DATA, value, slverr);
      walk_read(WALK_ADDR, value, slverr);
    end
    if (addr == WALK_DATA && is_write) begin
      read_bank_zero(1);
      set_mode(EDGES_LEAD, 1'b0, 1'b1);
      env.wait_count(next_boundary() + 20);
      in_force = 1;
      wait_bank_free(0, FRAME);
      read_bank_zero(0);
    end
  endtask

  task automatic test_reset_cut_access();
    longint start;
    wait_clearing_pass();
    for (int cycles = 1; cycles <= 5; cycles++) begin
      for (int kind = 0; kind < CUT_KINDS; kind++) cut_round(kind, 1'b0, cycles);
    end
    for (int cycles = 1; cycles <= 3; cycles++) begin
      for (int kind = 0; kind < CUT_KINDS; kind++) cut_round(kind, 1'b1, cycles);
    end

    // Traffic after the last reset. No channel is calibrated, so the TOT
    // hits leave RAW and pass the time-walk unit uncorrected.
    first_epoch = env.model.epoch;
    env.board.expect_no_loss = 1'b1;
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + FRAME - 500, 2.0, 600.0, 8000.0);
    wait_frame(start / FRAME);
    finish(1'b1);
    require("accesses cut by a reset", cut_accesses, 8 * CUT_KINDS);
    require("cut accesses refused", refused, 8 * 4);
    done();
  endtask

  // W5: whole-bank reloads during 8 MHz traffic, with no hit lost
  task automatic test_reload();
    longint start;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 90;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 5 * FRAME, 8.0, 600.0, 5000.0);
    env.wait_count(start + 50);
    for (int reload = 0; reload < 3; reload++) begin
      int bank = reload % 2 == 0 ? 0 : 1;
      wait_bank_free(bank, 2 * FRAME);
      write_random_bank(bank, 3000);
      set_mode(EDGES_TOT, 1'b1, bank[0]);
      env.wait_count(next_boundary() + 50);
    end
    wait_frame(start / FRAME + 6);
    finish(1'b1);
    require("corrected hits", corrected, 300);
    require("table words written", env.model.walk.words_written, 4 * NUM_CHANNELS * SEGMENTS);
    done();
  endtask

  // W5 from the stream: a stall builds a backlog in the middle of a frame,
  // then the stream drains it with ready high, once alone and once while the
  // free bank is reloaded. Words must leave back to back in both drains, so
  // host writes that took stream cycles show as idle cycles in the second.
  localparam int DRAIN_STALL = 900;  // cycles, about 100 words at 8 MHz a channel
  localparam int DRAIN_SKIP = 8;  // cycles after the first word of the drain
  localparam int DRAIN_WINDOW = 64;  // cycles counted, well inside the backlog

  function automatic int drained_words(longint stall_from, output longint first);
    int count = 0;
    first = -1;
    foreach (env.sink.words[i]) begin
      longint after = longint'(env.sink.words[i].cycle) - env.sink_offset;
      if (after <= stall_from + DRAIN_STALL / 2) continue;
      if (first < 0) first = after;
      if (after >= first + DRAIN_SKIP && after < first + DRAIN_SKIP + DRAIN_WINDOW) count++;
    end
    return count;
  endfunction

  task automatic test_drain();
    longint start;
    int sent[2];
    int writes = 0;  // table writes set up inside the second drain's window
    env.board.expect_no_loss = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 4 * FRAME, 8.0, 600.0, 5000.0);
    env.wait_count(start + 50);
    wait_bank_free(0, 2 * FRAME);
    for (int pass = 0; pass < 2; pass++) begin
      longint stall_from = start + (2 * pass + 1) * FRAME + 1200;
      longint first;
      env.wait_count(stall_from);
      env.sink.stall(DRAIN_STALL);
      if (pass == 1) begin
        env.wait_count(stall_from + DRAIN_STALL - 100);
        write_random_bank(0, 3000);
      end
      env.wait_count(stall_from + DRAIN_STALL + 400);
      sent[pass] = drained_words(stall_from, first);
      $display("RESULT drain %0d: %0d words in the %0d cycles from %0d", pass, sent[pass],
               DRAIN_WINDOW, first + DRAIN_SKIP);
      foreach (busy_seen[i]) begin
        if (pass == 1 && busy_seen[i].bank == 0 && busy_seen[i].cycle >= first + DRAIN_SKIP &&
            busy_seen[i].cycle < first + DRAIN_SKIP + DRAIN_WINDOW) begin
          writes++;
        end
      end
    end
    wait_frame(start / FRAME + 5);
    finish(1'b1);
    require("corrected hits", corrected, 200);
    require("words back to back in the drain alone", sent[0], DRAIN_WINDOW);
    require("words back to back in the drain with host writes", sent[1], DRAIN_WINDOW);
    require("table writes during the second drain", writes, DRAIN_WINDOW / 8);
    done();
  endtask

  // The walk bit and bank across APPLY boundaries with hits in flight,
  // one APPLY ending at a boundary so that it acts one frame later
  task automatic test_apply_in_flight();
    longint start;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 60;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    env.wait_count(start + 20);
    wait_bank_free(0, 2 * FRAME);
    write_random_bank(0, 2000);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(100, 10));
    start = next_boundary();
    // Poisson pulses on one channel, pulses around every boundary on the other
    poisson(64'(1) << cal_channels[1], start + 50, start + 7 * FRAME, 4.0, 600.0, 8000.0);
    for (int frame = 1; frame <= 6; frame++) begin
      for (int side = -30; side <= 30; side += 10) begin
        if (!coded_pulse(cal_channels[0], start + frame * FRAME + side, 60, 2, 150)) begin
          env.fail("pulse near a boundary refused");
        end
      end
    end
    env.wait_count(start + 100);
    set_mode(EDGES_TOT, 1'b0, 1'b1);
    env.wait_count(start + FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b0);
    env.wait_count(start + 2 * FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b1);
    // APPLY whose access ends at the boundary of frame 4: it acts at frame 5
    env.wait_count(start + 3 * FRAME + 100);
    write_reg(MODE, mode_value(1'b0, EDGES_TOT, 1'b0, 1'b0, 1'b1));
    env.wait_count(start + 4 * FRAME - 3);
    write_reg(APPLY, 32'd1);
    if (env.count != start + 4 * FRAME) begin
      env.fail($sformatf("APPLY completed before cycle %0d, not at the boundary %0d", env.count,
                         start + 4 * FRAME));
    end
    env.wait_count(start + 5 * FRAME + 100);
    set_mode(EDGES_TOT, 1'b1, 1'b0);
    wait_frame(start / FRAME + 8);
    finish(1'b1);
    require("corrected hits", corrected, 100);
    require("calibrated TOT hits left uncorrected", uncorrected_tot, 20);
    done();
  endtask

  // Reset in mid-traffic with walk on, an access in the first cycle after
  // it, and the correction again once a channel is calibrated
  task automatic test_reset_traffic();
    longint start;
    logic [31:0] value;
    logic slverr;
    env.board.expect_no_loss = 1'b1;
    calibrate(64'h3, 2);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 2 * FRAME, 4.0, 600.0, 8000.0);
    env.wait_count(start + FRAME + 1234);

    // The frames received before the reset are checked now, because the
    // reset clears the calibration model's table history
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == first_epoch) env.model.hits[i].may_lose = 1'b1;
    end
    env.stream.poll();
    env.board.check(first_epoch, first_epoch);
    classify_hits(first_epoch);
    reset_with_access(1'b1, WALK_DATA, walk_data_value(1, 1));
    first_epoch = env.model.epoch;
    cal_channels.delete();
    calibrated = '0;
    calibrate(64'h3, 1);
    write_random_bank(1, 2000);
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 2 * FRAME, 4.0, 600.0, 8000.0);
    wait_frame(start / FRAME + 3);
    finish(1'b0);
    require("corrected hits before and after the reset", corrected, 100);
    done();
  endtask

  // 64 channels: TOT with walk on at 4 MHz a channel, the stream ready 90%
  // of cycles, a reload of the free bank and a bank switch in mid-run. Four
  // channels in different groups are calibrated; the others send RAW words,
  // which pass untouched.
  task automatic test_walk64();
    logic [63:0] cal_mask = 64'h8000_0040_0002_0001;
    longint start;
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 90;
    calibrate(cal_mask, 4);
    write_random_bank(1, 2000);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(1000, 11));
    configure(ALL_CHANNELS, EDGES_TOT, 1'b1, 1'b1);
    start = next_boundary();
    poisson(ALL_CHANNELS, start + 50, start + 6 * FRAME, 4.0, 600.0, 20000.0);
    env.wait_count(start + 50);
    wait_bank_free(0, 2 * FRAME);
    write_random_bank(0, 2000);
    walk_write_ok(WALK_CTRL0, walk_ctrl_value(0, 12));
    set_mode(EDGES_TOT, 1'b1, 1'b0);
    wait_frame(start / FRAME + 7);
    finish(1'b1);
    require("corrected hits", corrected, 300);
    require("RAW TOT hits", env.board.matched - corrected, 1000);
    done();
  endtask

  // MEASUREMENT
  // The first channel sees walked pulses of random widths, the second a
  // pulse of fixed width a fixed delay after each arrival. The table holds
  // the walk function at the segment ends. The differences of the leading
  // times, before correction (walk off) and after it, go to OUT_FILE for
  // dv/tb/walk_measure/check.py.
  localparam real MEASURE_DELAY_PS = 5000.0;
  localparam real MEASURE_MIN_PS = 1000.0;
  localparam real MEASURE_MAX_PS = 40000.0;
  localparam int MEASURE_BASE = 2048;
  localparam int MEASURE_SHIFT = 12;

  function automatic int walk_lsb(int width);
    return int'(env.line.walk_ps(real'(width) * PERIOD_PS / 4096.0) * 4096.0 / PERIOD_PS);
  endfunction

  task automatic measured_pulses(int walked, int reference, longint first_cycle, int count,
                                 output longint last_cycle);
    longint cycle = first_cycle;
    int placed = 0;
    while (placed < count) begin
      real arrival = env.gen.cycle_start(cycle) + PERIOD_PS * real'($urandom_range(9999)) / 10000.0;
      real width = MEASURE_MIN_PS + (MEASURE_MAX_PS - MEASURE_MIN_PS) * real'($urandom_range(9999)) / 10000.0;
      real lead = arrival + MEASURE_DELAY_PS;
      if (env.gen.walked_pulse(walked, arrival, width) &&
          env.gen.pulse(reference, env.gen.guard(lead), env.gen.guard(env.gen.guard(lead) + 3000.0))) begin
        placed++;
      end
      cycle += longint'((width + MEASURE_DELAY_PS + 6000.0) / PERIOD_PS) + 2;
    end
    last_cycle = cycle;
  endtask

  task automatic test_measure();
    int offsets[SEGMENTS];
    int slopes[SEGMENTS];
    int walked;
    int reference;
    int pairs = 100 * 23;
    string out_file = "walk_measure.txt";
    longint start;
    longint stop;
    longint phase_start[3];
    real amplitude = env.line.walk_amplitude_ps;
    void'($value$plusargs("PAIRS=%d", pairs));
    void'($value$plusargs("OUT_FILE=%s", out_file));
    env.board.expect_no_loss = 1'b1;
    calibrate(64'h3, 2);
    walked = cal_channels[0];
    reference = cal_channels[1];
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      int low = walk_lsb(MEASURE_BASE + segment * 4096);
      int high = walk_lsb(MEASURE_BASE + (segment + 1) * 4096);
      offsets[segment] = low;
      slopes[segment]  = high - low;
    end
    write_table(1, walked, offsets, slopes);
    walk_write_ok(WALK_CTRL1, walk_ctrl_value(MEASURE_BASE, MEASURE_SHIFT));

    // The offset between the two channels' calibrations with no walk, then
    // the walk before correction and after it
    for (int phase = 0; phase < 3; phase++) begin
      set_mode(EDGES_TOT, phase == 2, 1'b1);
      env.line.walk_amplitude_ps = (phase == 0) ? 0.0 : amplitude;
      start = next_boundary() + 100;
      phase_start[phase] = start;
      measured_pulses(walked, reference, start, phase == 0 ? pairs / 4 : pairs / 2, stop);
      env.wait_count(stop + 100);
    end
    env.line.walk_amplitude_ps = amplitude;
    wait_frame(env.count / FRAME + 1);
    finish_measure(walked, reference, phase_start, out_file);
  endtask

  task automatic finish_measure(int walked, int reference, longint phase_start[3], string out_file);
    tw_exp_hit by_cycle[longint];
    int file;
    int written = 0;
    real lsb_ps = PERIOD_PS / 4096.0;
    env.stream.poll();
    env.board.check(first_epoch, env.model.epoch);
    classify_hits(env.model.epoch);
    file = $fopen(out_file, "w");
    $fdisplay(file, "params period_ps %0.3f amplitude_ps %0.3f scale_ps %0.3f base %0d shift %0d",
              PERIOD_PS, env.line.walk_amplitude_ps, env.line.walk_scale_ps, MEASURE_BASE,
              MEASURE_SHIFT);
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      if (hit.epoch == env.model.epoch && hit.channel == reference && hit.matched && hit.edge_type == 2) begin
        by_cycle[hit.cycle] = hit;
      end
    end
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      longint lead_sent;
      int phase;
      if (hit.epoch != env.model.epoch || hit.channel != walked || !hit.matched || hit.edge_type != 2) continue;
      if (hit.cycle < phase_start[0]) continue;
      phase = hit.cycle >= phase_start[2] ? 2 : hit.cycle >= phase_start[1] ? 1 : 0;
      lead_sent = (hit.frame() * FRAME + (hit.got_sent[49] ? -1 : longint'(hit.got_sent[47:36]))) * 4096 +
          longint'(hit.got_sent[35:24]);
      // The reference pulse rose in the cycle of arrival + delay
      for (longint cycle = hit.cycle; cycle <= hit.cycle + 5; cycle++) begin
        tw_exp_hit other;
        real gap;
        longint other_sent;
        if (!by_cycle.exists(cycle)) continue;
        other = by_cycle[cycle];
        gap = real'(cycle - hit.cycle) * PERIOD_PS + other.tau_ps - hit.tau_ps;
        if (gap < MEASURE_DELAY_PS - 1500.0 - PERIOD_PS || gap > MEASURE_DELAY_PS + PERIOD_PS) continue;
        other_sent = (other.frame() * FRAME + longint'(other.got_sent[47:36])) * 4096 +
            longint'(other.got_sent[35:24]);
        // phase (0 no walk, 1 walk, 2 walk corrected), width, measured
        // difference plus the delay (LSB), the true walk (ps), the model's c
        $fdisplay(file, "pair %0d %0d %0d %0.3f %0d", phase, hit.got_sent[23:0],
                  lead_sent - other_sent + longint'(MEASURE_DELAY_PS / lsb_ps + 0.5),
                  MEASURE_DELAY_PS - gap, phase == 2 ? hit.walk_c : 0);
        written++;
        break;
      end
    end
    $fclose(file);
    $display("RESULT test=%s pairs=%0d corrected=%0d", test_name, written, corrected);
    require("measured pairs", written, 100);
    check_busy_rule();
    $display("PYCHECK %s", out_file);
    env.conclude(test_name);
  endtask

  task automatic run_test(string name);
    case (name)
      "function": test_function();
      "random": test_random();
      "borrow": test_borrow();
      "untouched": test_untouched();
      "overlap": test_overlap();
      "bank_switch": test_bank_switch();
      "switch_triggered": test_switch_triggered();
      "switch_back": test_switch_back();
      "host_traffic": test_host_traffic();
      "pslverr": test_pslverr();
      "reset_access": test_reset_access();
      "reset_cut_access": test_reset_cut_access();
      "reload": test_reload();
      "drain": test_drain();
      "apply_in_flight": test_apply_in_flight();
      "reset_traffic": test_reset_traffic();
      "walk64": test_walk64();
      "measure": test_measure();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    wait (active);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "function";
    void'($value$plusargs("CAL_LOG2=%d", cal_log2));
    env.max_cycles = 600000;
    apb_lock = new(1);
    env.build();
    cal = new(NUM_CHANNELS, NUM_TAPS);
    env.model.cal = cal;
    env.gen.start_guard_ps = 30.0;
    fork
      swap_monitor();
      header_monitor();
    join_none
    env.reset_block(5);
    first_epoch = env.model.epoch;
    run_test(test_name);
  end

endmodule
