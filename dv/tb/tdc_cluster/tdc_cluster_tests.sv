// Clustering tests at the top level, one test a run selected by +TEST. The
// module drives the environment "env" of the top that holds it, and runs
// when bench_selected picks BENCH.
module tdc_cluster_tests #(
    parameter int NUM_CHANNELS = 8,
    parameter string BENCH = "cluster",
    parameter string DEFAULT_BENCH = "cluster"
);

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam logic [63:0] ALL_CHANNELS = (NUM_CHANNELS == 64) ? '1 : (64'd1 << NUM_CHANNELS) - 1;
  localparam int CLOCK_PERIOD = 1740;  // harness time units
  localparam int D_CLUSTER = 20;
  localparam int TRAILER_LIMIT = 64 + D_CLUSTER;
  localparam int MUST_FORM = tw_cluster::MUST_FORM;
  localparam int MUST_MISS = tw_cluster::MUST_MISS;
  localparam int EITHER = tw_cluster::EITHER;

  typedef longint cycle_list_t[$];

  bit active;  // this module's bench was picked for the run
  string test_name;
  int first_epoch;
  int edge_mode;  // +EDGES
  bit frames_expected = 1'b1;
  bit events_expected;
  bit check_trailers;  // the stream is always ready, so trailers leave within their bound
  bit lossless = 1'b1;
  int partial_needed;  // cluster words that must lack a lost member
  int wordless_needed;  // clusters whose members must all be lost
  longint triggers_fired;
  longint count_from;  // last clearing write of the cluster counters

  // CLUSTERS THE TEST PLACED
  // Worked out by hand from the specification's rules and compared with the
  // clusters the model formed, with the slot verdict each must get.
  typedef struct {
    int first;
    int size;
    longint e0;
    int verdict;
  } wanted_t;
  wanted_t wanted[$];
  bit wanted_all = 1'b1;  // the model may form no cluster beyond those placed

  // Masks that the word of a placed cluster must show
  typedef struct {
    int first;
    longint e0;
    int mask;
  } mask_wanted_t;
  mask_wanted_t masks_wanted[$];

  function automatic void want(int first, int size, longint e0, int verdict = MUST_FORM);
    wanted_t item;
    item.first = first;
    item.size = size;
    item.e0 = e0;
    item.verdict = verdict;
    wanted.push_back(item);
  endfunction

  function automatic void want_mask(int first, longint e0, int mask);
    mask_wanted_t item;
    item.first = first;
    item.e0 = e0;
    item.mask = mask;
    masks_wanted.push_back(item);
  endfunction

  // SETUP
  task automatic setup(logic [63:0] channels, int edges, bit triggered = 1'b0);
    env.write_reg(CH_EN_LO, channels[31:0]);
    if (NUM_CHANNELS > 32) env.write_reg(CH_EN_HI, channels[63:32]);
    env.write_reg(MODE, mode_value(triggered, edges, 1'b0));
    env.write_reg(APPLY, 32'd1);
  endtask

  task automatic set_readout(bit triggered);
    env.write_reg(MODE, mode_value(triggered, edge_mode, 1'b0));
    env.write_reg(APPLY, 32'd1);
  endtask

  task automatic set_cluster(bit enable, int window);
    env.write_reg(CLUSTER_CTRL, cluster_ctrl_value(enable, window));
  endtask

  task automatic set_breaks(logic [63:0] breaks);
    env.write_reg(CLUSTER_BREAK_LO, breaks[31:0]);
    env.write_reg(CLUSTER_BREAK_HI, breaks[63:32]);
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    env.read_reg(addr, value);
    if (value !== expected) env.fail($sformatf("%s reads %08h, expected %08h", what, value, expected));
  endtask

  // STIMULUS
  // A pulse whose rising edge lands at a clean code of a cycle. Lower codes
  // are later in the cycle, and code 0 is first seen one snapshot late.
  task automatic pulse(int channel, longint cycle, int code = 150, real width_ps = 2600.0);
    if (!env.gen.pulse_at_code(channel, cycle, code, width_ps)) begin
      $fatal(1, "stimulus: pulse of channel %0d in cycle %0d refused", channel, cycle);
    end
  endtask

  // A pulse about a whole number of cycles wide, for TOT widths
  task automatic long_pulse(int channel, longint cycle, int cycles, int code = 150);
    pulse(channel, cycle, code, real'(cycles) * PERIOD_PS + 300.0);
  endtask

  // Showers at Poisson times: each fires a run of one to max_size
  // neighbouring channels, each edge up to spread cycles after the
  // shower's time. Returns the pulses placed.
  function automatic int showers(longint first_cycle, longint last_cycle, real rate_mhz, int spread,
                                 int max_size, real max_width_ps);
    real now = real'(first_cycle) * PERIOD_PS;
    real stop = real'(last_cycle) * PERIOD_PS;
    real mean_ps = 1.0e6 / rate_mhz;
    int placed = 0;
    forever begin
      real uniform = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
      int size = $urandom_range(max_size, 1);
      int first = $urandom_range(NUM_CHANNELS - 1);
      now += -mean_ps * $ln(uniform);
      if (now >= stop) break;
      for (int i = 0; i < size && first + i < NUM_CHANNELS; i++) begin
        real rise = env.gen.guard(now + real'($urandom_range(1000 * spread)) / 1000.0 * PERIOD_PS);
        real fall = env.gen.guard(rise + 800.0 + real'($urandom_range(int'(max_width_ps))));
        if (fall < stop && env.gen.pulse(first + i, rise, fall)) placed++;
      end
    end
    return placed;
  endfunction

  // TRIGGERS
  // The pin rises at a random phase of its cycle, so the stamp is that cycle
  task automatic fire();
    int phase = $urandom_range(CLOCK_PERIOD - 100, 20);
    @(posedge env.clk);
    #(phase);
    env.trigger = 1'b1;
    if (env.rst_n) begin
      void'(env.model.add_trigger(env.count));
      triggers_fired++;
    end
    #(2 * CLOCK_PERIOD);
    env.trigger = 1'b0;
    #(2 * CLOCK_PERIOD);
  endtask

  task automatic trigger_train(cycle_list_t cycles);
    foreach (cycles[i]) begin
      if (env.count >= cycles[i]) $fatal(1, "stimulus: trigger for cycle %0d at count %0d", cycles[i], env.count);
      env.wait_count(cycles[i] - 1);
      fire();
    end
  endtask

  task automatic start_triggers(cycle_list_t cycles);
    fork
      trigger_train(cycles);
    join_none
  endtask

  function automatic int events_received();
    int total = 0;
    foreach (env.stream.frames[i]) begin
      if (env.stream.frames[i].epoch == env.stream.epoch && env.stream.frames[i].is_event) total++;
    end
    return total;
  endfunction

  function automatic int triggered_taken();
    int total = 0;
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].epoch == env.model.epoch && env.model.triggers[i].triggered) total++;
    end
    return total;
  endfunction

  task automatic drain_events(longint limit);
    logic [31:0] lost;
    longint started = env.count;
    forever begin
      repeat (256) @(negedge env.clk);
      env.stream.poll();
      env.read_reg(TRIG_LOST, lost);
      if (events_received() + int'(lost) >= triggered_taken()) break;
      if (env.count - started > limit) begin
        env.fail($sformatf("%0d events and %0d dropped of %0d triggers after %0d cycles",
                           events_received(), lost, triggered_taken(), limit));
        break;
      end
    end
  endtask

  // Frames are sent for exactly the triggerless frames
  function automatic void check_frames_sent(longint last_frame);
    bit seen[longint];
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      if (frame.epoch != env.stream.epoch || frame.is_event) continue;
      seen[longint'(frame.number)] = 1'b1;
      if (env.model.cfg_at(frame_start(longint'(frame.number))).triggered) begin
        env.fail($sformatf("frame %0d sent in triggered mode", frame.number));
      end
    end
    for (longint number = 0; number <= last_frame; number++) begin
      if (!env.model.cfg_at(frame_start(number)).triggered && !seen.exists(number)) begin
        env.fail($sformatf("triggerless frame %0d not sent", number));
      end
    end
  endfunction

  // Waits for a triggerless frame of the current epoch; event numbers do not count
  task automatic wait_frame(longint frame);
    forever begin
      @(negedge env.clk);
      env.stream.poll();
      for (int i = env.stream.frames.size() - 1; i >= 0; i--) begin
        tw_frame received = env.stream.frames[i];
        if (received.epoch != env.stream.epoch) break;
        if (!received.is_event && longint'(received.number) >= frame) return;
      end
    end
  endtask

  // COUNTERS
  task automatic clear_counters();
    env.write_reg(CLUSTER_COUNT, 32'hFFFF_FFFF);
    env.write_reg(CLUSTER_MISSED, 32'hFFFF_FFFF);
    count_from = env.count;
  endtask

  // Counter reads during a run, checked once the stream has decided every
  // cluster. The first access cycle is two cycles after the read is issued.
  typedef struct {
    longint access;
    int formed;
    int missed;
  } counter_read_t;
  counter_read_t counter_reads[$];

  task automatic note_counters();
    counter_read_t item;
    logic [31:0] formed;
    logic [31:0] missed;
    item.access = env.count + 2;
    env.read_reg(CLUSTER_COUNT, formed);
    env.read_reg(CLUSTER_MISSED, missed);
    item.formed = int'(formed);
    item.missed = int'(missed);
    counter_reads.push_back(item);
  endtask

  function automatic void check_counter_reads();
    foreach (counter_reads[i]) begin
      int formed_least;
      int formed_most;
      int missed_least;
      int missed_most;
      counter_read_t item = counter_reads[i];
      env.board.cluster_read_range(env.model.epoch, count_from, item.access, formed_least, formed_most,
                                   missed_least, missed_most);
      if (item.formed < formed_least || item.formed > formed_most) begin
        env.fail($sformatf("CLUSTER_COUNT read in cycle %0d is %0d, expected %0d to %0d", item.access,
                           item.formed, formed_least, formed_most));
      end
      if (item.missed < missed_least || item.missed > missed_most) begin
        env.fail($sformatf("CLUSTER_MISSED read in cycle %0d is %0d, expected %0d to %0d", item.access,
                           item.missed, missed_least, missed_most));
      end
    end
  endfunction

  // CLUSTER_COUNT must lie between the clusters surely formed and those
  // possibly formed, and with CLUSTER_MISSED add up to every cluster closed
  task automatic check_cluster_counters();
    logic [31:0] formed;
    logic [31:0] missed;
    int least;
    int most;
    int total;
    env.board.cluster_count_range(env.model.epoch, count_from, least, most, total);
    env.read_reg(CLUSTER_COUNT, formed);
    env.read_reg(CLUSTER_MISSED, missed);
    if (int'(formed) < least || int'(formed) > most) begin
      env.fail($sformatf("CLUSTER_COUNT reads %0d, expected %0d to %0d", formed, least, most));
    end
    if (int'(formed) + int'(missed) != total) begin
      env.fail($sformatf("CLUSTER_COUNT %0d and CLUSTER_MISSED %0d, %0d clusters closed", formed, missed,
                         total));
    end
    $display("RESULT cluster counters formed=%0d missed=%0d closed=%0d", formed, missed, total);
  endtask

  // The model's clusters of the epoch against those the test placed. The
  // verdicts are compared only when the stream agreed with the model, since
  // each depends on what happened to the clusters before it.
  function automatic void check_wanted();
    bit used[int];
    if (wanted.size() == 0) return;
    if (env.model.clusters == null) begin
      env.fail("stimulus check: the model took no edge for clustering");
      return;
    end
    foreach (wanted[w]) begin
      int found = -1;
      foreach (env.model.clusters.clusters[c]) begin
        tw_cluster cluster = env.model.clusters.clusters[c];
        if (cluster.epoch != env.model.epoch || used.exists(c)) continue;
        if (cluster.first == wanted[w].first && cluster.size == wanted[w].size &&
            cluster.e0 == wanted[w].e0) begin
          found = c;
          break;
        end
      end
      if (found < 0) begin
        env.fail($sformatf("stimulus check: no cluster from ch %0d of size %0d with e0 %0d in the model",
                           wanted[w].first, wanted[w].size, wanted[w].e0));
        continue;
      end
      used[found] = 1'b1;
      if (env.board.errors == 0 && env.model.clusters.clusters[found].verdict != wanted[w].verdict) begin
        env.fail($sformatf("stimulus check: verdict %0d, %0d placed, for %s",
                           env.model.clusters.clusters[found].verdict, wanted[w].verdict,
                           env.model.clusters.clusters[found].describe()));
      end
    end
    foreach (env.model.clusters.clusters[c]) begin
      if (!wanted_all) break;
      if (env.model.clusters.clusters[c].epoch != env.model.epoch || used.exists(c)) continue;
      env.fail($sformatf("stimulus check: model formed %s, not placed",
                         env.model.clusters.clusters[c].describe()));
    end
  endfunction

  function automatic void check_masks();
    foreach (masks_wanted[w]) begin
      tw_cluster found = null;
      if (env.model.clusters != null) begin
        foreach (env.model.clusters.clusters[c]) begin
          tw_cluster cluster = env.model.clusters.clusters[c];
          if (cluster.epoch == env.model.epoch && cluster.first == masks_wanted[w].first &&
              cluster.e0 == masks_wanted[w].e0) begin
            found = cluster;
          end
        end
      end
      if (found == null) begin
        env.fail($sformatf("no cluster from ch %0d with e0 %0d in the model", masks_wanted[w].first,
                           masks_wanted[w].e0));
      end else if (found.copies == 0) begin
        env.fail($sformatf("no word for %s", found.describe()));
      end else if (found.mask != masks_wanted[w].mask) begin
        env.fail($sformatf("mask %02h, expected %02h, for %s", found.mask, masks_wanted[w].mask,
                           found.describe()));
      end
    end
  endfunction

  // Every hit of the epoch before a cycle may be lost, if counted
  function automatic void allow_loss_before(int epoch, longint cycle);
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].epoch == epoch && env.model.hits[i].cycle < cycle) begin
        env.model.hits[i].may_lose = 1'b1;
      end
    end
  endfunction

  // FINAL CHECKS
  task automatic finish(longint last_frame);
    logic [31:0] value;
    int stat_sum = 0;
    int trailer_sum = 0;
    if (events_expected) drain_events(60000);
    if (frames_expected) wait_frame(last_frame);
    repeat (64) @(negedge env.clk);
    env.stream.poll();
    if (frames_expected) env.board.check(first_epoch, env.model.epoch);
    if (events_expected) env.board.check_events(first_epoch, env.model.epoch);
    env.board.check_clusters(first_epoch, env.model.epoch);
    check_wanted();
    check_masks();
    if (partial_words() < partial_needed) begin
      env.fail($sformatf("%0d cluster words lack a member, %0d expected", partial_words(), partial_needed));
    end
    if (env.board.clusters_unseen[MUST_FORM] < wordless_needed) begin
      env.fail($sformatf("%0d clusters that had to form sent no word, %0d expected",
                         env.board.clusters_unseen[MUST_FORM], wordless_needed));
    end
    if (events_expected) check_frames_sent(last_frame);
    if (check_trailers) env.check_trailer_times(1, TRAILER_LIMIT);
    check_cluster_counters();
    check_counter_reads();

    // LOST HITS
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      int least = env.board.missing_hits_of[channel] + env.board.missing_of[channel];
      int most = env.board.missing_pairs_of[channel] + env.board.unmatched_of[channel] +
          env.board.missing_of[channel];
      env.read_reg(STAT_LOST + 12'(4 * channel), value);
      stat_sum += int'(value);
      if (lossless && value != 0) env.fail($sformatf("STAT_LOST[%0d] reads %0d", channel, value));
      if (int'(value) < least || int'(value) > most) begin
        env.fail($sformatf("STAT_LOST[%0d] reads %0d, outside %0d to %0d from the missing hits",
                           channel, value, least, most));
      end
    end
    foreach (env.stream.frames[i]) begin
      if (env.stream.frames[i].epoch == env.stream.epoch) trailer_sum += env.stream.frames[i].lost_count;
    end
    if (trailer_sum != stat_sum) begin
      env.fail($sformatf("trailers count %0d lost hits, STAT_LOST %0d", trailer_sum, stat_sum));
    end

    $display(
        "RESULT test=%s edges=%0d clusters=%0d singles=%0d formed=%0d missed=%0d either=%0d cluster_words=%0d frame_hits=%0d event_hits=%0d events=%0d stat_lost=%0d trailer_worst=%0d",
        test_name, edge_mode, env.model.clusters == null ? 0 : env.model.clusters.clusters.size(),
        env.model.clusters == null ? 0 : env.model.clusters.singles,
        env.board.clusters_formed, env.board.clusters_missed, env.board.clusters_either,
        env.board.cluster_copies, env.board.matched, env.board.event_matched,
        env.board.events_checked, stat_sum, env.trailer_worst);
    if (env.board.cluster_copies == 0) env.fail("no cluster word was checked");
    env.conclude(test_name);
  endtask

  // TESTS
  // Two and three neighbours in one cycle and across the window, edges one
  // cycle beyond it, the example of the specification with a second edge
  // of a member, an earliest member that is not the first channel, and in
  // TOT mode widths whose sum overflows and saturates. The counters are
  // cleared between two parts.
  task automatic test_neighbours();
    int window = 2;
    longint c = frame_start(1) + 300;
    longint cleared;
    check_trailers = edge_mode != EDGES_TOT;
    env.write_reg(TOT_MAX, 32'd100);
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, window);

    pulse(0, c, 200);
    pulse(1, c, 120);
    want(0, 2, c);
    c += 100;
    pulse(3, c, 90);
    pulse(4, c + window, 180);
    want(3, 2, c);
    c += 100;
    pulse(5, c);
    pulse(6, c + window + 1);
    c += 100;
    pulse(5, c, 60);
    pulse(6, c, 250);
    pulse(7, c, 140);
    want(5, 3, c);
    c += 100;
    pulse(2, c + 1, 100);
    pulse(3, c, 30);
    pulse(4, c + 2, 220);
    want(2, 3, c);
    c += 100;
    pulse(3, c, 150, 600.0);
    pulse(4, c, 140, 600.0);
    pulse(4, c + 1, 160);
    pulse(5, c + 2, 150);
    pulse(6, c + 3, 150);
    want(3, 3, c);
    c += 100;
    pulse(1, c, 100);
    pulse(0, c + 1, 200);
    want(0, 2, c);
    c += 100;
    pulse(7, c, 100);
    pulse(2, c + 1, 100);
    c += 100;

    // Widths of whole cycles, one beyond TOT_MAX, then two beyond it
    long_pulse(2, c, 30, 70);
    long_pulse(3, c, 45, 190);
    want(2, 2, c);
    c += 200;
    long_pulse(4, c, 150, 110);
    long_pulse(5, c + 1, 10, 40);
    want(4, 2, c);
    c += 300;
    long_pulse(0, c, 150);
    long_pulse(1, c, 150, 80);
    long_pulse(2, c + 2, 120, 230);
    want(0, 3, c);
    c += 300;

    // After the clearing write
    cleared = c;
    c += 100;
    pulse(6, c, 170);
    pulse(7, c + 1, 50);
    want(6, 2, c);
    pulse(1, c + 50);
    pulse(2, c + 50);
    want(1, 2, c + 50);

    env.wait_count(cleared);
    clear_counters();
    finish(3);
  endtask

  // Neighbours in the last cycle of a frame and the first of the next: one
  // cluster where no setting becomes active at the boundary, whose word
  // goes with its earliest member, and two single hits where an APPLY of
  // unchanged values or a write of an unrelated B register with its own
  // value acts there
  task automatic test_boundaries();
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 3);
    for (int frame = 2; frame <= 6; frame++) begin
      longint boundary = frame_start(frame);
      pulse(0, boundary - 1, 200);
      pulse(1, boundary, 100);
      pulse(4, boundary, 230);
      pulse(3, boundary + 1, 50);
      pulse(6, boundary - 2, 90);
      pulse(7, boundary, 90);
      if (frame == 2) begin
        want(0, 2, boundary - 1);
        want(6, 2, boundary - 2);
      end
      want(3, 2, boundary);
    end
    env.wait_count(frame_start(2) + 2000);
    env.write_reg(APPLY, 32'd1);
    env.wait_count(frame_start(3) + 2000);
    env.write_reg(CAL_TIMEOUT, 32'd64);
    env.wait_count(frame_start(4) + 2000);
    env.write_reg(COINC_PAIR + 12'd20, coinc_pair_value(2, 5, 1'b1));
    env.wait_count(frame_start(5) + 2000);
    env.write_reg(TRIG_WIN, 32'd0);
    finish(7);
  endtask

  // A break bit between channels 3 and 4, the unused bit of channel 7 and
  // every bit of CLUSTER_BREAK_HI set, then the break cleared at a boundary
  // with a pair on both sides of it
  task automatic test_break();
    longint c = frame_start(1) + 300;
    longint boundary = frame_start(2);
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 1);
    set_breaks({32'hFFFF_FFFF, 32'h0000_0088});
    expect_reg(CLUSTER_BREAK_LO, 32'h0000_0088, "CLUSTER_BREAK_LO");
    expect_reg(CLUSTER_BREAK_HI, 32'hFFFF_FFFF, "CLUSTER_BREAK_HI");

    pulse(3, c);
    pulse(4, c);
    c += 100;
    for (int channel = 2; channel < 6; channel++) pulse(channel, c, 40 + 40 * channel);
    want(2, 2, c);
    want(4, 2, c);
    c += 100;
    pulse(3, c);
    pulse(4, c + 1);
    c += 100;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) pulse(channel, c + channel % 2, 200 - 20 * channel);
    want(0, 4, c);
    want(4, 4, c);
    c += 100;
    pulse(6, c);
    pulse(7, c);
    want(6, 2, c);

    // Across the boundary that clears the break, and after it
    pulse(3, boundary - 1);
    pulse(4, boundary);
    pulse(3, boundary + 300);
    pulse(4, boundary + 300);
    want(3, 2, boundary + 300);

    env.wait_count(frame_start(1) + 2500);
    env.write_reg(CLUSTER_BREAK_LO, 32'd0);
    finish(3);
  endtask

  // Free edges joining open clusters: two clusters merged by an edge
  // between them, a merged cluster that keeps the earlier e0 and closes
  // with it, an edge joining in the cycle of the close, and a chain that
  // reaches past the window
  task automatic test_merge();
    int window = 3;
    longint c = frame_start(1) + 300;
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, window);

    pulse(2, c);
    pulse(4, c);
    pulse(3, c + 1);
    want(2, 3, c);
    c += 100;
    pulse(0, c);
    pulse(1, c);
    pulse(3, c + 1);
    pulse(4, c + 1);
    pulse(2, c + 2);
    want(0, 5, c);
    c += 100;
    pulse(5, c);
    pulse(6, c);
    pulse(7, c + window);
    want(5, 3, c);
    c += 100;
    pulse(0, c);
    pulse(1, c + 2);
    pulse(2, c + 4);
    want(0, 2, c);
    c += 100;
    pulse(0, c);
    pulse(1, c);
    pulse(2, c + 1);
    pulse(3, c + 1);
    want(0, 4, c);
    c += 100;

    // Channel 5 joins in the cycle the merged cluster closes
    pulse(0, c, 60);
    pulse(1, c, 90);
    pulse(3, c + 2, 120);
    pulse(4, c + 2, 150);
    pulse(2, c + 2, 180);
    pulse(5, c + 3, 210);
    want(0, 6, c);
    c += 100;

    // A cluster opened in c + 2 merges into the one of c, and the merged
    // one closes after c + 3, so channel 5 in c + 4 stays alone
    pulse(0, c);
    pulse(1, c);
    pulse(3, c + 2);
    pulse(4, c + 2);
    pulse(2, c + 3);
    pulse(5, c + 4);
    want(0, 5, c);
    finish(3);
  endtask

  // A second edge on a member channel belongs to no cluster, a one-edge
  // cluster makes its channel a member, and a member channel is free
  // again once its cluster has closed
  task automatic test_second_edge();
    int window = 4;
    int spacing = 150;  // so that the FIFOs holding two hits of a case end before the next
    longint c = frame_start(1) + 300;
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, window);

    pulse(1, c, 150, 600.0);
    pulse(2, c);
    pulse(1, c + 2);
    want(1, 2, c);
    c += spacing;
    pulse(1, c, 150, 600.0);
    pulse(2, c);
    pulse(1, c + 2);
    pulse(0, c + 2);
    want(0, 3, c);
    c += spacing;
    pulse(1, c);
    pulse(2, c, 150, 600.0);
    pulse(2, c + window + 1);
    pulse(3, c + window + 1);
    want(1, 2, c);
    want(2, 2, c + window + 1);
    c += spacing;
    pulse(3, c);
    pulse(4, c, 150, 600.0);
    pulse(4, c + 1);
    pulse(5, c + 1);
    want(3, 3, c);
    c += spacing;
    pulse(6, c, 150, 600.0);
    pulse(6, c + 2);
    pulse(7, c + 3);
    want(6, 2, c);
    finish(3);
  endtask

  // Every window from 0 to 7, one a frame, with a neighbour at W (a
  // cluster) and at W + 1 (two hits), and a run of three closing at W
  task automatic test_windows();
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 0);
    for (int window = 0; window <= 7; window++) begin
      longint c = frame_start(1 + window) + 300;
      pulse(0, c, 90);
      pulse(1, c + window, 200);
      want(0, 2, c);
      pulse(3, c + 100, 120);
      pulse(4, c + 100 + window + 1, 60);
      pulse(6, c + 200);
      pulse(7, c + 200 + window);
      pulse(5, c + 200 + window, 210);
      want(5, 3, c + 200);
      pulse(2, c + 300);
      pulse(3, c + 300 + window / 2);
      pulse(4, c + 300 + window + 1);
      want(2, 2, c + 300);
    end
    for (int window = 1; window <= 7; window++) begin
      env.wait_count(frame_start(window) + 2000);
      set_cluster(1'b1, window);
    end
    finish(10);
  endtask

  // Five clusters closing within ten cycles, so the fifth finds all four
  // slots held, then with break bits four clusters closing in one cycle
  // and two more within ten cycles, and three closing in one cycle with
  // two slots free. Clusters well after them must form. The counters are
  // read a cycle before and from 32 cycles after the last edge of a cluster.
  task automatic test_slots_lead();
    longint c = frame_start(1) + 300;
    longint d = frame_start(2) + 300;
    longint e = frame_start(3) + 300;
    setup(ALL_CHANNELS, EDGES_LEAD);
    set_cluster(1'b1, 0);

    for (int k = 0; k < 4; k++) begin
      pulse(2 * k, c + 2 * k, 100 + 20 * k);
      pulse(2 * k + 1, c + 2 * k, 60 + 30 * k);
      want(2 * k, 2, c + 2 * k);
    end
    pulse(0, c + 8);
    pulse(1, c + 8);
    want(0, 2, c + 8, MUST_MISS);
    pulse(2, c + 11);
    pulse(3, c + 11);
    want(2, 2, c + 11, EITHER);
    pulse(4, c + 300);
    pulse(5, c + 300);
    want(4, 2, c + 300);

    for (int channel = 0; channel < NUM_CHANNELS; channel++) pulse(channel, d, 40 + 25 * channel);
    for (int k = 0; k < 4; k++) want(2 * k, 2, d);
    pulse(0, d + 3);
    pulse(1, d + 3);
    want(0, 2, d + 3, MUST_MISS);
    pulse(2, d + 5);
    pulse(3, d + 5);
    want(2, 2, d + 5, MUST_MISS);
    pulse(6, d + 300);
    pulse(7, d + 300);
    want(6, 2, d + 300);

    // Two slots held, then three clusters closing in one cycle: the two
    // with the lower first channels take them
    pulse(6, e - 5);
    pulse(7, e - 5);
    want(6, 2, e - 5);
    pulse(6, e - 3);
    pulse(7, e - 3);
    want(6, 2, e - 3);
    for (int channel = 0; channel < 6; channel++) pulse(channel, e, 60 + 30 * channel);
    want(0, 2, e);
    want(2, 2, e);
    want(4, 2, e, MUST_MISS);

    env.wait_count(c + 8 + 31 - 2);
    note_counters();
    env.wait_count(c + 300 + 32);
    note_counters();
    env.wait_count(frame_start(1) + 2500);
    env.write_reg(CLUSTER_BREAK_LO, 32'h0000_002A);
    env.wait_count(d + 5 + 32);
    note_counters();
    env.wait_count(e + 32);
    note_counters();
    finish(4);
  endtask

  // Four clusters whose last members are pulses of 300 cycles hold every
  // slot, so two clusters of short pulses in between are missed. A
  // cluster after the long pulses have ended forms again.
  task automatic test_slots_tot();
    longint c = frame_start(1) + 300;
    edge_mode = EDGES_TOT;
    env.write_reg(TOT_MAX, 32'd511);
    setup(ALL_CHANNELS, EDGES_TOT);
    set_cluster(1'b1, 1);

    long_pulse(0, c, 300);
    long_pulse(1, c, 3, 80);
    want(0, 2, c);
    long_pulse(2, c + 20, 3);
    long_pulse(3, c + 20, 300, 80);
    want(2, 2, c + 20);
    long_pulse(4, c + 40, 300);
    long_pulse(5, c + 40, 3, 80);
    want(4, 2, c + 40);
    long_pulse(6, c + 60, 3);
    long_pulse(7, c + 60, 300, 80);
    want(6, 2, c + 60);
    long_pulse(1, c + 100, 3);
    long_pulse(2, c + 100, 3, 200);
    want(1, 2, c + 100, MUST_MISS);
    long_pulse(5, c + 150, 3);
    long_pulse(6, c + 151, 3);
    want(5, 2, c + 150, MUST_MISS);
    long_pulse(0, c + 700, 3);
    long_pulse(1, c + 700, 3);
    want(0, 2, c + 700);
    finish(3);
  endtask

  // Clustering switched on at one boundary and off at the next, with edges
  // on both sides. An edge takes part by the setting of its snapshot s, so
  // two late-corrected edges of the cycle before the switch-on form a
  // cluster, and a late-corrected edge of the cycle before the switch-off
  // does not take part. In TOT mode a member's pulse outlasts the switch-off.
  task automatic test_enable_switch();
    longint on = frame_start(2);
    longint off = frame_start(3);
    setup(ALL_CHANNELS, edge_mode);
    env.warm_up(ALL_CHANNELS, frame_start(1) + 100);

    // Before and around the switch-on
    pulse(0, on - 1000);
    pulse(1, on - 1000);
    long_pulse(7, on - 40, 60);
    pulse(2, on - 5);
    pulse(3, on - 5);
    pulse(2, on - 1, 0);
    pulse(3, on - 1, 0);
    want(2, 2, on - 1);
    pulse(4, on - 1);
    pulse(5, on);
    pulse(0, on);
    pulse(1, on + 1);
    want(0, 2, on);
    pulse(6, on + 100);
    pulse(7, on + 100);
    want(6, 2, on + 100);

    // Around the switch-off
    long_pulse(0, off - 2, 50);
    long_pulse(1, off - 2, 3);
    want(0, 2, off - 2);
    pulse(2, off);
    pulse(4, off - 1);
    pulse(5, off);
    pulse(6, off - 1, 0);
    pulse(7, off - 1);
    pulse(3, off + 100);
    pulse(4, off + 100);

    env.wait_count(frame_start(1) + 2000);
    set_cluster(1'b1, 3);
    env.wait_count(frame_start(2) + 2000);
    set_cluster(1'b0, 3);
    finish(4);
  endtask

  // Triggerless to triggered at one boundary, a TRIG_LAT change at the next
  // and back to triggerless at the third, each with a cluster closed by the
  // boundary and a neighbour just after it. Windows are cut at the
  // boundaries, so the cluster before each lies in the event of a trigger
  // before it and the neighbour in that of a trigger after it.
  task automatic test_readout_switch();
    longint to_triggered = frame_start(2);
    longint latency_change = frame_start(3);
    longint to_triggerless = frame_start(4);
    cycle_list_t triggers;
    events_expected = 1'b1;
    env.stream.frame_gaps = 1'b1;
    env.sink.ready_percent = 90;
    env.write_reg(TRIG_LAT, 32'd200);
    env.write_reg(TRIG_WIN, 32'd400);
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 3);

    pulse(0, frame_start(1) + 500);
    pulse(1, frame_start(1) + 501);
    want(0, 2, frame_start(1) + 500);
    pulse(2, to_triggered - 2);
    pulse(3, to_triggered - 2);
    pulse(4, to_triggered);
    want(2, 2, to_triggered - 2);
    pulse(0, to_triggered + 500);
    pulse(1, to_triggered + 500);
    want(0, 2, to_triggered + 500);
    triggers.push_back(to_triggered + 50);
    triggers.push_back(to_triggered + 600);

    pulse(5, latency_change - 1);
    pulse(6, latency_change - 1);
    pulse(7, latency_change);
    want(5, 2, latency_change - 1);
    triggers.push_back(latency_change - 50);
    triggers.push_back(latency_change + 100);
    pulse(1, latency_change + 1000);
    pulse(2, latency_change + 1002);
    want(1, 2, latency_change + 1000);
    triggers.push_back(latency_change + 1100);

    pulse(0, to_triggerless - 1);
    pulse(1, to_triggerless - 1);
    pulse(2, to_triggerless);
    want(0, 2, to_triggerless - 1);
    triggers.push_back(to_triggerless - 20);
    pulse(3, to_triggerless + 500);
    pulse(4, to_triggerless + 500);
    want(3, 2, to_triggerless + 500);

    start_triggers(triggers);
    env.wait_count(frame_start(1) + 2000);
    set_readout(1'b1);
    env.wait_count(frame_start(2) + 2000);
    env.write_reg(TRIG_LAT, 32'd300);
    env.wait_count(frame_start(3) + 2000);
    set_readout(1'b0);
    finish(5);
  endtask

  // Triggers 150 cycles apart with windows of 400, so every cluster lies in
  // two or three events, and clusters across the first window's start and
  // the last window's end, of which only the earliest member decides
  task automatic test_overlap();
    int latency = 300;
    int width = 400;
    longint first_trigger = frame_start(1) + 1000;
    longint start = first_trigger - latency;
    longint stop = first_trigger + 5 * 150 - latency + width;
    cycle_list_t triggers;
    events_expected = 1'b1;
    frames_expected = 1'b0;
    env.sink.ready_percent = 80;
    env.write_reg(TRIG_LAT, 32'(latency));
    env.write_reg(TRIG_WIN, 32'(width));
    setup(ALL_CHANNELS, edge_mode, 1'b1);
    set_cluster(1'b1, 2);

    pulse(0, start - 1, 140);
    pulse(1, start, 200);
    want(0, 2, start - 1);
    for (int k = 0; k < 22; k++) begin
      int low = 2 * (k % 4);
      longint cycle = start + 20 + 50 * k;
      pulse(low, cycle, 60 + 7 * k);
      pulse(low + 1, cycle + k % 3, 230 - 5 * k);
      want(low, 2, cycle);
    end
    pulse(6, stop - 1, 100);
    pulse(7, stop, 100);
    want(6, 2, stop - 1);

    for (int k = 0; k < 6; k++) triggers.push_back(first_trigger + 150 * k);
    start_triggers(triggers);
    env.wait_count(stop + 200);
    finish(0);
  endtask

  // Showers of neighbouring channels with a random window and break bits,
  // changed at two boundaries, clustering off for one frame, and tready
  // toggling. With +TRIGGERED the readout is triggered, with windows that
  // overlap now and then.
  task automatic test_random();
    longint last = frame_start(6);
    real width_ps = edge_mode == EDGES_TOT ? 40000.0 : 6000.0;
    bit triggered = $test$plusargs("TRIGGERED");
    env.sink.ready_percent = 60;
    if (triggered) begin
      cycle_list_t triggers;
      longint cycle = frame_start(1) + 600;
      events_expected = 1'b1;
      frames_expected = 1'b0;
      env.write_reg(TRIG_LAT, 32'd300);
      env.write_reg(TRIG_WIN, 32'd500);
      while (cycle < last) begin
        triggers.push_back(cycle);
        cycle += longint'($urandom_range(1500, 200));
      end
      start_triggers(triggers);
    end
    setup(ALL_CHANNELS, edge_mode, triggered);
    set_cluster(1'b1, $urandom_range(7));
    set_breaks(64'($urandom_range(255) & $urandom_range(255)));
    void'(showers(frame_start(1) + 100, last - 100, 3.0, 8, 5, width_ps));
    env.wait_count(frame_start(2) + $urandom_range(3000, 500));
    set_cluster(1'b1, $urandom_range(7));
    set_breaks(64'($urandom_range(255) & $urandom_range(255)));
    env.wait_count(frame_start(3) + $urandom_range(3000, 500));
    set_cluster(1'b0, $urandom_range(7));
    env.wait_count(frame_start(4) + $urandom_range(3000, 500));
    set_cluster(1'b1, $urandom_range(7));
    env.wait_count(last + 600);
    finish(triggered ? 0 : 7);
  endtask

  // Reset in mid-traffic with clusters open and slots held, a read of
  // CLUSTER_COUNT in the first cycle after it, then a second reset with a
  // write of CLUSTER_CTRL in its first cycle, whose window then acts
  task automatic test_reset_mid();
    logic [31:0] value;
    logic slverr;
    longint c;
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 2);
    void'(showers(frame_start(1) + 100, frame_start(3), 4.0, 3, 4, 8000.0));
    env.wait_count(frame_start(2) + 1234);

    env.enter_reset();
    repeat (8) @(negedge env.clk);
    fork
      begin
        @(negedge env.clk);
        env.leave_reset();
      end
      env.bfm.read(CLUSTER_COUNT, value, slverr);
    join
    if (value !== 32'd0 || slverr !== 1'b0) begin
      env.fail($sformatf("first read after reset: CLUSTER_COUNT %08h PSLVERR %b", value, slverr));
    end
    @(negedge env.clk);
    env.sink_offset = longint'(env.sink.cycle) - env.count;
    expect_reg(CLUSTER_CTRL, 32'd0, "CLUSTER_CTRL after reset");
    expect_reg(CLUSTER_BREAK_LO, 32'd0, "CLUSTER_BREAK_LO after reset");
    expect_reg(CLUSTER_MISSED, 32'd0, "CLUSTER_MISSED after reset");
    setup(ALL_CHANNELS, edge_mode);
    set_cluster(1'b1, 1);
    void'(showers(frame_start(1) + 100, frame_start(3), 4.0, 2, 4, 8000.0));
    env.wait_count(frame_start(2) + 2222);

    env.enter_reset();
    repeat (8) @(negedge env.clk);
    fork
      begin
        @(negedge env.clk);
        env.leave_reset();
      end
      env.bfm.write(CLUSTER_CTRL, cluster_ctrl_value(1'b1, 5), slverr);
    join
    if (slverr !== 1'b0) env.fail("first write after reset: PSLVERR");
    env.model.apb_write(CLUSTER_CTRL, cluster_ctrl_value(1'b1, 5), 4'hF, env.count);
    @(negedge env.clk);
    env.sink_offset = longint'(env.sink.cycle) - env.count;
    expect_reg(CLUSTER_CTRL, cluster_ctrl_value(1'b1, 5), "CLUSTER_CTRL written in the first cycle");
    setup(ALL_CHANNELS, edge_mode);
    for (int epoch = first_epoch; epoch < env.model.epoch; epoch++) allow_loss_before(epoch, frame_start(64));

    c = frame_start(1) + 300;
    wanted_all = 1'b0;
    pulse(0, c);
    pulse(1, c + 5);
    pulse(3, c + 100);
    pulse(4, c + 106);
    want(0, 2, c);
    void'(showers(frame_start(1) + 500, frame_start(3), 2.0, 6, 4, 8000.0));
    finish(4);
  endtask

  // LOSSES
  // Narrow pulses, a leading and a trailing edge in each cycle. With
  // clustering on every leading record waits for its decision, which comes
  // 20 cycles after its snapshot, so eight cycles of them fill the FIFO
  // until the first decision.
  task automatic burst(int channel, longint first_cycle, int cycles);
    for (int k = 0; k < cycles; k++) pulse(channel, first_cycle + k, 200, 600.0);
  endtask

  function automatic void allow_loss(int channel, longint first, longint last);
    foreach (env.model.hits[i]) begin
      tw_exp_hit hit = env.model.hits[i];
      if (hit.epoch == env.model.epoch && hit.channel == channel && hit.cycle >= first &&
          hit.cycle <= last) begin
        hit.may_lose = 1'b1;
      end
    end
  endfunction

  // Cluster words of the epoch whose mask lacks a member
  function automatic int partial_words();
    int total = 0;
    if (env.model.clusters == null) return 0;
    foreach (env.model.clusters.clusters[c]) begin
      tw_cluster cluster = env.model.clusters.clusters[c];
      if (cluster.epoch == env.model.epoch && cluster.copies > 0 &&
          cluster.mask != (1 << cluster.size) - 1) begin
        total++;
      end
    end
    return total;
  endfunction

  // A member lost at a full FIFO: the first member of a cluster with a
  // window of 7, lost before the cluster closes, then a member of a cluster
  // with a window of 0, lost after it closed, and last a cluster whose
  // three members are all lost, which sends no word and is still counted.
  // Break bits keep the three bursts apart until the boundary that clears
  // them.
  task automatic test_lost_members();
    longint c = frame_start(1) + 300;
    longint d = frame_start(2) + 300;
    longint all_lost = frame_start(4);
    logic [31:0] value;
    edge_mode = EDGES_LEAD_TRAIL;
    lossless = 1'b0;
    setup(ALL_CHANNELS, EDGES_LEAD_TRAIL);
    set_cluster(1'b1, 7);

    // Channel 0 is a member of its own one-edge cluster from c to c + 7, so
    // its edge in c + 8 is the first that channel 1 can join. Its record
    // reaches the FIFO before the record of c can leave it.
    burst(0, c, 8);
    pulse(0, c + 8, 200, 600.0);
    pulse(1, c + 15, 120);
    want(0, 2, c + 8);
    pulse(4, c + 100);
    pulse(5, c + 103);
    want(4, 2, c + 100);

    burst(0, d, 8);
    pulse(0, d + 8, 200, 600.0);
    pulse(1, d + 8, 120);
    want(0, 2, d + 8);

    for (int channel = 0; channel < 3; channel++) burst(channel, all_lost - 8, 8);
    for (int channel = 0; channel < 3; channel++) pulse(channel, all_lost, 200, 600.0);
    want(0, 3, all_lost);
    pulse(5, all_lost + 300);
    pulse(6, all_lost + 300);
    want(5, 2, all_lost + 300);

    env.wait_count(frame_start(1) + 2500);
    set_cluster(1'b1, 0);
    env.wait_count(frame_start(2) + 2500);
    set_breaks(64'h3);
    env.wait_count(frame_start(3) + 2500);
    set_breaks(64'h0);
    env.wait_count(all_lost + 100);
    for (int channel = 0; channel < 3; channel++) allow_loss(channel, all_lost - 8, all_lost);
    allow_loss(0, c, c + 8);
    allow_loss(0, d, d + 8);
    env.wait_count(frame_start(5));
    env.read_reg(STAT_LOST, value);
    if (value == 0) env.fail("no hit of channel 0 lost at its full FIFO");
    partial_needed = 2;
    wordless_needed = 1;
    finish(6);
  endtask

  // A member lost at a full FIFO while its cluster holds a slot other than
  // 0. Channel 4 fills its FIFO as in lost_members, and its cluster with
  // channel 5 closes in the same cycle as one of channels 0 and 1, which
  // takes slot 0, so it gets slot 1. In the next frame channel 6 does the
  // same behind two such clusters and gets slot 2. Each word must lack the
  // lost member alone.
  task automatic test_lost_slot();
    longint c = frame_start(1) + 300;
    longint d = frame_start(2) + 300;
    logic [31:0] value;
    edge_mode = EDGES_LEAD_TRAIL;
    lossless = 1'b0;
    setup(ALL_CHANNELS, EDGES_LEAD_TRAIL);
    set_cluster(1'b1, 7);

    // Slot 1
    burst(4, c, 8);
    pulse(4, c + 8, 200, 600.0);
    pulse(5, c + 15, 120);
    want(4, 2, c + 8);
    want_mask(4, c + 8, 2'b10);
    pulse(0, c + 8, 100);
    pulse(1, c + 10, 160);
    want(0, 2, c + 8);
    want_mask(0, c + 8, 2'b11);

    // Slot 2
    burst(6, d, 8);
    pulse(6, d + 8, 200, 600.0);
    pulse(7, d + 15, 120);
    want(6, 2, d + 8);
    want_mask(6, d + 8, 2'b10);
    pulse(0, d + 8, 100);
    pulse(1, d + 9, 160);
    want(0, 2, d + 8);
    want_mask(0, d + 8, 2'b11);
    pulse(3, d + 8, 180);
    pulse(4, d + 12, 90);
    want(3, 2, d + 8);
    want_mask(3, d + 8, 2'b11);

    env.wait_count(d + 100);
    allow_loss(4, c, c + 8);
    allow_loss(6, d, d + 8);
    env.wait_count(frame_start(3));
    for (int channel = 4; channel <= 6; channel += 2) begin
      env.read_reg(STAT_LOST + 12'(4 * channel), value);
      if (value == 0) env.fail($sformatf("no hit of channel %0d lost at its full FIFO", channel));
    end
    partial_needed = 2;
    finish(4);
  endtask

  // The stream stalls for 16,000 cycles under showers that the group buffer
  // cannot hold that long, so frames close at their deadlines, records
  // find the buffer full, and cluster entries drained after their frame's
  // close are counted lost once for each member in their mask. Every hit
  // must be sent or counted against its own channel.
  task automatic test_stall_drain();
    longint stall_start = frame_start(2) + 500;
    int stall = 16000;
    lossless = 1'b0;
    env.board.expect_no_loss = 1'b0;
    setup(ALL_CHANNELS, EDGES_LEAD);
    set_cluster(1'b1, 2);
    void'(showers(frame_start(1) + 100, frame_start(7), 12.0, 3, 4, 3000.0));
    env.wait_count(stall_start);
    env.sink.stall(stall);
    if (env.model.clusters != null) env.model.clusters.add_unsure(stall_start, stall_start + stall + 2000);
    env.wait_count(frame_start(7) + 500);
    finish(9);
  endtask

  // Triggered readout at TRIG_LAT 5750 with showers whose hits over the
  // latency exceed what the group buffer holds, and a stall of 8,000
  // cycles, so records are dropped at the full buffer, members among them.
  // Every loss must be counted.
  task automatic test_overload();
    logic [31:0] value;
    int lost = 0;
    lossless = 1'b0;
    env.board.expect_no_loss = 1'b0;
    events_expected = 1'b1;
    frames_expected = 1'b0;
    env.write_reg(TRIG_LAT, 32'd5750);
    env.write_reg(TRIG_WIN, 32'd575);
    setup(ALL_CHANNELS, EDGES_LEAD, 1'b1);
    set_cluster(1'b1, 2);
    void'(showers(frame_start(1) + 50, frame_start(5), 30.0, 3, 4, 3000.0));
    begin
      cycle_list_t triggers;
      longint cycle = frame_start(2) + 1700;
      while (cycle < frame_start(6)) begin
        triggers.push_back(cycle);
        cycle += longint'($urandom_range(2500, 300));
      end
      start_triggers(triggers);
    end
    env.wait_count(frame_start(1) + 100);
    if (env.model.clusters != null) env.model.clusters.add_unsure(frame_start(1), frame_start(8));
    env.wait_count(frame_start(3) + 500);
    env.sink.stall(8000);
    env.wait_count(frame_start(6) + 7000);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      env.read_reg(STAT_LOST + 12'(4 * channel), value);
      lost += int'(value);
    end
    if (lost == 0) env.fail("no hit lost at the full buffer");
    finish(0);
  endtask

  task automatic run_test(string name);
    case (name)
      "neighbours": test_neighbours();
      "break": test_break();
      "boundaries": test_boundaries();
      "merge": test_merge();
      "second_edge": test_second_edge();
      "windows": test_windows();
      "slots_lead": test_slots_lead();
      "slots_tot": test_slots_tot();
      "enable_switch": test_enable_switch();
      "readout_switch": test_readout_switch();
      "overlap": test_overlap();
      "random": test_random();
      "reset_mid": test_reset_mid();
      "lost_members": test_lost_members();
      "lost_slot": test_lost_slot();
      "stall_drain": test_stall_drain();
      "overload": test_overload();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    active = bench_selected(BENCH, DEFAULT_BENCH);
    if (active) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "neighbours";
      if (!$value$plusargs("EDGES=%d", edge_mode)) edge_mode = EDGES_LEAD;
      env.max_cycles = 200000;
      env.build();
      env.stream.cluster_words = 1'b1;
      env.board.expect_no_loss = 1'b1;
      env.reset_block(5);
      first_epoch = env.model.epoch;
      run_test(test_name);
    end
  end

endmodule
