// Code-density engine against a table store model and a reference table builder.
module tb_cd_engine #(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_TAPS = 384
);
  import tw_pkg::*;

  localparam int NUM_GROUPS = (NUM_CHANNELS < GROUP_CHANNELS) ? 1 : NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_WORDS = NUM_TAPS / TABLE_LANES;
  localparam int TIMEOUT_UNIT = 4096;
  localparam int REACT_CYCLES = 4;  // latency allowed for a reaction to an input
  localparam int TIMEOUT_SLACK = 1;  // either side of the timeout cycle
  localparam int BUILD_CYCLES = NUM_TAPS + 11;  // BUILD with the spare free throughout
  localparam int CLEAR_SLACK = 16;  // cycles a clearing pass may take beyond NUM_TAPS
  localparam int BUILD_SLACK = 64;  // ready cycles a build may take beyond NUM_TAPS
  localparam int HISTORY = REACT_CYCLES + 1;

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_CLEAR = 2'd1;
  localparam logic [1:0] STATE_COLLECT = 2'd2;
  localparam logic [1:0] STATE_BUILD = 2'd3;

  typedef enum int {
    DIST_UNIFORM,
    DIST_SKEW,
    DIST_FEW,
    DIST_SINGLE,
    DIST_ENDS,
    DIST_MIX
  } dist_e;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  cal_mode_e cal_mode;
  logic [HITS_LOG2_W-1:0] hits_log2;
  logic [15:0] cal_timeout;
  logic [NUM_CHANNELS-1:0] ch_en;
  res_e res;
  logic [NUM_GROUPS-1:0] snoop_valid;
  logic [NUM_GROUPS-1:0][CHAN_W-1:0] snoop_channel;
  logic [NUM_GROUPS-1:0][CODE_W-1:0] snoop_code;
  res_e [NUM_GROUPS-1:0] snoop_res;
  logic wr_en;
  logic [TABLE_ADDR_W-1:0] wr_addr;
  logic [TABLE_DATA_W-1:0] wr_data;
  logic swap;
  logic [CHAN_W-1:0] swap_channel;
  logic spare_ready;
  logic invalidate;
  logic [CHAN_W-1:0] channel;
  logic [1:0] state;
  logic abandon;
  logic table_swap;

  tw_cd_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_TAPS    (NUM_TAPS)
  ) u_engine (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_mode    (1'b0),
      .i_cal_mode     (cal_mode),
      .i_hits_log2    (hits_log2),
      .i_cal_timeout  (cal_timeout),
      .i_ch_en        (ch_en),
      .i_res          (res),
      .i_snoop_valid  (snoop_valid),
      .i_snoop_channel(snoop_channel),
      .i_snoop_code   (snoop_code),
      .i_snoop_res    (snoop_res),
      .o_wr_en        (wr_en),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .o_swap         (swap),
      .o_swap_channel (swap_channel),
      .i_spare_ready  (spare_ready),
      .o_invalidate   (invalidate),
      .o_channel      (channel),
      .o_state        (state),
      .o_abandon      (abandon),
      .o_table_swap   (table_swap)
  );

  // RUN KNOBS
  string scenario = "random";
  int n_first = HITS_LOG2_MIN;
  int n_last = HITS_LOG2_MIN;
  int timeout_units = 0;
  int rate_pct = 80;
  int noise_pct = 30;
  int alias_pct = 0;
  int burst_pct = 3;
  int burst_max = 16;
  string dist_name = "mix";
  dist_e code_dist = DIST_MIX;
  bit half = 0;
  logic [63:0] enable_mask = '1;
  logic [63:0] silent_mask = '0;
  int guard_cycles = 7;
  int guard_max = 0;
  int spare_drop_pct = 0;
  int run_cycles = 200000;
  int en_every = 0;
  int mode_every = 0;
  int res_every = 0;
  int n_every = 0;
  int reset_every = 0;
  int repeats = 1;
  int min_tables = 1;
  int min_abandons = 0;
  int min_equal_pairs = 0;
  int min_build_waits = 0;
  int stale_pct = 0;  // target codes tagged with the other resolution
  int min_stale = 0;
  longint min_largest_bin = 0;  // a full bin needs HIST_W bits at N 26
  longint max_cycles = 4000000;

  initial begin
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("n_first=%d", n_first));
    n_last = n_first;
    void'($value$plusargs("n_last=%d", n_last));
    void'($value$plusargs("timeout=%d", timeout_units));
    void'($value$plusargs("rate=%d", rate_pct));
    void'($value$plusargs("noise=%d", noise_pct));
    void'($value$plusargs("alias=%d", alias_pct));
    void'($value$plusargs("burst=%d", burst_pct));
    void'($value$plusargs("burst_max=%d", burst_max));
    void'($value$plusargs("dist=%s", dist_name));
    half = $test$plusargs("half");
    void'($value$plusargs("enable=%h", enable_mask));
    void'($value$plusargs("silent=%h", silent_mask));
    void'($value$plusargs("guard=%d", guard_cycles));
    void'($value$plusargs("guard_max=%d", guard_max));
    void'($value$plusargs("spare_drop=%d", spare_drop_pct));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("en_every=%d", en_every));
    void'($value$plusargs("mode_every=%d", mode_every));
    void'($value$plusargs("res_every=%d", res_every));
    void'($value$plusargs("n_every=%d", n_every));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("repeats=%d", repeats));
    void'($value$plusargs("min_tables=%d", min_tables));
    void'($value$plusargs("min_abandons=%d", min_abandons));
    void'($value$plusargs("min_equal_pairs=%d", min_equal_pairs));
    void'($value$plusargs("min_build_waits=%d", min_build_waits));
    void'($value$plusargs("stale=%d", stale_pct));
    void'($value$plusargs("min_stale=%d", min_stale));
    void'($value$plusargs("min_largest_bin=%d", min_largest_bin));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    case (dist_name)
      "uniform": code_dist = DIST_UNIFORM;
      "skew": code_dist = DIST_SKEW;
      "few": code_dist = DIST_FEW;
      "single": code_dist = DIST_SINGLE;
      "ends": code_dist = DIST_ENDS;
      default: code_dist = DIST_MIX;
    endcase
  end

  // TEST STATE
  int errors = 0;
  bit traffic_on = 0;
  bit spare_hold = 0;
  logic [NUM_CHANNELS-1:0] silent;

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int group_of(int c);
    return (NUM_GROUPS > 1) ? c / GROUP_CHANNELS : 0;
  endfunction

  function automatic int next_enabled(int previous, logic [NUM_CHANNELS-1:0] enables);
    int c;
    for (int step = 1; step <= NUM_CHANNELS; step++) begin
      c = (previous + step) % NUM_CHANNELS;
      if (previous < 0) c = step - 1;
      if (enables[c]) return c;
    end
    return -1;
  endfunction

  // REFERENCE MODEL STATE
  // An episode is one channel's collection and build, from the cycle the
  // state shows COLLECT until its swap or abandon.
  bit active = 0;
  bit building = 0;
  int ep_channel;
  int ep_n;
  longint ep_target;
  longint ep_count;
  longint ep_build_start;
  longint ep_build_waits;
  longint ep_last_write;
  bit ep_held_after_write;  // the spare was taken between the last write and the swap
  bit timeout_reported;
  longint timeout_changed = -100;
  logic [15:0] timeout_prev;
  logic [HITS_LOG2_W-1:0] hits_prev;
  longint collect_due = 0;
  longint ep_collect_cycles;
  longint ep_full_cycle;
  longint ep_build_ready;
  longint ep_leave;
  int ep_words;
  dist_e ep_dist;
  dist_e next_dist = DIST_UNIFORM;
  int few_codes[3];
  int burst_left = 0;
  int unsigned hist[NUM_TAPS];
  int expected_f[NUM_TAPS];
  logic [F_W-1:0] spare_image[NUM_TAPS];

  int prev_channel = -1;
  bit hist_clean = 0;
  int state_prev = -1;
  longint clear_start = 0;
  longint clear_due = 0;
  bit clear_reported = 0;
  longint en_due = 0;
  longint config_due = 0;
  longint last_cause = -100;
  int idle_wait = 0;
  int invalidates_due = 0;
  longint invalidate_deadline = 0;
  longint since_reset = 0;
  int reset_cycles = 0;
  res_e res_prev;
  logic [NUM_CHANNELS-1:0] en_history[HISTORY];
  cal_mode_e mode_history[HISTORY];

  // COUNTS
  int unsigned swaps_seen = 0;
  event swap_seen;
  event abandon_seen;
  int unsigned abandons_seen = 0;
  int unsigned abandons_timeout = 0;
  int unsigned abandons_disable = 0;
  int unsigned abandons_config = 0;
  int unsigned abandons_in_build = 0;
  int unsigned invalidates_seen = 0;
  int unsigned invalidates_after_reset = 0;
  int unsigned writes_seen = 0;
  int unsigned builds_seen = 0;
  int unsigned codes_counted = 0;
  int unsigned codes_refused = 0;
  int unsigned codes_stale = 0;
  int unsigned clamped_low = 0;
  int unsigned clamped_high = 0;
  int unsigned resets_done = 0;
  int unsigned write_stalls = 0;
  int unsigned bursts_driven = 0;
  int unsigned equal_pairs = 0;
  int unsigned build_waits = 0;
  longint largest_bin = 0;
  longint last_code_cycle = -1;
  int last_code = -1;
  int unsigned n_built[HITS_LOG2_MAX+1];

  // REFERENCE TABLE
  function automatic void compute_expected(int n);
    longint below;
    longint value;
    below = 0;
    for (int k = 0; k < NUM_TAPS; k++) begin
      value = (2 * below + longint'(hist[k]) + (longint'(1) << (n - 12))) >> (n - 11);
      if (value < F_MIN) begin
        value = F_MIN;
        clamped_low++;
      end
      if (value > F_MAX) begin
        value = F_MAX;
        clamped_high++;
      end
      expected_f[k] = int'(value);
      below += longint'(hist[k]);
    end
  endfunction

  function automatic longint codes_below(int code);
    longint below;
    below = 0;
    for (int k = 0; k < code; k++) below += longint'(hist[k]);
    return below;
  endfunction

  function automatic string episode_text();
    return $sformatf(
        "channel %0d, N %0d, %0d of %0d codes, %0d cycles in COLLECT",
        ep_channel,
        ep_n,
        ep_count,
        ep_target,
        ep_collect_cycles
    );
  endfunction

  function automatic string inputs_text();
    return $sformatf(
        "mode %0d res %0d hits_log2 %0d timeout %0d ch_en[%0d] %b spare_ready %b",
        cal_mode,
        res,
        hits_log2,
        cal_timeout,
        int'(channel),
        ch_en[int'(channel)%NUM_CHANNELS],
        spare_ready
    );
  endfunction

  // The next collection's codes are drawn from here on, so that it counts
  // none of an earlier distribution or burst.
  task automatic pick_distribution();
    next_dist = (code_dist == DIST_MIX) ? dist_e'($urandom % 5) : code_dist;
    for (int i = 0; i < 3; i++) few_codes[i] = $urandom % NUM_TAPS;
    burst_left = 0;
  endtask

  task automatic end_episode();
    pick_distribution();
    prev_channel = ep_channel;
    active = 0;
    building = 0;
    en_due = 0;
    config_due = 0;
    ep_leave = 0;
  endtask

  task automatic model_reset();
    pick_distribution();
    active = 0;
    building = 0;
    prev_channel = -1;
    hist_clean = 0;
    state_prev = -1;
    clear_due = 0;
    collect_due = 0;
    en_due = 0;
    config_due = 0;
    ep_leave = 0;
    idle_wait = 0;
    invalidates_due = 0;
    for (int k = 0; k < NUM_TAPS; k++) spare_image[k] = 'x;
  endtask

  // MONITOR CHECKS
  task automatic check_write();
    int got;
    int code;
    writes_seen++;
    if (!spare_ready) fail($sformatf("write of word %0d while the spare is not ready", wr_addr));
    if (!active || !building) begin
      fail($sformatf(
           "write of word %0d with no build under way, state %0d, %s", wr_addr, state, inputs_text()
           ));
      return;
    end
    if (ep_words >= NUM_WORDS) begin
      fail($sformatf(
           "write of word %0d after all %0d words of %s", wr_addr, NUM_WORDS, episode_text()));
      return;
    end
    if (int'(wr_addr) != ep_words) begin
      fail($sformatf("write to word %0d, expected word %0d, %s", wr_addr, ep_words, episode_text()
           ));
    end
    for (int lane = 0; lane < TABLE_LANES; lane++) begin
      code = ep_words * TABLE_LANES + lane;
      got  = int'(wr_data[lane*F_W+:F_W]);
      if ($isunknown(wr_data[lane*F_W+:F_W]) || got != expected_f[code]) begin
        fail($sformatf(
             "%s, dist %0d: F(%0d) written %0d, expected %0d (C %0d, h %0d)",
             episode_text(),
             ep_dist,
             code,
             got,
             expected_f[code],
             codes_below(
                 code
             ),
             hist[code]
             ));
      end
      spare_image[code] = wr_data[lane*F_W+:F_W];
    end
    ep_words++;
    ep_last_write = cycle;
    ep_held_after_write = 0;
  endtask

  task automatic check_swap();
    bit monotonic;
    monotonic = 1;
    if (!spare_ready)
      fail($sformatf("swap of channel %0d while the spare is not ready", swap_channel));
    if (!active || !building) begin
      fail($sformatf(
           "swap of channel %0d with no build under way, state %0d, %s",
           swap_channel,
           state,
           inputs_text()
           ));
      return;
    end
    if (ep_words != NUM_WORDS) begin
      fail($sformatf("swap after %0d of %0d words of %s", ep_words, NUM_WORDS, episode_text()));
    end else if (cycle != ep_last_write + 1 && !ep_held_after_write) begin
      fail($sformatf("swap %0d cycles after the last write, expected 1", cycle - ep_last_write));
    end
    if (ep_build_waits == 0 && cycle - ep_build_start + 1 != BUILD_CYCLES) begin
      fail($sformatf(
           "BUILD of %0d cycles with the spare free, expected %0d",
           cycle - ep_build_start + 1,
           BUILD_CYCLES
           ));
    end
    if (cal_mode == CAL_CONTINUOUS && ch_en != '0 && mode_history[HISTORY-1] == CAL_CONTINUOUS)
      collect_due = cycle + 1;
    if (int'(swap_channel) != ep_channel) begin
      fail($sformatf(
           "swap names channel %0d, the table was built for %s", swap_channel, episode_text()));
    end
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (spare_image[k] !== F_W'(expected_f[k])) begin
        fail($sformatf(
             "spare entry %0d is %0d at the swap, expected %0d", k, spare_image[k], expected_f[k]));
        break;
      end
      if (k > 0 && spare_image[k] < spare_image[k-1]) monotonic = 0;
    end
    if (!monotonic) fail($sformatf("table of %s is not monotonic", episode_text()));
    swaps_seen++;
    ->swap_seen;
    n_built[ep_n]++;
    hist_clean = 1;
    end_episode();
  endtask

  task automatic check_abandon();
    bit timed_out;
    if (!active) begin
      fail($sformatf(
           "abandon with no collection or build under way, state %0d, %s", state, inputs_text()));
      return;
    end
    timed_out = !building && (cal_timeout != 0) &&
        (ep_collect_cycles >= longint'(cal_timeout) * TIMEOUT_UNIT - TIMEOUT_SLACK ||
         cycle - timeout_changed <= REACT_CYCLES);
    if (!timed_out && (cycle - last_cause > REACT_CYCLES + 1) && en_due == 0 && config_due == 0)
    begin
      fail($sformatf(
           "abandon without a cause, %s, building %b, %s", episode_text(), building, inputs_text()
           ));
    end
    if (state != STATE_CLEAR || state_prev == int'(STATE_CLEAR)) begin
      fail($sformatf(
           "abandon pulse in state %0d after state %0d, expected the first CLEAR cycle",
           state,
           state_prev
           ));
    end
    abandons_seen++;
    ->abandon_seen;
    if (building) abandons_in_build++;
    if (config_due != 0) abandons_config++;
    else if (en_due != 0) abandons_disable++;
    else if (timed_out) abandons_timeout++;
    end_episode();
    hist_clean = 0;
    if (state != STATE_CLEAR) clear_due = cycle + 1;
  endtask

  task automatic begin_collection();
    bit mode_ok;
    bit channel_ok;
    int c;
    c = int'(channel);
    if (active) begin
      fail($sformatf("collection of channel %0d began while %s was not finished", c, episode_text()
           ));
      end_episode();
    end
    if (!hist_clean) begin
      fail($sformatf("collection of channel %0d began without a clearing pass", c));
    end
    mode_ok = 0;
    channel_ok = 0;
    for (int h = 0; h < HISTORY; h++) begin
      if (mode_history[h] == CAL_CONTINUOUS) mode_ok = 1;
      if (c < NUM_CHANNELS && en_history[h][c] && next_enabled(prev_channel, en_history[h]) == c)
        channel_ok = 1;
    end
    if (!mode_ok) fail($sformatf("collection of channel %0d began in mode %0d", c, cal_mode));
    if (!channel_ok) begin
      fail($sformatf(
           "collection of channel %0d after channel %0d, expected channel %0d (ch_en %h)",
           c,
           prev_channel,
           next_enabled(
               prev_channel, ch_en
           ),
           ch_en
           ));
    end
    active = 1;
    building = 0;
    hist_clean = 0;
    ep_channel = c;
    ep_n = int'(hits_prev);
    ep_target = longint'(1) << ep_n;
    ep_count = 0;
    timeout_reported = 0;
    ep_collect_cycles = 0;
    ep_full_cycle = 0;
    ep_build_ready = 0;
    ep_leave = 0;
    ep_words = 0;
    en_due = 0;
    config_due = 0;
    for (int k = 0; k < NUM_TAPS; k++) hist[k] = 0;
    ep_dist = next_dist;
  endtask

  task automatic begin_build();
    if (!active) begin
      fail("BUILD with no collection under way");
      return;
    end
    if (ep_count != ep_target) begin
      fail($sformatf("BUILD after %0d codes, expected %0d, %s", ep_count, ep_target, episode_text()
           ));
    end
    building = 1;
    en_due = 0;
    ep_build_start = cycle;
    ep_build_waits = 0;
    ep_build_ready = 0;
    builds_seen++;
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (longint'(hist[k]) > largest_bin) largest_bin = longint'(hist[k]);
    end
    compute_expected(ep_n);
  endtask

  // Causes of an abandon seen in this cycle. A reaction is required within
  // REACT_CYCLES. A channel disabled in COLLECT may still reach BUILD if its
  // last code lands in that window.
  task automatic note_causes();
    if (res !== res_prev) begin
      invalidates_due++;
      invalidate_deadline = cycle + 1;
      if (active) begin
        if (config_due == 0) config_due = cycle + REACT_CYCLES;
        last_cause = cycle;
      end
    end
    if (active && (state == STATE_COLLECT || state == STATE_BUILD) &&
        cal_mode != CAL_CONTINUOUS) begin
      if (config_due == 0) config_due = cycle + REACT_CYCLES;
      last_cause = cycle;
    end
    if (active && !building && state == STATE_COLLECT && !ch_en[ep_channel]) begin
      if (en_due == 0) en_due = cycle + REACT_CYCLES;
      last_cause = cycle;
    end
  endtask

  task automatic check_state_change();
    if (int'(state) == state_prev) return;
    if (state_prev == int'(STATE_CLEAR)) begin
      if (cycle - clear_start != NUM_TAPS) begin
        fail($sformatf("clearing pass of %0d cycles, expected %0d", cycle - clear_start, NUM_TAPS));
      end else begin
        hist_clean = 1;
      end
      if (state != STATE_COLLECT && en_history[HISTORY-1] != '0 && ch_en != '0 &&
          mode_history[HISTORY-1] == CAL_CONTINUOUS && cal_mode == CAL_CONTINUOUS) begin
        fail($sformatf("state %0d after the clearing pass with channels enabled", state));
      end
    end
    if (active && ep_leave == 0 &&
        ((state_prev == int'(STATE_COLLECT) && state != STATE_BUILD) ||
         state_prev == int'(STATE_BUILD))) begin
      ep_leave = cycle;
    end
    case (state)
      STATE_COLLECT: begin_collection();
      STATE_BUILD: begin
        if (state_prev != int'(STATE_COLLECT))
          fail($sformatf("BUILD entered from state %0d", state_prev));
        begin_build();
      end
      STATE_CLEAR: begin
        clear_start = cycle;
        clear_due = 0;
        clear_reported = 0;
      end
      default: ;
    endcase
  endtask

  task automatic count_codes();
    int g;
    if (state == STATE_COLLECT && active && !building) begin
      ep_collect_cycles++;
      if (int'(channel) != ep_channel) begin
        fail($sformatf("channel changed to %0d during %s", channel, episode_text()));
      end
      g = group_of(ep_channel);
      if (snoop_valid[g] && int'(snoop_channel[g]) == ep_channel && snoop_res[g] != res) begin
        codes_stale++;
      end else if (snoop_valid[g] && int'(snoop_channel[g]) == ep_channel) begin
        if (ep_count < ep_target) begin
          ep_count++;
          hist[snoop_code[g]]++;
          codes_counted++;
          if (last_code_cycle == cycle - 1 && last_code == int'(snoop_code[g])) equal_pairs++;
          last_code_cycle = cycle;
          last_code = int'(snoop_code[g]);
          if (ep_count == ep_target) ep_full_cycle = cycle;
        end else begin
          codes_refused++;
        end
      end
      if (ep_count == ep_target && cycle > ep_full_cycle) begin
        fail($sformatf(
             "still in COLLECT %0d cycles after the last code of %s",
             cycle - ep_full_cycle,
             episode_text()
             ));
        ep_full_cycle = cycle;
      end
      if (cal_timeout != 0 && !timeout_reported && cycle - timeout_changed > REACT_CYCLES &&
          ep_collect_cycles - 1 > longint'(cal_timeout) * TIMEOUT_UNIT + TIMEOUT_SLACK &&
          ep_count < ep_target) begin
        fail($sformatf(
             "no abandon at the timeout of %0d x 4096 cycles, %s", cal_timeout, episode_text()));
        timeout_reported = 1;
      end
    end
    if (state == STATE_BUILD && active && building) begin
      if (int'(channel) != ep_channel) begin
        fail($sformatf("channel changed to %0d during the build of %s", channel, episode_text()));
      end
      if (spare_ready) ep_build_ready++;
      else begin
        build_waits++;
        ep_build_waits++;
        if (ep_words == NUM_WORDS) ep_held_after_write = 1;
      end
      if (ep_build_ready == NUM_TAPS + BUILD_SLACK) begin
        fail($sformatf(
             "build not finished after %0d ready cycles, %0d words written, %s",
             ep_build_ready,
             ep_words,
             episode_text()
             ));
      end
    end
  endtask

  task automatic check_deadlines();
    if (active && ep_leave != 0 && cycle > ep_leave + 1) begin
      fail($sformatf("state %0d left %s without a swap or an abandon", state, episode_text()));
      end_episode();
    end
    if (active && en_due != 0 && cycle > en_due) begin
      fail($sformatf("channel disabled in COLLECT but no abandon, %s", episode_text()));
      en_due = 0;
    end
    if (active && config_due != 0 && cycle > config_due) begin
      fail($sformatf(
           "mode or resolution changed but no abandon, building %b, %s, %s",
           building,
           episode_text(),
           inputs_text()
           ));
      config_due = 0;
    end
    if (clear_due != 0 && cycle > clear_due) begin
      fail("no clearing pass after an abandon or reset");
      clear_due = 0;
    end
    if (state == STATE_CLEAR && !clear_reported && cycle - clear_start > NUM_TAPS + CLEAR_SLACK)
    begin
      fail($sformatf("clearing pass longer than %0d cycles", NUM_TAPS + CLEAR_SLACK));
      clear_reported = 1;
    end
    if (collect_due != 0 && cycle >= collect_due) begin
      if (state != STATE_COLLECT && ch_en != '0 && cal_mode == CAL_CONTINUOUS) begin
        fail($sformatf("state %0d in the cycle after a swap with channels enabled", state));
      end
      collect_due = 0;
    end
    if (state == STATE_IDLE && prev_channel >= 0 && int'(channel) != prev_channel) begin
      fail($sformatf("IDLE shows channel %0d, the previous channel was %0d", channel, prev_channel
           ));
    end
    if (invalidates_due != 0 && cycle > invalidate_deadline) begin
      fail($sformatf("no invalidate after a resolution change (%0d due)", invalidates_due));
      invalidates_due = 0;
    end
    if (state == STATE_IDLE && cal_mode == CAL_CONTINUOUS && ch_en != '0 && !active &&
        en_history[HISTORY-1] != '0 && mode_history[HISTORY-1] == CAL_CONTINUOUS) begin
      idle_wait++;
      if (idle_wait == 2 * REACT_CYCLES) begin
        fail($sformatf("IDLE with channels enabled (ch_en %h)", ch_en));
      end
    end else begin
      idle_wait = 0;
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles >= 2 && (wr_en || swap || abandon || table_swap || invalidate)) begin
        fail("engine output active during reset");
      end
      model_reset();
      since_reset = 0;
      res_prev = res;
      hits_prev = hits_log2;
      timeout_prev = cal_timeout;
      for (int h = 0; h < HISTORY; h++) begin
        en_history[h]   = ch_en;
        mode_history[h] = cal_mode;
      end
    end else begin
      reset_cycles = 0;
      since_reset++;
      for (int h = HISTORY - 1; h > 0; h--) begin
        en_history[h]   = en_history[h-1];
        mode_history[h] = mode_history[h-1];
      end
      en_history[0]   = ch_en;
      mode_history[0] = cal_mode;
      if (since_reset == 1) clear_due = cycle;
      if (cal_timeout != timeout_prev) timeout_changed = cycle;

      if ($isunknown({state, wr_en, swap, table_swap, abandon, invalidate})) begin
        fail("engine control output unknown");
      end
      if (table_swap !== swap) fail("o_table_swap differs from o_swap");
      if (swap && wr_en && !building) fail("write in the cycle of a swap with no build");

      note_causes();
      if (wr_en === 1'b1) check_write();
      if (swap === 1'b1) check_swap();
      if (abandon === 1'b1) check_abandon();
      if (invalidate === 1'b1) begin
        invalidates_seen++;
        if (invalidates_due > 0) invalidates_due--;
        else if (since_reset <= REACT_CYCLES) invalidates_after_reset++;
        else fail($sformatf("invalidate with no resolution change, state %0d", state));
      end
      check_state_change();
      count_codes();
      check_deadlines();
      if (wr_en && !spare_ready) write_stalls++;
      state_prev = int'(state);
      res_prev = res;
      hits_prev = hits_log2;
      timeout_prev = cal_timeout;
    end
    drive_snoops();
  end

  // TABLE STORE MODEL
  // The spare is taken from the cycle after the swap request and returned
  // after the guard. Extra drops in BUILD stall the writes in some runs.
  int guard_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      spare_ready <= 1'b1;
      guard_left = 0;
    end else begin
      if (swap && spare_ready) begin
        guard_left = (guard_max > 0) ? 1 + $urandom % guard_max : guard_cycles;
        spare_ready <= 1'b0;
      end else if (guard_left > 0) begin
        guard_left--;
        spare_ready <= (guard_left == 0) && !spare_hold;
      end else if (spare_hold) begin
        spare_ready <= 1'b0;
      end else if (spare_drop_pct > 0 && state == STATE_BUILD && $urandom % 100 < spare_drop_pct)
      begin
        guard_left = 1 + $urandom % 6;
        spare_ready <= 1'b0;
      end else begin
        spare_ready <= 1'b1;
      end
    end
  end

  // SNOOP TRAFFIC
  int burst_code;

  function automatic int draw_code();
    int code;
    int other;
    case (next_dist)
      DIST_SKEW: begin
        code  = $urandom % NUM_TAPS;
        other = $urandom % NUM_TAPS;
        if (other < code) code = other;
      end
      DIST_FEW: code = few_codes[$urandom%3];
      DIST_SINGLE: code = few_codes[0];
      DIST_ENDS: code = ($urandom % 2 == 0) ? 0 : NUM_TAPS - 1;
      default: code = $urandom % NUM_TAPS;
    endcase
    if (res == RES_HALF) code = code & ~1;
    return code;
  endfunction

  function automatic int noise_code();
    return (res == RES_HALF) ? ($urandom % NUM_TAPS) & ~1 : $urandom % NUM_TAPS;
  endfunction

  function automatic int other_channel(int g, int target);
    int first;
    int count;
    int c;
    first = g * GROUP_CHANNELS;
    count = (NUM_CHANNELS - first < GROUP_CHANNELS) ? NUM_CHANNELS - first : GROUP_CHANNELS;
    c = first + $urandom % count;
    if (c == target) c = (count > 1) ? first + (c - first + 1) % count : -1;
    return c;
  endfunction

  // The monitor calls this after its checks, so a distribution picked at a
  // swap already applies to the next cycle.
  task automatic drive_snoops();
    logic [NUM_GROUPS-1:0] valid_next;
    logic [NUM_GROUPS-1:0][CHAN_W-1:0] channel_next;
    logic [NUM_GROUPS-1:0][CODE_W-1:0] code_next;
    res_e [NUM_GROUPS-1:0] res_next;
    int target;
    int target_group;
    int other;
    int g;
    logic [31:0] junk;

    // idle lanes carry stale-looking values, one random word a cycle
    junk = $urandom;
    for (int i = 0; i < NUM_GROUPS; i++) begin
      valid_next[i] = 1'b0;
      channel_next[i] = CHAN_W'(junk >> i);
      code_next[i] = CODE_W'(junk >> (i + CHAN_W));
      res_next[i] = res;
    end
    if (traffic_on) begin
      target = int'(channel) % NUM_CHANNELS;
      target_group = group_of(target);
      if (!silent[target] && stale_pct > 0 && $urandom % 100 < stale_pct) begin
        valid_next[target_group] = 1'b1;
        channel_next[target_group] = CHAN_W'(target);
        code_next[target_group] = CODE_W'($urandom % NUM_TAPS);
        res_next[target_group] = (res == RES_FULL) ? RES_HALF : RES_FULL;
      end else if (!silent[target] && burst_left > 0) begin
        valid_next[target_group] = 1'b1;
        channel_next[target_group] = CHAN_W'(target);
        code_next[target_group] = CODE_W'(burst_code);
        burst_left--;
      end else if (!silent[target] && $urandom % 100 < rate_pct) begin
        valid_next[target_group] = 1'b1;
        channel_next[target_group] = CHAN_W'(target);
        code_next[target_group] = CODE_W'(draw_code());
        if ($urandom % 100 < burst_pct) begin
          burst_left = 1 + $urandom % burst_max;
          burst_code = int'(code_next[target_group]);
          bursts_driven++;
        end
      end
      for (int i = 0; i < NUM_GROUPS; i++) begin
        if (!valid_next[i] && $urandom % 100 < noise_pct) begin
          other = other_channel(i, target);
          if (other >= 0) begin
            valid_next[i] = 1'b1;
            channel_next[i] = CHAN_W'(other);
            code_next[i] = CODE_W'(noise_code());
            res_next[i] = res_e'($urandom % 2);
          end
        end
      end
      if (NUM_GROUPS > 1 && $urandom % 100 < alias_pct) begin
        g = (target_group + 1 + $urandom % (NUM_GROUPS - 1)) % NUM_GROUPS;
        valid_next[g] = 1'b1;
        channel_next[g] = CHAN_W'(target);
        code_next[g] = CODE_W'(noise_code());
      end
    end
    snoop_valid   <= valid_next;
    snoop_channel <= channel_next;
    snoop_code    <= code_next;
    snoop_res     <= res_next;
  endtask

  // SEQUENCE HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_swaps(int count);
    int unsigned target;
    target = swaps_seen + count;
    while (swaps_seen < target) @(swap_seen);
    @(posedge clk);
  endtask

  task automatic wait_abandons(int count);
    int unsigned target;
    target = abandons_seen + count;
    while (abandons_seen < target) @(abandon_seen);
    @(posedge clk);
  endtask

  // A collection far enough from its start and its end that an input change
  // applies to it alone and to no state change around it.
  task automatic wait_mid_collection();
    do
      @(posedge clk);
    while (!(active && !building && state == STATE_COLLECT && ep_collect_cycles >= 8 &&
             (ep_count >= ep_target / 4 || ep_count >= 2048) && ep_count + 64 < ep_target));
  endtask

  // A build that is still under way after the delay.
  task automatic wait_build(int delay);
    bit found;
    found = 0;
    while (!found) begin
      do @(posedge clk); while (!(active && building && state == STATE_BUILD));
      repeat (delay) @(posedge clk);
      found = active && building && state == STATE_BUILD;
    end
  endtask

  task automatic set_hits_log2(int n);
    wait_mid_collection();
    hits_log2 <= HITS_LOG2_W'(n);
  endtask

  task automatic pulse_reset();
    rst_n <= 1'b0;
    repeat (1 + $urandom % 4) @(posedge clk);
    rst_n <= 1'b1;
    resets_done++;
    @(posedge clk);
  endtask

  task automatic expect_abandon(int unsigned abandons_before, string what);
    repeat (REACT_CYCLES + 2) @(posedge clk);
    if (abandons_seen != abandons_before + 1) begin
      fail($sformatf("%s: %0d abandons, expected one", what, abandons_seen - abandons_before));
    end
  endtask

  task automatic expect_idle(string what);
    if (state != STATE_IDLE || active) begin
      fail($sformatf("%s: state %0d, expected IDLE", what, state));
    end
  endtask

  // SCENARIOS
  // Random configuration changes under random traffic.
  task automatic run_random();
    int mode_left;
    int bit_index;
    longint last_res;
    mode_left = 0;
    last_res  = 0;
    for (int t = 0; t < run_cycles; t++) begin
      @(posedge clk);
      if (en_every > 0 && $urandom % en_every == 0) begin
        bit_index = $urandom % NUM_CHANNELS;
        ch_en[bit_index] <= !ch_en[bit_index];
      end
      if (mode_left > 0) begin
        mode_left--;
        if (mode_left == 0) cal_mode <= CAL_CONTINUOUS;
      end else if (mode_every > 0 && $urandom % mode_every == 0) begin
        cal_mode <= ($urandom % 2 == 0) ? CAL_FROZEN : CAL_BYPASS;
        mode_left = 1 + $urandom % 600;
      end
      if (res_every > 0 && $urandom % res_every == 0 && cycle - last_res > 4 * REACT_CYCLES) begin
        res <= (res == RES_FULL) ? RES_HALF : RES_FULL;
        last_res = cycle;
      end
      if (n_every > 0 && $urandom % n_every == 0 && active && !building &&
          state == STATE_COLLECT && ep_collect_cycles >= 8 && ep_count + 64 < ep_target) begin
        hits_log2 <= HITS_LOG2_W'(n_first + $urandom % (n_last - n_first + 1));
      end
      if (reset_every > 0 && $urandom % reset_every == 0) pulse_reset();
    end
  endtask

  // One table at every N from n_first to n_last, each N set during the
  // collection before the one it applies to.
  task automatic run_sweep();
    for (int n = n_first + 1; n <= n_last; n++) begin
      set_hits_log2(n);
      wait_swaps(1);
    end
    wait_swaps(repeats);
  endtask

  // N too large to finish in simulation: every collection must time out
  // without a build. Then N drops to n_last during a collection, which must
  // still time out, and the next collection builds a correct table after
  // the clearing pass.
  task automatic run_bounded();
    int unsigned timeouts_before;
    for (int n = n_first; n <= HITS_LOG2_MAX; n++) begin
      timeouts_before = abandons_timeout;
      if (n > n_first) begin
        set_hits_log2(n);
      end
      while (abandons_timeout < timeouts_before + 1 + (n > n_first)) @(posedge clk);
      if (builds_seen != 0) fail($sformatf("build at N %0d", n));
    end
    set_hits_log2(n_last);
    timeouts_before = abandons_timeout;
    while (abandons_timeout == timeouts_before) @(posedge clk);
    @(posedge clk);
    cal_timeout <= 16'd0;
    wait_swaps(repeats);
  endtask

  // Each abandon cause in COLLECT and in BUILD, each followed by a table
  // that is checked against the model.
  task automatic run_abandons();
    int unsigned abandons_before;
    int c;
    int next;
    for (int round = 0; round < repeats; round++) begin
      wait_swaps(1);

      // timeout in COLLECT: the next channel is silent
      wait_build(0);
      next = next_enabled(ep_channel, ch_en);
      cal_timeout <= 16'd1;
      silent[next] = 1'b1;
      do @(posedge clk); while (!(active && ep_channel == next));
      abandons_before = abandons_seen;
      wait_abandons(1);
      if (abandons_timeout == 0) fail("silent channel abandoned but not by the timeout");
      silent[next] = 1'b0;
      @(posedge clk);
      cal_timeout <= 16'd0;
      wait_swaps(1);

      // timeout lowered below the time already spent
      do
      @(posedge clk);
      while (!(active && !building && state == STATE_COLLECT &&
               ep_collect_cycles > TIMEOUT_UNIT + 16 && ep_count + 64 < ep_target));
      abandons_before = abandons_seen;
      cal_timeout <= 16'd1;
      expect_abandon(abandons_before, "timeout lowered below the time spent");
      cal_timeout <= 16'd0;
      wait_swaps(1);

      // no timeout in BUILD: the spare is held from the end of the
      // collection until past the timeout
      wait_build(0);
      cal_timeout <= 16'd2;
      wait_swaps(1);
      wait_mid_collection();
      abandons_before = abandons_seen;
      spare_hold = 1;
      do @(posedge clk); while (!building);
      repeat (3 * TIMEOUT_UNIT) @(posedge clk);
      spare_hold = 0;
      wait_swaps(1);
      if (abandons_seen != abandons_before) fail("abandon of a build that waited past the timeout");
      wait_build(0);
      cal_timeout <= 16'd0;
      wait_swaps(1);

      // channel disabled in COLLECT, then in BUILD
      wait_mid_collection();
      c = ep_channel;
      abandons_before = abandons_seen;
      ch_en[c] <= 1'b0;
      expect_abandon(abandons_before, "channel disabled in COLLECT");
      wait_cycles(NUM_TAPS / 2);
      ch_en[c] <= 1'b1;
      wait_swaps(1);
      wait_build($urandom % (NUM_WORDS + 4));
      c = ep_channel;
      abandons_before = abandons_seen;
      ch_en[c] <= 1'b0;
      wait_swaps(1);
      if (abandons_seen != abandons_before) fail("channel disabled in BUILD was abandoned");
      ch_en[c] <= 1'b1;
      wait_swaps(1);

      // FROZEN and BYPASS in COLLECT and in BUILD
      for (int kind = 0; kind < 4; kind++) begin
        if (kind < 2) wait_mid_collection();
        else wait_build($urandom % (NUM_WORDS + 4));
        abandons_before = abandons_seen;
        cal_mode <= (kind % 2 == 0) ? CAL_FROZEN : CAL_BYPASS;
        expect_abandon(abandons_before, $sformatf(
                       "mode %0d in state %0d", kind % 2 + 1, kind / 2 + 2));
        wait_cycles(NUM_TAPS + 2 * CLEAR_SLACK + 200);
        expect_idle("FROZEN or BYPASS");
        cal_mode <= CAL_CONTINUOUS;
        wait_swaps(1);
      end

      // resolution change in COLLECT and in BUILD
      for (int kind = 0; kind < 2; kind++) begin
        if (kind == 0) wait_mid_collection();
        else wait_build($urandom % (NUM_WORDS + 4));
        abandons_before = abandons_seen;
        res <= (res == RES_FULL) ? RES_HALF : RES_FULL;
        expect_abandon(abandons_before, $sformatf("resolution change in state %0d", kind + 2));
        wait_swaps(1);
      end
    end
  endtask

  // Reset in COLLECT, again in the clearing pass that follows, and in
  // BUILD, each followed by a table.
  task automatic run_resets();
    for (int round = 0; round < repeats; round++) begin
      wait_mid_collection();
      pulse_reset();
      wait_swaps(1);
      wait_mid_collection();
      pulse_reset();
      do @(posedge clk); while (state != STATE_CLEAR);
      wait_cycles($urandom % NUM_TAPS);
      pulse_reset();
      wait_swaps(1);
      wait_build($urandom % (NUM_WORDS + 4));
      pulse_reset();
      wait_swaps(1);
    end
  endtask

  // Each resolution change is made in mid-collection. Codes of the old
  // resolution keep arriving through the clearing pass and the collections
  // after it, and the model counts none of them.
  task automatic run_stale();
    for (int k = 0; k < repeats; k++) begin
      wait_mid_collection();
      res <= (res == RES_FULL) ? RES_HALF : RES_FULL;
      do @(posedge clk); while (state != STATE_CLEAR);
      do @(posedge clk); while (state != STATE_COLLECT);
      wait_swaps(2);
    end
  endtask

  // FROZEN, BYPASS and no enabled channel keep the engine IDLE. Then the
  // rotation starts at the last channel and wraps.
  task automatic run_modes();
    int unsigned abandons_before;
    logic [NUM_CHANNELS-1:0] some;
    cal_mode <= CAL_FROZEN;
    wait_cycles(NUM_TAPS + 2000);
    expect_idle("FROZEN after reset");
    cal_mode <= CAL_BYPASS;
    wait_cycles(1000);
    expect_idle("BYPASS");
    res <= (res == RES_FULL) ? RES_HALF : RES_FULL;
    wait_cycles(1000);
    expect_idle("BYPASS after a resolution change");
    ch_en <= '0;
    @(posedge clk);
    cal_mode <= CAL_CONTINUOUS;
    wait_cycles(1000);
    expect_idle("no channel enabled");
    if (swaps_seen != 0 || abandons_seen != 0 || writes_seen != 0) begin
      fail("engine active while FROZEN, BYPASS or without channels");
    end
    ch_en[NUM_CHANNELS-1] <= 1'b1;
    wait_swaps(1);
    some = '0;
    for (int c = 0; c < NUM_CHANNELS; c += 3) some[c] = 1'b1;
    some[NUM_CHANNELS-1] = 1'b1;
    ch_en <= some;
    wait_swaps(repeats);

    // resolution and enables changed during a clearing pass
    wait_mid_collection();
    abandons_before = abandons_seen;
    ch_en[ep_channel] <= 1'b0;
    do @(posedge clk); while (state != STATE_CLEAR);
    wait_cycles(NUM_TAPS / 4);
    res   <= (res == RES_FULL) ? RES_HALF : RES_FULL;
    ch_en <= some;
    wait_cycles(NUM_TAPS / 4);
    ch_en[NUM_CHANNELS-1] <= 1'b0;
    wait_swaps(1);
    if (abandons_seen != abandons_before + 1) fail("abandons in a clearing pass");
    ch_en <= some;

    // hits_log2 set while IDLE applies to the next collection
    cal_mode <= CAL_FROZEN;
    wait_cycles(NUM_TAPS + 2 * CLEAR_SLACK + 100);
    expect_idle("FROZEN after tables");
    res <= (res == RES_FULL) ? RES_HALF : RES_FULL;
    wait_cycles(100);
    ch_en <= '0;
    cal_mode <= CAL_CONTINUOUS;
    hits_log2 <= HITS_LOG2_W'(n_first + 1);
    wait_cycles(100);
    expect_idle("all channels disabled");
    ch_en <= some;
    wait_swaps(2);
    if (n_built[n_first+1] < 2) fail("hits_log2 set while IDLE was not used");
  endtask

  // SEQUENCE
  initial begin
    cal_mode = CAL_CONTINUOUS;
    hits_log2 = HITS_LOG2_W'(n_first);
    cal_timeout = 16'(timeout_units);
    ch_en = NUM_CHANNELS'(enable_mask);
    res = half ? RES_HALF : RES_FULL;
    silent = NUM_CHANNELS'(silent_mask);
    for (int n = 0; n <= HITS_LOG2_MAX; n++) n_built[n] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    traffic_on = 1;

    case (scenario)
      "sweep":   run_sweep();
      "bounded": run_bounded();
      "abandon": run_abandons();
      "reset":   run_resets();
      "modes":   run_modes();
      "stale":   run_stale();
      default:   run_random();
    endcase
    repeat (20) @(posedge clk);

    $display("tables %0d builds %0d writes %0d codes counted %0d refused %0d bursts %0d",
             swaps_seen, builds_seen, writes_seen, codes_counted, codes_refused, bursts_driven);
    $display("abandons %0d (timeout %0d, disable %0d, mode or resolution %0d, in BUILD %0d)",
             abandons_seen, abandons_timeout, abandons_disable, abandons_config, abandons_in_build);
    $display("invalidates %0d (%0d after reset), resets %0d, entries clamped low %0d high %0d",
             invalidates_seen, invalidates_after_reset, resets_done, clamped_low, clamped_high);
    $display("equal codes counted back to back %0d, BUILD cycles waiting for the spare %0d",
             equal_pairs, build_waits);
    $display("largest bin at a build %0d, codes of the other resolution offered %0d", largest_bin,
             codes_stale);
    for (int n = HITS_LOG2_MIN; n <= HITS_LOG2_MAX; n++) begin
      if (n_built[n] != 0) $display("tables at N %0d: %0d", n, n_built[n]);
    end

    if (swaps_seen < min_tables)
      fail($sformatf("%0d tables, expected at least %0d", swaps_seen, min_tables));
    if (abandons_seen < min_abandons) begin
      fail($sformatf("%0d abandons, expected at least %0d", abandons_seen, min_abandons));
    end
    if (codes_counted == 0) fail("no code counted");
    if (equal_pairs < min_equal_pairs) begin
      fail($sformatf(
           "%0d equal codes back to back, expected at least %0d", equal_pairs, min_equal_pairs));
    end
    if (largest_bin < min_largest_bin) begin
      fail($sformatf("largest bin %0d, expected at least %0d", largest_bin, min_largest_bin));
    end
    if (codes_stale < min_stale) begin
      fail($sformatf("%0d codes of the other resolution, expected at least %0d", codes_stale,
                     min_stale));
    end
    if (build_waits < min_build_waits) begin
      fail($sformatf(
           "%0d BUILD cycles waiting for the spare, expected at least %0d",
           build_waits,
           min_build_waits
           ));
    end

    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "TB FAIL: watchdog after %0d cycles", cycle);
  end

endmodule
