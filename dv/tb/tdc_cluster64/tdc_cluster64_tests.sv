module tdc_cluster64_tests #(
    parameter int NUM_CHANNELS = 64,
    parameter string BENCH = "cluster64",
    parameter string DEFAULT_BENCH = "cluster64"
);

  import tw_env_pkg::*;
  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam logic [63:0] ALL_CHANNELS = (NUM_CHANNELS == 64) ? '1 : (64'd1 << NUM_CHANNELS) - 1;
  localparam int GROUP_SIZE = 8;
  localparam int D_CLUSTER = 20;
  localparam int TRAILER_LIMIT = 64 + D_CLUSTER;
  localparam int SUM_MAX = 1023;

  // Clustered traffic: break bits inside groups, and the unused bits of
  // channels 15 and 39, which end their groups
  localparam int BREAK_BITS[10] = '{3, 12, 15, 21, 29, 34, 39, 46, 52, 60};
  localparam int TRAFFIC_WINDOW = 2;
  localparam real TRAFFIC_SPREAD = 3.0;  // cycles over which one shower's edges fall
  localparam int MIN_HITS = 5000;  // hit words and members received
  localparam int MIN_CLUSTER_WORDS = 1000;

  // Placed clusters at the group boundaries
  localparam int BOUNDARY_WINDOW = 2;
  localparam int MIN_TOT_SUMS = 150;

  string test_name;
  int first_epoch;
  int edge_mode;  // +EDGES

  // PLACED CLUSTERS AND SINGLE HITS
  typedef struct {
    int first;
    int size;
    longint e0;
  } wanted_t;
  typedef struct {
    int channel;
    longint cycle;
  } single_t;
  wanted_t wanted[$];
  single_t singles[$];
  longint placed_until;  // before this cycle the model may form no cluster beyond those placed

  function automatic void want(int first, int size, longint e0);
    wanted_t item;
    item.first = first;
    item.size = size;
    item.e0 = e0;
    wanted.push_back(item);
  endfunction

  function automatic void want_single(int channel, longint cycle);
    single_t item;
    item.channel = channel;
    item.cycle = cycle;
    singles.push_back(item);
  endfunction

  // SETUP
  task automatic setup(int edges);
    env.configure(ALL_CHANNELS, edges, 1'b0);
  endtask

  task automatic set_cluster(bit enable, int window);
    env.write_reg(CLUSTER_CTRL, cluster_ctrl_value(enable, window));
  endtask

  task automatic set_breaks(logic [63:0] breaks);
    env.write_reg(CLUSTER_BREAK_LO, breaks[31:0]);
    env.write_reg(CLUSTER_BREAK_HI, breaks[63:32]);
  endtask

  // STIMULUS
  // Lower codes lie later in the cycle
  task automatic pulse(int channel, longint cycle, int code = 150, real width_ps = 2600.0);
    if (!env.gen.pulse_at_code(channel, cycle, code, width_ps)) begin
      $fatal(1, "stimulus: pulse of channel %0d in cycle %0d refused", channel, cycle);
    end
  endtask

  // In TOT mode every channel gets its own width, 4 to 10 cycles, so that
  // the sums of neighbours differ
  task automatic mark(int channel, longint cycle, int code = 150);
    if (edge_mode == EDGES_TOT) begin
      pulse(channel, cycle, code, real'(4 + channel % 7) * PERIOD_PS + 300.0);
    end else begin
      pulse(channel, cycle, code);
    end
  endtask

  // Showers at Poisson times. Each fires a run of 1 to max_size
  // neighbouring channels, every edge within spread cycles of the shower's
  // time. The run's first channel is drawn from -(size - 1) to the last
  // channel and the run is clipped to the channels there are, so every
  // channel gets the same mean rate, rate_mhz. The line refuses a pulse
  // that overlaps the channel's previous one (about 3% at 4 MHz), so the
  // mean gap between showers is scaled by the share of pulses placed so
  // far to keep the rate delivered at rate_mhz. The signature sums channel
  // and cycle over the pulses placed, so two runs can show that they drove
  // the same traffic.
  function automatic int showers(longint first_cycle, longint last_cycle, real rate_mhz,
                                 real spread, int max_size, real min_width_ps,
                                 real max_width_ps, output longint signature);
    real now = real'(first_cycle) * PERIOD_PS;
    real stop = real'(last_cycle) * PERIOD_PS;
    real share = 0.0;
    real mean_ps;
    int placed = 0;
    int tried = 0;
    for (int size = 1; size <= max_size; size++) begin
      share += real'(size) / real'(NUM_CHANNELS + size - 1);
    end
    share /= real'(max_size);
    mean_ps = 1.0e6 * share / rate_mhz;
    signature = 0;
    forever begin
      real uniform = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
      int size = $urandom_range(max_size, 1);
      int first = int'($urandom_range(NUM_CHANNELS + size - 2)) - (size - 1);
      now += -mean_ps * $ln(uniform) * real'(placed + 1) / real'(tried + 1);
      if (now >= stop) break;
      for (int i = 0; i < size; i++) begin
        int channel = first + i;
        real rise = env.gen.guard(now + spread * PERIOD_PS * real'($urandom_range(9999)) / 10000.0);
        real width = min_width_ps +
            (max_width_ps - min_width_ps) * real'($urandom_range(9999)) / 10000.0;
        real fall = env.gen.guard(rise + width);
        if (channel < 0 || channel >= NUM_CHANNELS || fall >= stop) continue;
        tried++;
        if (env.gen.pulse(channel, rise, fall)) begin
          placed++;
          signature += longint'(channel + 1) * longint'($floor(rise / PERIOD_PS));
        end
      end
    end
    return placed;
  endfunction

  // COUNTERS
  // A read during the run is checked once the stream has decided every
  // cluster. Its first access cycle is two cycles after it is issued.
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
      env.board.cluster_read_range(env.model.epoch, 0, item.access, formed_least, formed_most,
                                   missed_least, missed_most);
      if (item.formed < formed_least || item.formed > formed_most) begin
        env.fail($sformatf("CLUSTER_COUNT read in cycle %0d is %0d, expected %0d to %0d",
                           item.access, item.formed, formed_least, formed_most));
      end
      if (item.missed < missed_least || item.missed > missed_most) begin
        env.fail($sformatf("CLUSTER_MISSED read in cycle %0d is %0d, expected %0d to %0d",
                           item.access, item.missed, missed_least, missed_most));
      end
    end
  endfunction

  // CLUSTER_COUNT lies between the clusters surely and possibly formed, and
  // with CLUSTER_MISSED adds up to every cluster closed
  task automatic check_cluster_counters(output int formed_read, output int missed_read);
    logic [31:0] formed;
    logic [31:0] missed;
    int least;
    int most;
    int total;
    env.board.cluster_count_range(env.model.epoch, 0, least, most, total);
    env.read_reg(CLUSTER_COUNT, formed);
    env.read_reg(CLUSTER_MISSED, missed);
    if (int'(formed) < least || int'(formed) > most) begin
      env.fail($sformatf("CLUSTER_COUNT reads %0d, expected %0d to %0d", formed, least, most));
    end
    if (int'(formed) + int'(missed) != total) begin
      env.fail($sformatf("CLUSTER_COUNT %0d and CLUSTER_MISSED %0d, %0d clusters closed", formed,
                         missed, total));
    end
    formed_read = int'(formed);
    missed_read = int'(missed);
  endtask

  // PLACED CLUSTERS
  // Each placed cluster must be one of the model's, and its word must have
  // been received. Before placed_until the model may form no other cluster.
  // A single hit must have left as a hit word.
  function automatic void check_placed();
    bit used[int];
    tw_cluster found_list[$];
    if (wanted.size() > 0 && env.model.clusters == null) begin
      env.fail("stimulus check: the model took no edge for clustering");
      return;
    end
    foreach (wanted[w]) begin
      tw_cluster found = null;
      foreach (env.model.clusters.clusters[c]) begin
        tw_cluster cluster = env.model.clusters.clusters[c];
        if (cluster.epoch != env.model.epoch || used.exists(c)) continue;
        if (cluster.first == wanted[w].first && cluster.size == wanted[w].size &&
            cluster.e0 == wanted[w].e0) begin
          found = cluster;
          used[c] = 1'b1;
          break;
        end
      end
      if (found == null) begin
        env.fail($sformatf("stimulus check: no cluster from ch %0d of size %0d with e0 %0d",
                           wanted[w].first, wanted[w].size, wanted[w].e0));
        continue;
      end
      if (found.outcome != tw_cluster::FORMED || found.copies != 1) begin
        env.fail($sformatf("no cluster word received for %s", found.describe()));
        continue;
      end
      $display("RESULT placed first=%0d size=%0d e0=%0d word: %s", wanted[w].first, wanted[w].size,
               wanted[w].e0, env.board.describe_cluster_word(found.word));
    end
    if (env.model.clusters != null) begin
      foreach (env.model.clusters.clusters[c]) begin
        tw_cluster cluster = env.model.clusters.clusters[c];
        if (cluster.epoch != env.model.epoch || used.exists(c)) continue;
        if (cluster.e0 >= placed_until) continue;
        env.fail($sformatf("stimulus check: model formed %s, not placed", cluster.describe()));
      end
    end
    foreach (singles[s]) begin
      tw_exp_hit hit = null;
      foreach (env.model.hits[i]) begin
        tw_exp_hit candidate = env.model.hits[i];
        if (candidate.epoch == env.model.epoch && candidate.channel == singles[s].channel &&
            candidate.cycle == singles[s].cycle && candidate.edge_type != 1) begin
          hit = candidate;
        end
      end
      if (hit == null) begin
        env.fail($sformatf("stimulus check: no hit of ch %0d in cycle %0d", singles[s].channel,
                           singles[s].cycle));
      end else if (hit.cluster >= 0) begin
        env.fail($sformatf("stimulus check: the model put %s into a cluster", hit.describe()));
      end else if (!hit.sent_as_hit) begin
        env.fail($sformatf("single hit not received as a hit word: %s", hit.describe()));
      end
    end
  endfunction

  // WORDS SENT
  // Frames 0 to last_frame of the current epoch, headers and trailers included
  function automatic void count_words(longint last_frame, output int words, output int hit_words,
                                      output int cluster_words, output int members);
    words = 0;
    hit_words = 0;
    cluster_words = 0;
    members = 0;
    foreach (env.stream.frames[f]) begin
      tw_frame frame = env.stream.frames[f];
      if (frame.epoch != env.stream.epoch || frame.is_event) continue;
      if (longint'(frame.number) > last_frame) continue;
      words += 2 + frame.hits.size() + frame.clusters.size();
      hit_words += frame.hits.size();
      cluster_words += frame.clusters.size();
      foreach (frame.clusters[w]) members += $countones(frame.clusters[w][22:15]);
    end
  endfunction

  // FINAL CHECKS
  // Every word against the model, the slot verdicts, the cluster counters,
  // and every loss in STAT_LOST and the trailers. Returns the sum of
  // STAT_LOST.
  task automatic check_all(longint last_frame, output int stat_sum, output int formed_read,
                           output int missed_read);
    int trailer_sum = 0;
    env.wait_frame_received(last_frame);
    repeat (64) @(negedge env.clk);
    env.stream.poll();
    env.board.check(first_epoch, env.model.epoch);
    env.board.check_clusters(first_epoch, env.model.epoch);
    check_placed();
    check_cluster_counters(formed_read, missed_read);
    check_counter_reads();
    env.check_counters(stat_sum);
    foreach (env.stream.frames[i]) begin
      tw_frame frame = env.stream.frames[i];
      if (frame.epoch == env.stream.epoch) trailer_sum += frame.lost_count;
    end
    if (trailer_sum != stat_sum) begin
      env.fail($sformatf("trailers count %0d lost hits, STAT_LOST %0d", trailer_sum, stat_sum));
    end
  endtask

  // TESTS
  // Clustered Poisson traffic on every channel, LEAD mode, stream ready 90%
  // of cycles. +CLUSTER=0 runs the same traffic, the same register writes
  // and the same seed with clustering off, so the two runs' word counts
  // show what clustering saves.
  task automatic test_cluster64();
    int enable = 1;
    real rate_mhz = 4.0;
    int frames = 6;
    logic [63:0] breaks = '0;
    longint signature;
    longint last_frame;
    int placed;
    real rate_seen;
    int stat_sum;
    int formed_read;
    int missed_read;
    int words;
    int hit_words;
    int cluster_words;
    int members;
    int checked;
    string state;

    void'($value$plusargs("CLUSTER=%d", enable));
    void'($value$plusargs("RATE=%f", rate_mhz));
    void'($value$plusargs("FRAMES=%d", frames));
    foreach (BREAK_BITS[i]) breaks[BREAK_BITS[i]] = 1'b1;
    env.board.max_reports = 10;
    env.sink.ready_percent = 90;
    setup(EDGES_LEAD);
    set_cluster(enable != 0, TRAFFIC_WINDOW);
    set_breaks(breaks);
    placed = showers(frame_start(1), frame_start(frames + 1), rate_mhz, TRAFFIC_SPREAD, 4, 2000.0,
                     8000.0, signature);
    rate_seen = real'(placed) / real'(NUM_CHANNELS) /
        (real'(frames) * real'(FRAME) * PERIOD_PS * 1.0e-6);
    $display("RESULT stimulus pulses=%0d rate=%0.2fMHz signature=%0d", placed, rate_seen,
             signature);

    env.wait_count(frame_start(3) + 1000);
    note_counters();
    env.wait_count(frame_start(5) + 1000);
    note_counters();

    last_frame = longint'(frames + 3);
    check_all(last_frame, stat_sum, formed_read, missed_read);
    count_words(last_frame, words, hit_words, cluster_words, members);
    checked = env.board.matched + members;
    if (enable != 0) state = "on";
    else state = "off";
    $display(
        "RESULT test=cluster64 clustering=%s frames=%0d words=%0d hit_words=%0d cluster_words=%0d members=%0d saved=%0d hits=%0d checked=%0d lost=%0d trailer_lost=%0d stat_lost=%0d formed=%0d missed=%0d cluster_count=%0d cluster_missed=%0d either=%0d",
        state, last_frame + 1, words, hit_words, cluster_words, members, members - cluster_words,
        checked + env.board.missing, checked, env.board.missing, env.board.trailer_lost, stat_sum,
        env.board.clusters_formed, env.board.clusters_missed, formed_read, missed_read,
        env.board.clusters_either);

    if (checked < MIN_HITS) begin
      env.fail($sformatf("%0d hits checked, fewer than %0d", checked, MIN_HITS));
    end
    if (enable != 0 && cluster_words < MIN_CLUSTER_WORDS) begin
      env.fail($sformatf("%0d cluster words, fewer than %0d", cluster_words, MIN_CLUSTER_WORDS));
    end
    if (enable == 0 && cluster_words != 0) begin
      env.fail($sformatf("%0d cluster words with clustering off", cluster_words));
    end
    env.conclude(test_name);
  endtask

  // One set of clusters at the group boundaries. Channels c and c + 1 of
  // different groups are never neighbours, whatever CLUSTER_BREAK holds,
  // so every run of channels over a boundary is cut there. With break14 the
  // bit between channels 14 and 15 is set as well.
  task automatic boundary_cases(longint c, bit break14);
    // Two pairs over the boundary of groups 0 and 1 in one cycle
    for (int i = 0; i < 4; i++) mark(6 + i, c, 100 + 30 * i);
    want(6, 2, c);
    want(8, 2, c);

    // Channels 7 and 8 alone stay single hits
    c += 200;
    mark(7, c, 200);
    mark(8, c, 80);
    want_single(7, c);
    want_single(8, c);

    // Groups 1 and 2, edges over three cycles
    c += 200;
    mark(15, c, 120);
    mark(16, c, 220);
    mark(14, c + 1, 60);
    mark(17, c + 2, 180);
    if (break14) begin
      want_single(14, c + 1);
      want_single(15, c);
    end else begin
      want(14, 2, c);
    end
    want(16, 2, c);

    // Two whole groups and a channel on either side, one cycle
    c += 200;
    for (int channel = 0; channel < 17; channel++) mark(channel, c, 40 + 11 * channel);
    want(0, 8, c);
    if (break14) begin
      want(8, 7, c);
      want_single(15, c);
    end else begin
      want(8, 8, c);
    end
    want_single(16, c);

    // The earlier edge on the far side of the boundary
    c += 200;
    mark(7, c, 150);
    mark(8, c + 1, 150);
    mark(6, c + 2, 250);
    mark(9, c + 2, 30);
    want(6, 2, c);
    want(8, 2, c + 1);

    // Every other group boundary, 31 and 32 among them
    c += 200;
    for (int boundary = 2 * GROUP_SIZE; boundary < NUM_CHANNELS; boundary += GROUP_SIZE) begin
      for (int i = -2; i < 2; i++) mark(boundary + i, c, 90 + 40 * (i + 2));
      if (break14 && boundary == 16) begin
        want_single(14, c);
        want_single(15, c);
      end else begin
        want(boundary - 2, 2, c);
      end
      want(boundary, 2, c);
      c += 100;
    end

    // The last and the first channel are no neighbours
    mark(63, c, 200);
    mark(0, c, 100);
    mark(62, c + 1, 150);
    want(62, 2, c);
    want_single(0, c);
  endtask

  // Placed clusters at the group boundaries in frame 1, again in frame 2
  // with every unused break bit set and the bit between channels 14 and
  // 15, then in frame 3 two clusters over the boundary of groups 0 and 1
  // whose TOT width sums saturate and do not. +RATE adds clustered traffic
  // from frame 4 on. The stream is always ready, so in LEAD mode every
  // trailer must leave within 64 + D_CLUSTER cycles of its frame's end.
  task automatic test_group_boundary();
    real rate_mhz = 0.0;
    logic [63:0] breaks = '0;
    longint c = frame_start(3) + 300;
    longint last_frame = 5;
    longint signature;
    int placed = 0;
    int stat_sum;
    int formed_read;
    int missed_read;
    int words;
    int hit_words;
    int cluster_words;
    int members;
    int sums = 0;
    int saturated = 0;

    void'($value$plusargs("RATE=%f", rate_mhz));
    env.board.expect_no_loss = 1'b1;
    env.sink.ready_percent = 100;
    if (edge_mode == EDGES_TOT) env.write_reg(TOT_MAX, 32'd511);
    setup(edge_mode);
    set_cluster(1'b1, BOUNDARY_WINDOW);
    boundary_cases(frame_start(1) + 300, 1'b0);
    boundary_cases(frame_start(2) + 300, 1'b1);

    // 400 cycles on each of three members sum past the field's limit
    pulse(5, c, 150, 400.0 * PERIOD_PS + 300.0);
    pulse(6, c, 90, 400.0 * PERIOD_PS + 300.0);
    pulse(7, c + 1, 200, 400.0 * PERIOD_PS + 300.0);
    pulse(8, c, 120, 300.0 * PERIOD_PS + 300.0);
    pulse(9, c + 1, 60, 300.0 * PERIOD_PS + 300.0);
    want(5, 3, c);
    want(8, 2, c);
    placed_until = frame_start(4);

    if (rate_mhz > 0.0) begin
      placed = showers(frame_start(4) + 100, frame_start(7) - 100, rate_mhz, 2.0, 4, 5000.0,
                       60000.0, signature);
      last_frame = 8;
    end

    env.wait_count(frame_start(1) + 3000);
    for (int channel = GROUP_SIZE - 1; channel < 64; channel += GROUP_SIZE) breaks[channel] = 1'b1;
    breaks[14] = 1'b1;
    set_breaks(breaks);

    check_all(last_frame, stat_sum, formed_read, missed_read);
    if (edge_mode != EDGES_TOT) env.check_trailer_times(1, TRAILER_LIMIT);
    count_words(last_frame, words, hit_words, cluster_words, members);
    if (env.model.clusters != null) begin
      foreach (env.model.clusters.clusters[i]) begin
        tw_cluster cluster = env.model.clusters.clusters[i];
        if (cluster.epoch != env.model.epoch || cluster.copies == 0) continue;
        if (cluster.word[9:0] != 0) sums++;
        if (cluster.word[9:0] == 10'(SUM_MAX)) saturated++;
      end
    end
    $display(
        "RESULT test=group_boundary edges=%0d showers_pulses=%0d words=%0d hit_words=%0d cluster_words=%0d members=%0d placed=%0d singles=%0d formed=%0d missed=%0d either=%0d width_sums=%0d saturated=%0d stat_lost=%0d trailer_worst=%0d",
        edge_mode, placed, words, hit_words, cluster_words, members, wanted.size(), singles.size(),
        env.board.clusters_formed, env.board.clusters_missed, env.board.clusters_either, sums,
        saturated, stat_sum, env.trailer_worst);

    if (env.board.missing != 0) env.fail($sformatf("%0d hits lost", env.board.missing));
    if (cluster_words < wanted.size()) env.fail($sformatf("%0d cluster words", cluster_words));
    if (edge_mode == EDGES_TOT) begin
      if (saturated == 0) env.fail("no width sum saturated");
      if (rate_mhz > 0.0 && sums < MIN_TOT_SUMS) begin
        env.fail($sformatf("%0d width sums above 0, fewer than %0d", sums, MIN_TOT_SUMS));
      end
    end else if (sums != 0) begin
      env.fail($sformatf("%0d width sums above 0 outside TOT mode", sums));
    end
    env.conclude(test_name);
  endtask

  initial begin
    if (bench_selected(BENCH, DEFAULT_BENCH)) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "cluster64";
      if (!$value$plusargs("EDGES=%d", edge_mode)) edge_mode = EDGES_LEAD;
      env.max_cycles = 200000;
      env.build();
      env.stream.cluster_words = 1'b1;
      env.reset_block(5);
      first_epoch = env.model.epoch;
      case (test_name)
        "cluster64": test_cluster64();
        "group_boundary": test_group_boundary();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    end
  end

endmodule
