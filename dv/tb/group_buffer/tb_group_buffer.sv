// Testbench of the group buffer against a frame and window model of the hit stream.
module tb_group_buffer;

  import tw_pkg::*;

  localparam int CHANNELS = GROUP_CHANNELS;
  localparam longint AGE_DROP = AGE_LIMIT;
  localparam int HISTORY = 64;

  // RUN SETTINGS
  int cycles = 100000;  // traffic cycles before the drain
  int rate_permille = 10;  // hit chance per channel and cycle
  int ready_pct = 100;  // output ready chance
  int stall_permille = 0;  // chance per cycle to start a long output stall
  int stall_max = 20000;
  int tot_channels = 0;  // channels whose records wait for a pulse end
  int edge_burst = 0;  // high rate around frame boundaries
  int lookup_latency = LOOKUP_SLOTS;
  int fe_latency = FE_LATENCY;
  int oldest_lag = 0;
  int resets = 0;
  int first_hit = 1;  // a hit in the first cycle after each reset
  int mark_bound = 0;  // latest marker, in cycles after the frame end, 0 for none
  int expect_full = 0;
  int min_hits = 1;
  int quiet = 0;  // cycles without hits at the start of the run
  int reset_cycle = 0;  // one more reset at this cycle, 0 for none
  int lossless = 0;  // fail on any hit that ages out
  int windows = 0;  // triggered readout: window scans instead of frames
  int trig_lat = 2000;
  int trig_win = 500;
  int trig_rate = 2;  // trigger chance per cycle, per mille
  int trig_gap = 0;  // quiet cycles without triggers in the middle of the run
  longint count_start = 0;  // count after reset, to put the stamp wrap inside a run
  int never_full = 0;  // fail when the buffer ever refuses a hit
  int stale_hold = 1;  // the stale horizon stops at the oldest window not yet released
  int stale_lag = 0;  // extra cycles the stale horizon trails by, as after a TRIG_LAT rise
  int trig_burst = 0;  // a trigger every eight cycles while a stall lasts
  int blocked_drop = 1;  // drop records held back by a blocked buffer, as the group does
  int expect_blocked = 0;
  int cluster_permille = 0;  // share of hits that are cluster entries
  int hold_permille = 0;  // chance that a hit leaving the lookup is held as a cluster entry
  int merge_permille = 0;  // chance that a held hit joins an entry already held
  int hold_max = 24;  // cycles an entry is held at most
  int min_entries = 0;  // held entries that must be written

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n;
  logic [COUNT_W-1:0] count;
  logic hit_valid;
  conv_hit_t hit;
  logic ready;
  logic [2:0] held;
  logic [STAMP_W-1:0] oldest_stamp;
  logic word_valid;
  grp_word_t word;
  logic word_ready;
  logic item_valid;
  item_t item;
  logic item_pop;
  logic stale_valid;
  logic [BUF_STAMP_W-1:0] stale_stamp;
  logic window_valid;
  logic [BUF_STAMP_W-1:0] window_start;
  logic [BUF_STAMP_W-1:0] window_stop;
  logic blocked;
  logic [STAMP_W-1:0] blocked_stop;

  tw_group_buffer u_dut (
      .i_clk         (clk),
      .i_clk_write   (clk),
      .i_rst_n       (rst_n),
      .i_test_mode   (1'b0),
      .i_count       (count),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit),
      .o_ready       (ready),
      .o_write_busy  (),
      .i_held        (held),
      .i_oldest_stamp(oldest_stamp),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .i_word_ready  (word_ready),
      .i_item_valid  (item_valid),
      .i_item        (item),
      .o_item_pop    (item_pop),
      .i_stale_valid (stale_valid),
      .i_stale_stamp (stale_stamp),
      .i_window_valid(window_valid),
      .i_window_start(window_start),
      .i_window_stop (window_stop),
      .o_blocked     (blocked),
      .o_blocked_stop(blocked_stop)
  );

  always #1 clk = ~clk;

  // MODEL STATE
  typedef struct {
    longint    stamp;
    conv_hit_t hit;
    longint    due;
  } record_t;

  logic [CHAN_W-1:0] channel_id[CHANNELS];
  logic channel_tot[CHANNELS];
  logic pulse_open[CHANNELS];
  longint pulse_stamp[CHANNELS];
  longint pulse_end[CHANNELS];
  record_t front_q[CHANNELS][$];  // front-end pipeline
  record_t fifo_q[CHANNELS][$];  // derandomizer
  record_t lookup_q[$];  // arbiter output and lookup
  int rr_next;

  // CLUSTER ENTRIES
  // Held entries stand for the accumulator's slots. A slot takes a hit off
  // the lookup output and writes it later, in a cycle without a passing
  // hit. A hit that joins a held entry is absorbed, and the entry keeps the
  // earlier of the two.
  typedef struct {
    bit used;
    longint stamp;
    conv_hit_t hit;
    longint due;
  } slot_t;

  slot_t hold_slot[CLUSTER_SLOTS];
  int entries_held = 0;
  int entries_written = 0;
  int entries_merged = 0;
  int held_full_cycles = 0;  // cycles with a held entry while the buffer refuses records

  grp_word_t expected_q[longint][$];  // key frame x 64 + channel
  int frame_hits[longint];
  longint frame_now;  // next frame whose marker is due
  longint oldest_history[HISTORY];

  longint now;

  // WINDOW MODEL
  // A window is [start, stop) in full cycles. It is released once it has
  // ended, and the buffer's queue port shows it from the cycle after.
  typedef struct {
    longint start;
    longint stop;
    longint release_at;
  } window_t;

  typedef struct {
    longint    stamp;
    conv_hit_t hit;
  } seen_t;

  window_t window_q[$];  // not yet popped by the buffer
  window_t pending_q[$];  // not yet released
  int released_ahead = 0;  // released windows in window_q
  window_t open_q[$];  // popped or pending, in order, not yet checked
  seen_t seen_q[$];  // every presented hit still reachable by a window
  grp_word_t got_q[$];  // words of the open window
  bit token_sent;
  bit pop_seen;
  longint windows_made = 0;
  longint windows_checked = 0;
  longint window_hits = 0;
  longint window_words = 0;
  longint total;
  int errors = 0;
  int hits_sent = 0;
  int hits_checked = 0;
  int hits_cut = 0;  // pending when a reset hit
  int markers_checked = 0;
  int age_drops = 0;
  int blocked_drops = 0;
  int ready_low_cycles = 0;
  int stall_left = 0;
  longint worst_mark = 0;

  function automatic void clear_model();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      pulse_open[ch] = 1'b0;
      front_q[ch].delete();
      fifo_q[ch].delete();
    end
    lookup_q.delete();
    foreach (hold_slot[i]) hold_slot[i].used = 1'b0;
    expected_q.delete();
    frame_hits.delete();
    frame_now = 0;
    rr_next   = 0;
    for (int i = 0; i < HISTORY; i++) oldest_history[i] = 0;
  endfunction

  // A cluster entry carries its size less one, and whatever comes in on
  // the walk field must not reach the word. Other hits carry a decision and
  // a size field that the buffer drops.
  function automatic conv_hit_t make_hit(int ch, longint stamp);
    conv_hit_t h;
    h.stamp = stamp[STAMP_W-1:0];
    h.channel = channel_id[ch];
    h.edge_type = edge_e'(2'($urandom_range(2)));
    h.flags = hit_flags_t'(3'($urandom));
    h.fine = FINE_W'($urandom);
    h.width = WIDTH_W'($urandom);
    h.walk = walk_sel_t'(2'($urandom));
    h.dec = '0;
    h.size_less = '0;
    if (cluster_permille != 0) begin
      h.dec = cluster_dec_t'({1'b0, SLOT_W'($urandom)});
      h.size_less = 3'($urandom);
      if ($urandom_range(999) < cluster_permille) begin
        h.edge_type = EDGE_CLUSTER;
        h.size_less = 3'($urandom_range(7, 1));
      end
    end
    return h;
  endfunction

  function automatic grp_word_t expected_word(conv_hit_t h, longint stamp);
    grp_word_t w;
    w = '0;
    w.marker = 1'b0;
    w.seq = SEQ_W'(stamp / FRAME_CYCLES);
    w.channel = h.channel;
    w.edge_type = h.edge_type;
    w.flags = h.flags;
    w.coarse = CYCLE_W'(stamp % FRAME_CYCLES);
    w.fine = h.fine;
    w.width = h.width;
    w.walk = h.walk;
    if (h.edge_type == EDGE_CLUSTER) begin
      w.walk = '0;
      w.size_less = h.size_less;
    end
    return w;
  endfunction

  // The buffer sends the channel within its group, and the group adds its
  // first channel back.
  function automatic grp_word_t group_word(grp_word_t w);
    grp_word_t full = w;
    if (!w.marker) full.channel = w.channel | (channel_id[0] & ~CHAN_W'(GROUP_CHANNELS - 1));
    return full;
  endfunction

  // Hit reaches the buffer port: it belongs to its frame in arrival order
  function automatic void model_present(conv_hit_t h, longint stamp);
    longint frame = stamp / FRAME_CYCLES;
    if (windows != 0) begin
      seen_q.push_back('{stamp: stamp, hit: h});
      hits_sent++;
      return;
    end
    if (frame < frame_now) begin
      $error("hit stamped %0d of frame %0d presented after that frame's marker", stamp, frame);
      errors++;
    end
    expected_q[frame*64+h.channel].push_back(expected_word(h, stamp));
    if (!frame_hits.exists(frame)) frame_hits[frame] = 0;
    frame_hits[frame]++;
    hits_sent++;
  endfunction

  // The words of one window, per channel in arrival order, against every
  // presented hit stamped inside it.
  function automatic void check_window(window_t win);
    grp_word_t expected[$];
    foreach (seen_q[i]) begin
      if (seen_q[i].stamp >= win.start && seen_q[i].stamp < win.stop) begin
        grp_word_t w;
        w = '0;
        w.seq = SEQ_W'(windows_checked);
        w.channel = seen_q[i].hit.channel;
        w.edge_type = seen_q[i].hit.edge_type;
        w.flags = seen_q[i].hit.flags;
        w.coarse = CYCLE_W'((seen_q[i].stamp - win.start) % (1 << BUF_STAMP_W));
        w.fine = seen_q[i].hit.fine;
        w.width = seen_q[i].hit.width;
        w.walk = seen_q[i].hit.walk;
        if (seen_q[i].hit.edge_type == EDGE_CLUSTER) begin
          w.walk = '0;
          w.size_less = seen_q[i].hit.size_less;
        end
        expected.push_back(w);
      end
    end
    window_hits += expected.size();
    if (expected.size() != got_q.size()) begin
      $error("window %0d [%0d, %0d): %0d words, expected %0d", windows_checked, win.start,
             win.stop, got_q.size(), expected.size());
      errors++;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      grp_word_t want[$];
      grp_word_t have[$];
      foreach (expected[i]) if (expected[i].channel == channel_id[ch]) want.push_back(expected[i]);
      foreach (got_q[i]) if (got_q[i].channel == channel_id[ch]) have.push_back(got_q[i]);
      if (want.size() == have.size()) begin
        foreach (want[i]) begin
          if (want[i] !== have[i]) begin
            $error("window %0d channel %0d word %0d: got %p, expected %p", windows_checked,
                   channel_id[ch], i, have[i], want[i]);
            errors++;
          end
        end
      end
    end
    got_q.delete();
    windows_checked++;
    // Later windows never start before this one
    while (seen_q.size() != 0 && seen_q[0].stamp < win.start) void'(seen_q.pop_front());
  endfunction

  function automatic void check_window_word(grp_word_t w);
    window_t win;
    if (open_q.size() == 0) begin
      $error("word with no window open: %p", w);
      errors++;
      return;
    end
    if (w.seq != SEQ_W'(windows_checked)) begin
      $error("word of seq %0d while window %0d is open", w.seq, windows_checked);
      errors++;
      return;
    end
    if (!w.marker) begin
      got_q.push_back(w);
      window_words++;
      return;
    end
    win = open_q.pop_front();
    if (now < win.stop) begin
      $error("marker of window %0d at count %0d, before its end %0d", windows_checked, now,
             win.stop);
      errors++;
    end
    markers_checked++;
    check_window(win);
  endfunction

  // Triggers, the queue port and the stale horizon, driven between clock edges
  task automatic window_cycle(bit traffic);
    bit fire;
    if (pop_seen) begin
      if (!token_sent) token_sent = 1'b1;
      else begin
        void'(window_q.pop_front());
        released_ahead--;
      end
      pop_seen = 1'b0;
    end
    // At most TRIG_DEPTH triggers wait for their event, as in the trigger FIFO
    fire = traffic && !(trig_gap != 0 && total >= cycles / 3 && total < cycles / 3 + trig_gap)
        && $urandom_range(999) < trig_rate;
    if (trig_burst != 0 && stall_left > stall_max / 8) fire = traffic && (now % 8 == 0);
    if (fire && open_q.size() < TRIG_DEPTH) begin
      // Windows are cut at the switch to events, taken at the run's start
      window_t win;
      win.start = now - trig_lat;
      win.stop  = win.start + trig_win;
      if (win.start < count_start) win.start = count_start;
      if (win.stop < win.start) win.stop = win.start;
      win.release_at = ((win.stop > now) ? win.stop : now) + 2;
      window_q.push_back(win);
      pending_q.push_back(win);
      open_q.push_back(win);
      windows_made++;
    end
    // Hits before the oldest reachable window start can no longer match
    begin
      longint horizon = now - trig_lat - 64;
      if (open_q.size() != 0 && open_q[0].start < horizon) horizon = open_q[0].start;
      while (seen_q.size() != 0 && seen_q[0].stamp < horizon) void'(seen_q.pop_front());
    end
    item = '0;
    item_valid = 1'b0;
    if (!token_sent) begin
      item_valid  = 1'b1;
      item.kind   = ITEM_TO_EVENTS;
      // The buffer leaves reset at frame 0 whatever the count says.
      item.number = '0;
    end else if (released_ahead != 0) begin
      item_valid = 1'b1;
      item.kind = ITEM_EVENT;
      item.start = BUF_STAMP_W'(window_q[0].start);
      item.stop = BUF_STAMP_W'(window_q[0].stop);
      item.trig_win = TRIG_WIN_W'(trig_win);
    end
    window_valid = 1'b0;
    window_start = BUF_STAMP_W'($urandom);
    window_stop  = BUF_STAMP_W'($urandom);
    if (pending_q.size() != 0 && pending_q[0].release_at <= now) begin
      window_valid = 1'b1;
      window_start = BUF_STAMP_W'(pending_q[0].start);
      window_stop  = BUF_STAMP_W'(pending_q[0].stop);
      void'(pending_q.pop_front());
      released_ahead++;
    end
    // A group that has read every released window may free what lies before
    // the horizon, which stops at the oldest window still waiting for its end.
    stale_valid = token_sent && (released_ahead == 0) && !window_valid;
    begin
      longint horizon = now - trig_lat - STALE_MARGIN;
      if (stale_hold != 0 && pending_q.size() != 0 && pending_q[0].start < horizon) begin
        horizon = pending_q[0].start;
      end
      stale_stamp = BUF_STAMP_W'(horizon - stale_lag);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && item_pop) pop_seen <= 1'b1;
  end

  function automatic void check_word(grp_word_t w);
    longint key;
    if (windows != 0) begin
      check_window_word(w);
      return;
    end
    if (w.seq != SEQ_W'(frame_now)) begin
      $error("word of seq %0d while frame %0d is open (marker %0b)", w.seq, frame_now, w.marker);
      errors++;
      return;
    end
    if (w.marker) begin
      if (now < (frame_now + 1) * FRAME_CYCLES) begin
        $error("marker of frame %0d at count %0d, before the frame end", frame_now, now);
        errors++;
      end
      if (frame_hits.exists(frame_now) && frame_hits[frame_now] != 0) begin
        $error("marker of frame %0d with %0d hits still missing", frame_now, frame_hits[frame_now]);
        errors++;
      end
      if (now - (frame_now + 1) * FRAME_CYCLES > worst_mark) begin
        worst_mark = now - (frame_now + 1) * FRAME_CYCLES;
      end
      if (mark_bound != 0 && now > (frame_now + 1) * FRAME_CYCLES + mark_bound) begin
        $error("marker of frame %0d at count %0d, later than %0d cycles after its end", frame_now,
               now, mark_bound);
        errors++;
      end
      frame_hits.delete(frame_now);
      for (int ch = 0; ch < CHANNELS; ch++) expected_q.delete(frame_now * 64 + channel_id[ch]);
      frame_now++;
      markers_checked++;
      return;
    end
    key = frame_now * 64 + w.channel;
    if (!expected_q.exists(key) || expected_q[key].size() == 0) begin
      $error("unexpected hit of channel %0d in frame %0d: %p", w.channel, frame_now, w);
      errors++;
      return;
    end
    if (expected_q[key][0] !== w) begin
      $error("frame %0d channel %0d: got %p, expected %p", frame_now, w.channel, w,
             expected_q[key][0]);
      errors++;
    end
    void'(expected_q[key].pop_front());
    frame_hits[frame_now]--;
    hits_checked++;
  endfunction

  // Oldest stamp still upstream of the buffer, after this cycle's hit
  function automatic longint upstream_oldest();
    longint oldest = now;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (pulse_open[ch] && pulse_stamp[ch] < oldest) oldest = pulse_stamp[ch];
      if (front_q[ch].size() != 0 && front_q[ch][0].stamp < oldest) oldest = front_q[ch][0].stamp;
      if (fifo_q[ch].size() != 0 && fifo_q[ch][0].stamp < oldest) oldest = fifo_q[ch][0].stamp;
    end
    foreach (lookup_q[i]) begin
      if (lookup_q[i].stamp < oldest) oldest = lookup_q[i].stamp;
    end
    foreach (hold_slot[i]) begin
      if (hold_slot[i].used && hold_slot[i].stamp < oldest) oldest = hold_slot[i].stamp;
    end
    return oldest;
  endfunction

  // A held entry whose time has come waits for the buffer port, and the
  // group takes no record into the lookup meanwhile.
  function automatic bit entry_waiting();
    foreach (hold_slot[i]) begin
      if (hold_slot[i].used && hold_slot[i].due <= now) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Takes a hit off the lookup output into a held entry, and tells whether
  // it did.
  function automatic bit hold_take(record_t rec);
    int free_slot = -1;
    int open_slot = -1;
    foreach (hold_slot[i]) begin
      if (!hold_slot[i].used && free_slot < 0) free_slot = i;
      if (hold_slot[i].used && hold_slot[i].due > now && open_slot < 0) open_slot = i;
    end
    if (open_slot >= 0 && $urandom_range(999) < merge_permille) begin
      if (rec.stamp < hold_slot[open_slot].stamp) begin
        hold_slot[open_slot].stamp = rec.stamp;
        hold_slot[open_slot].hit   = rec.hit;
      end
      entries_merged++;
      return 1'b1;
    end
    if (free_slot < 0) return 1'b0;
    hold_slot[free_slot].used  = 1'b1;
    hold_slot[free_slot].stamp = rec.stamp;
    hold_slot[free_slot].hit   = rec.hit;
    hold_slot[free_slot].due   = now + $urandom_range(hold_max, 1);
    held++;
    entries_held++;
    return 1'b1;
  endfunction

  function automatic void write_entry();
    foreach (hold_slot[i]) begin
      if (hold_slot[i].used && hold_slot[i].due <= now) begin
        hit_valid = 1'b1;
        hit = hold_slot[i].hit;
        model_present(hold_slot[i].hit, hold_slot[i].stamp);
        hold_slot[i].used = 1'b0;
        entries_written++;
        return;
      end
    end
  endfunction

  // One cycle of the hit source, driven between clock edges
  task automatic source_cycle(bit traffic);
    int      rate;
    record_t rec;
    longint  phase;

    // Front end
    phase = now % FRAME_CYCLES;
    rate  = rate_permille;
    if (edge_burst != 0 && (phase < 16 || phase >= FRAME_CYCLES - 16)) rate = 400;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (pulse_open[ch] && now >= pulse_end[ch]) begin
        rec.stamp = pulse_stamp[ch];
        rec.hit   = make_hit(ch, pulse_stamp[ch]);
        rec.due   = now + fe_latency;
        front_q[ch].push_back(rec);
        pulse_open[ch] = 1'b0;
      end
      if (traffic && !pulse_open[ch] && $urandom_range(999) < rate) begin
        pulse_open[ch]  = 1'b1;
        pulse_stamp[ch] = now;
        pulse_end[ch]   = channel_tot[ch] ? now + $urandom_range(TOT_MAX_LIMIT) : now;
      end
      while (front_q[ch].size() != 0 && front_q[ch][0].due <= now) begin
        fifo_q[ch].push_back(front_q[ch].pop_front());
      end
    end

    // Arbiter with the age limit
    for (int ch = 0; ch < CHANNELS; ch++) begin
      while (fifo_q[ch].size() != 0 && now - fifo_q[ch][0].stamp >= AGE_DROP) begin
        void'(fifo_q[ch].pop_front());
        age_drops++;
      end
    end
    // A record that the blocked buffer could only take after the oldest held
    // window's end is dropped, as the group drops it.
    if (!ready && blocked && blocked_drop != 0) begin
      for (int i = 0; i < CHANNELS; i++) begin
        int ch = (rr_next + i) % CHANNELS;
        if (fifo_q[ch].size() != 0 && $signed(
                STAMP_W'(fifo_q[ch][0].stamp) - blocked_stop
            ) < 0) begin
          void'(fifo_q[ch].pop_front());
          blocked_drops++;
          rr_next = (ch + 1) % CHANNELS;
          break;
        end
      end
    end
    if (ready && !entry_waiting()) begin
      for (int i = 0; i < CHANNELS; i++) begin
        int ch = (rr_next + i) % CHANNELS;
        if (fifo_q[ch].size() != 0) begin
          rec = fifo_q[ch].pop_front();
          rec.due = now + lookup_latency;
          lookup_q.push_back(rec);
          rr_next = (ch + 1) % CHANNELS;
          break;
        end
      end
    end

    // Lookup output and held entries. The held count covers the slot that
    // takes a hit in this cycle and the entry written in it.
    hit_valid = 1'b0;
    hit = make_hit(0, longint'($urandom));
    held = '0;
    foreach (hold_slot[i]) held += 3'(hold_slot[i].used);
    if (lookup_q.size() != 0 && lookup_q[0].due <= now) begin
      rec = lookup_q.pop_front();
      if (!(hold_permille != 0 && $urandom_range(999) < hold_permille && hold_take(rec))) begin
        hit_valid = 1'b1;
        hit = rec.hit;
        model_present(rec.hit, rec.stamp);
      end
    end
    if (!hit_valid) write_entry();
    if (held != 0 && !ready) held_full_cycles++;

    // Oldest stamp, optionally stale
    for (int i = HISTORY - 1; i > 0; i--) oldest_history[i] = oldest_history[i-1];
    oldest_history[0] = upstream_oldest();
    oldest_stamp = oldest_history[oldest_lag][STAMP_W-1:0];
  endtask

  task automatic sink_cycle(bit traffic);
    if (traffic && stall_left == 0 && stall_permille != 0 && $urandom_range(
            999
        ) < stall_permille) begin
      stall_left = $urandom_range(stall_max, stall_max / 4);
    end
    if (stall_left != 0) begin
      stall_left--;
      word_ready = 1'b0;
    end else begin
      word_ready = !traffic || ($urandom_range(99) < ready_pct);
    end
    if (word_valid && word_ready) check_word(group_word(word));
  endtask

  // STIMULUS
  longint reset_at    [$];
  longint drain_start;
  longint drain_frame;
  bit     traffic;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("rate=%d", rate_permille));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("stall=%d", stall_permille));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("tot=%d", tot_channels));
    void'($value$plusargs("edge_burst=%d", edge_burst));
    void'($value$plusargs("lat=%d", lookup_latency));
    void'($value$plusargs("lag=%d", oldest_lag));
    void'($value$plusargs("fe=%d", fe_latency));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("first_hit=%d", first_hit));
    void'($value$plusargs("mark_bound=%d", mark_bound));
    void'($value$plusargs("expect_full=%d", expect_full));
    void'($value$plusargs("min_hits=%d", min_hits));
    void'($value$plusargs("quiet=%d", quiet));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    void'($value$plusargs("lossless=%d", lossless));
    void'($value$plusargs("windows=%d", windows));
    void'($value$plusargs("trig_lat=%d", trig_lat));
    void'($value$plusargs("trig_win=%d", trig_win));
    void'($value$plusargs("trig_rate=%d", trig_rate));
    void'($value$plusargs("trig_gap=%d", trig_gap));
    void'($value$plusargs("count_start=%d", count_start));
    void'($value$plusargs("never_full=%d", never_full));
    void'($value$plusargs("stale_hold=%d", stale_hold));
    void'($value$plusargs("stale_lag=%d", stale_lag));
    void'($value$plusargs("trig_burst=%d", trig_burst));
    void'($value$plusargs("blocked_drop=%d", blocked_drop));
    void'($value$plusargs("expect_blocked=%d", expect_blocked));
    void'($value$plusargs("clusters=%d", cluster_permille));
    void'($value$plusargs("hold=%d", hold_permille));
    void'($value$plusargs("merge=%d", merge_permille));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("min_entries=%d", min_entries));
    if (windows != 0 && (resets != 0 || reset_cycle != 0)) begin
      $fatal(1, "window runs take no resets");
    end
    if (lookup_latency < 1 || lookup_latency > LOOKUP_SLOTS || oldest_lag >= HISTORY) begin
      $fatal(1, "bad settings: lat %0d lag %0d", lookup_latency, oldest_lag);
    end

    begin
      static int base = $urandom_range(7) * CHANNELS;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        channel_id[ch]  = CHAN_W'(base + ch);
        channel_tot[ch] = (ch < tot_channels);
      end
    end
    for (int i = 1; i <= resets; i++) begin
      reset_at.push_back(longint'(cycles) * i / (resets + 1) + $urandom_range(FRAME_CYCLES));
    end
    if (reset_cycle != 0) begin
      reset_at.push_back(longint'(reset_cycle));
      reset_at.sort();
    end

    // Reset from an unknown state
    rst_n = 1'b0;
    count = '0;
    hit_valid = 1'b0;
    hit = make_hit(0, longint'($urandom));
    held = '0;
    oldest_stamp = '0;
    word_ready = 1'b0;
    item_valid = 1'b0;
    item = '0;
    stale_valid = 1'b0;
    stale_stamp = '0;
    window_valid = 1'b0;
    window_start = '0;
    window_stop = '0;
    pop_seen = 1'b0;
    token_sent = (windows == 0);
    clear_model();
    now   = (windows != 0) ? count_start : 0;
    count = COUNT_W'(now);
    total = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Traffic, resets and drain
    drain_start = -1;
    forever begin
      traffic = (total < cycles) && (total >= longint'(quiet));

      if (reset_at.size() != 0 && total >= reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        hit_valid = 1'b0;
        held = '0;
        word_ready = 1'b1;
        count = '0;
        oldest_stamp = '0;
        repeat ($urandom_range(
            8, 1
        )) begin
          @(negedge clk);
          total++;
          if (ready !== 1'b0 || word_valid !== 1'b0) begin
            $error("ready or word valid high during reset");
            errors++;
          end
        end
        foreach (frame_hits[f]) hits_cut += frame_hits[f];
        clear_model();
        now   = 0;
        rst_n = 1'b1;
        $display("reset at cycle %0d", total);
      end

      count = COUNT_W'(now);
      if (ready === 1'b0 && total > 16) ready_low_cycles++;
      if (windows != 0) window_cycle(traffic);
      sink_cycle(traffic);
      source_cycle(traffic);
      if (now == 0 && first_hit != 0 && traffic) begin
        hit_valid = 1'b1;
        hit = make_hit(0, 0);
        model_present(hit, 0);
      end

      if (total >= longint'(cycles) && drain_start < 0) begin
        drain_start = now;
        drain_frame = (now + 2 * TOT_MAX_LIMIT + 64) / FRAME_CYCLES + 1;
      end
      if (windows == 0 && drain_start >= 0 && frame_now > drain_frame) break;
      if (windows != 0 && drain_start >= 0 && open_q.size() == 0) break;
      if (drain_start >= 0 && now - drain_start > 8 * FRAME_CYCLES + 2 * stall_max) begin
        $fatal(1, "watchdog: frame %0d or window %0d still open at count %0d", frame_now,
               windows_checked, now);
      end

      @(negedge clk);
      now++;
      total++;
    end

    // Final checks
    foreach (frame_hits[f]) begin
      if (frame_hits[f] != 0) begin
        $error("frame %0d ended the run with %0d hits unsent", f, frame_hits[f]);
        errors++;
      end
    end
    if (lossless != 0 && age_drops != 0) begin
      $error("%0d hits aged out in a lossless run", age_drops);
      errors++;
    end
    foreach (hold_slot[i]) begin
      if (hold_slot[i].used) begin
        $error("held entry of stamp %0d never written", hold_slot[i].stamp);
        errors++;
      end
    end
    if (hold_permille != 0) begin
      $display("entries held %0d, written %0d, hits merged %0d, held at a full buffer %0d cycles",
               entries_held, entries_written, entries_merged, held_full_cycles);
    end
    if (expect_full != 0 && hold_permille != 0 && held_full_cycles == 0) begin
      $error("no entry was held while the buffer refused records");
      errors++;
    end
    if (entries_written < min_entries) begin
      $error("%0d held entries written, at least %0d expected", entries_written, min_entries);
      errors++;
    end
    if (expect_blocked != 0 && blocked_drops == 0) begin
      $error("no record was dropped at a blocked buffer");
      errors++;
    end
    if (expect_full != 0 && ready_low_cycles == 0) begin
      $error("the buffer never filled");
      errors++;
    end
    if (windows != 0) begin
      $display("windows %0d made, %0d checked, %0d hit words checked of %0d hits presented",
               windows_made, windows_checked, window_words, hits_sent);
      if (windows_checked != windows_made || window_words != window_hits) begin
        $error("windows %0d of %0d checked, %0d words against %0d expected", windows_checked,
               windows_made, window_words, window_hits);
        errors++;
      end
      if (never_full != 0 && ready_low_cycles != 0) begin
        $error("the buffer refused hits for %0d cycles in a run that must not fill it",
               ready_low_cycles);
        errors++;
      end
      hits_checked = window_words;
      hits_sent = hits_checked;
    end
    $display("hits sent %0d, checked %0d, cut by reset %0d, markers %0d", hits_sent, hits_checked,
             hits_cut, markers_checked);
    $display("age drops %0d, blocked drops %0d, ready low %0d cycles", age_drops, blocked_drops,
             ready_low_cycles);
    if (hits_sent != hits_checked + hits_cut) begin
      $error("%0d hits sent, %0d checked and %0d cut by reset", hits_sent, hits_checked, hits_cut);
      errors++;
    end
    $display("latest marker %0d cycles after its frame end", worst_mark);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (markers_checked < 2 || hits_checked < min_hits) begin
      $fatal(1, "too little checked: %0d hits, %0d markers", hits_checked, markers_checked);
    end
    $display("TB PASS");
    $finish;
  end

endmodule
