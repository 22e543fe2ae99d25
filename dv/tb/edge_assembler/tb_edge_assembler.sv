// Edge assembler and coarse timer against a behavioural delay line.
module tb_edge_assembler;

  import tw_pkg::*;

  // LINE AND CLOCK
  localparam int NUM_TAPS = 384;
  localparam real PERIOD_PS = 1739.0;
  localparam real MEAN_BIN_PS = 6.5;
  localparam real WIDE_BIN_PS = 2.4 * MEAN_BIN_PS;
  localparam int META_TAPS = 2;  // an edge this near tap 0 may resolve to the old level
  localparam real MIN_SEP_PS = 400.0;  // keeps consecutive edges in different segments
  localparam real FOLD_LIMIT_PS = 60.0;
  localparam int PIPE = ENC_LATENCY + SNAP_TO_CYCLE;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic     [COUNT_W-1:0] count;
  logic                   frame_last;
  enc_out_t               enc;
  fe_cfg_t                cfg;
  logic     [        1:0] rec_valid;
  fe_rec_t  [        1:0] rec;
  logic                   tot_open;
  logic     [STAMP_W-1:0] tot_stamp;
  logic                   enc_err;
  logic                   rec_drop;
  logic                   drop_wait;
  lead_flags_t            lead;
  logic                   lead_cluster;

  tw_coarse_timer u_timer (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_mode (1'b0),
      .o_count     (count),
      .o_frame_last(frame_last)
  );

  // The assembler takes the count a cycle late, as its group's copy gives
  // it. The copy is computed rather than registered, because a process added
  // here would reseed the bench's later processes and change the stimulus.
  logic [STAMP_W-1:0] count_copy;

  assign count_copy = count[STAMP_W-1:0] - 1'b1;

  tw_edge_assembler u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_count       (count_copy),
      .i_enc         (enc),
      .i_cfg         (cfg),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_tot_open    (tot_open),
      .o_tot_stamp   (tot_stamp),
      .o_enc_err     (enc_err),
      .o_rec_drop    (rec_drop),
      .o_drop_wait   (drop_wait),
      .o_lead        (lead),
      .o_lead_cluster(lead_cluster)
  );

  // BEHAVIOURAL LINE
  // Bins get wider toward tap 0 and carry noise and a few wide bins, so the
  // image distance S differs from the period length from tap 0 by several taps.
  real bin_ps[NUM_TAPS];
  real cum_ps[NUM_TAPS+1];
  int period_taps;  // taps in one period when set, else the mean bin decides

  task automatic build_line();
    real wide_total;
    real narrow_total;
    real scale;
    int wide_taps[5] = '{3, 71, 150, 233, 340};
    narrow_total = 0.0;
    for (int i = 0; i < NUM_TAPS; i++) begin
      bin_ps[i] = 1.05 - 0.1 * real'(i) / real'(NUM_TAPS) + 0.3 * (real'($urandom % 1000) / 1000.0 - 0.5);
      narrow_total += bin_ps[i];
    end
    wide_total = 0.0;
    foreach (wide_taps[k]) begin
      narrow_total -= bin_ps[wide_taps[k]];
      bin_ps[wide_taps[k]] = WIDE_BIN_PS;
      wide_total += WIDE_BIN_PS;
    end
    scale = (MEAN_BIN_PS * NUM_TAPS - wide_total) / narrow_total;
    foreach (bin_ps[i]) begin
      if (bin_ps[i] != WIDE_BIN_PS) bin_ps[i] = bin_ps[i] * scale;
    end
    cum_ps[0] = 0.0;
    for (int i = 0; i < NUM_TAPS; i++) cum_ps[i+1] = cum_ps[i] + bin_ps[i];

    // Shorter line: one period ends in the middle of tap period_taps
    if (period_taps > 0) begin
      scale = PERIOD_PS / (cum_ps[period_taps] + 0.5 * bin_ps[period_taps]);
      foreach (bin_ps[i]) bin_ps[i] = bin_ps[i] * scale;
      for (int i = 0; i < NUM_TAPS; i++) cum_ps[i+1] = cum_ps[i] + bin_ps[i];
    end
  endtask

  // Taps that have switched after the edge travelled this long
  function automatic int taps_after(real elapsed);
    int low = 0;
    int high = NUM_TAPS;
    if (elapsed < cum_ps[1]) return 0;
    while (low < high) begin
      int mid = (low + high + 1) / 2;
      if (cum_ps[mid] <= elapsed) low = mid;
      else high = mid - 1;
    end
    return low;
  endfunction

  // HIT SIGNAL
  typedef struct {
    real    t;           // absolute time in ps
    bit     rise;
    bit     meta;
    bit     seen;        // visible in the previous snapshot
    longint first_snap;
  } hit_edge_t;

  hit_edge_t edges                                            [$];
  bit        base_level;  // level before the oldest edge kept
  bit        last_level;
  real       last_edge_t;
  real       before_last_edge_t;

  task automatic add_edge(real t, bit meta);
    hit_edge_t edge_new;
    if (t <= last_edge_t) $fatal(1, "edges out of order at %0.1f ps", t);
    edge_new.t = t;
    edge_new.rise = !last_level;
    edge_new.meta = meta;
    edge_new.seen = 1'b0;
    edge_new.first_snap = -1;
    edges.push_back(edge_new);
    last_level = !last_level;
    before_last_edge_t = last_edge_t;
    last_edge_t = t;
  endtask

  // Places an edge in snapshot cycle b so that it is first seen at the given tap
  task automatic add_edge_at_tap(longint b, int tap, bit meta);
    real elapsed;
    elapsed = cum_ps[tap] + 0.5 * bin_ps[tap];
    add_edge(real'(b + 1) * PERIOD_PS - elapsed, meta);
  endtask

  // CONFIGURATION AND TIME
  fe_cfg_t               cfg_now;
  fe_cfg_t               cfg_prev;
  bit                    prev_enabled;
  longint                abs_cycle;
  longint                reset_cycle;  // cycle in which the count is zero
  int                    count_expect;
  bit                    reset_next;
  int                    errors;
  int                    checks;
  int                    records_seen;
  int                    late_seen;
  int                    orphans_seen;
  int                    overflows_seen;
  int                    pulses_seen;
  int                    err_pulses_seen;
  int                    lost_expected;  // records the model finds no port for
  int                    lost_seen;
  int                    crowded_seen;  // snapshots with more than two new edges
  int                    code_low;  // records with codes in [code_low, code_high] are counted
  int                    code_high;
  int                    codes_in_range;
  int                    lead_records;
  int                    lead_flags_seen;  // rising edges flagged with the cluster bit
  int                    waiting_seen;  // records with .cluster, on the ports or dropped
  int                    drop_waits_seen;
  int                    flags_open;  // flagged rising edges whose record is still due

  // TRAFFIC CONTROL
  int                    err_rate;  // one encoder error per this many snapshots, 0 for none
  int                    edge_rate;  // one edge per this many cycles on average
  bit                    random_traffic;
  bit                    in_reset;

  // REFERENCE STATE
  bit                    hist_level;
  int                    prev_new_count;
  int                    prev_new_pos;
  bit                    p0_measured;
  int                    p0_acc;
  bit                    after_reset;
  bit                    pulse_open;
  logic    [STAMP_W-1:0] lead_stamp;
  logic    [ CODE_W-1:0] lead_code;
  bit                    lead_err;
  res_e                  lead_res;
  walk_sel_t             lead_walk;
  bit                    lead_cluster_model;
  real                   lead_t;
  bit                    drop_fall;

  typedef struct {
    fe_rec_t rec;
    real     t_lead;
    real     t_trail;
  } exp_record_t;

  typedef struct {
    exp_record_t        recs[$];
    bit                 err;
    int                 lost;
    bit                 lost_waits;  // a lost record has .cluster
    bit                 tot_open;
    logic [STAMP_W-1:0] tot_oldest;
  } exp_cycle_t;

  // Leading-edge flags of a snapshot, a cycle ahead of its records
  typedef struct {
    lead_flags_t flags;
    bit          cluster;
  } exp_lead_t;

  exp_cycle_t expected[longint];
  exp_lead_t  expected_lead[longint];

  function automatic logic [STAMP_W-1:0] stamp_of(longint b);
    return STAMP_W'(b - reset_cycle);
  endfunction

  // SNAPSHOT AND REFERENCE MODEL
  task automatic snapshot_and_expect(longint b, longint out_cycle);
    real                       capture;
    int                        vis_pos  [$];
    int                        vis_index[$];
    int                        new_index[$];
    int                        new_pos  [$];
    bit                        level;
    bit                        snap_err;
    bit                        orphan;
    bit                        restart;
    bit                        enabled;
    int                        p0;
    exp_cycle_t                out;
    exp_lead_t                 lead_out;
    exp_record_t               cand     [$];
    logic        [STAMP_W-1:0] e_stamp;

    capture = real'(b + 1) * PERIOD_PS;
    enabled = cfg_now.enable;
    e_stamp = stamp_of(b);

    // Old edges leave the model
    while (edges.size() > 0 && capture - edges[0].t > 3.0 * PERIOD_PS) begin
      base_level = edges[0].rise;
      void'(edges.pop_front());
    end

    // Visible transitions, newest first
    level = base_level;
    for (int i = 0; i < edges.size(); i++) begin
      int pos;
      if (edges[i].t >= capture) break;
      pos = taps_after(capture - edges[i].t);
      if (edges[i].meta && pos <= META_TAPS && edges[i].first_snap < 0) pos = 0;
      if (pos >= 1) level = edges[i].rise;
      if (cfg_now.res == RES_HALF) pos = pos + (pos & 1);
      if (pos >= 1 && pos < NUM_TAPS) begin
        vis_pos.push_front(pos);
        vis_index.push_front(i);
      end
    end

    // Encoder output
    enc = '0;
    snap_err = 1'b0;
    if (enabled) begin
      enc.level = level;
      for (int k = 0; k < 2 && k < vis_pos.size(); k++) begin
        enc.found[k] = 1'b1;
        enc.pos[k]   = CODE_W'(vis_pos[k]);
        enc.rise[k]  = edges[vis_index[k]].rise;
      end
      enc.more = vis_pos.size() > 2;
      if (err_rate > 0 && ($urandom % err_rate) == 0) enc.err = 1'b1;
      snap_err = enc.err;
    end
    cfg = cfg_now;

    // New edges: visible now and not in the previous snapshot, or every
    // visible one in the first snapshot after enable
    for (int k = vis_index.size() - 1; k >= 0; k--) begin
      int i = vis_index[k];
      if (enabled && (!prev_enabled || !edges[i].seen)) begin
        new_index.push_back(i);
        new_pos.push_back(vis_pos[k]);
      end
    end
    foreach (edges[i]) begin
      edges[i].seen = 1'b0;
      if (edges[i].first_snap < 0 && edges[i].t < capture && taps_after(
              capture - edges[i].t
          ) >= 1) begin
        edges[i].first_snap = b;
      end
    end
    foreach (vis_index[k]) edges[vis_index[k]].seen = 1'b1;
    if (new_index.size() > 2) begin
      snap_err = 1'b1;
      crowded_seen++;
      while (new_index.size() > 2) begin
        void'(new_index.pop_front());
        void'(new_pos.pop_front());
      end
    end

    // P0 state: restart on reset, resolution or span change
    restart = after_reset || cfg_now.tdl_span != cfg_prev.tdl_span || cfg_now.res != cfg_prev.res;
    if (restart) p0_measured = 1'b0;
    p0 = p0_acc >> 2;

    // Edges of this snapshot, older first, with coarse correction
    lead_out.flags = '0;
    lead_out.cluster = cfg_now.cluster;
    begin
      exp_record_t edge_list[$];
      bit rises[$];
      foreach (new_index[k]) begin
        exp_record_t item;
        bit late;
        late = p0_measured && !restart && new_pos[k] >= p0;
        item.rec = '0;
        item.rec.stamp = late ? e_stamp - 1'b1 : e_stamp;
        item.rec.code = CODE_W'(late ? new_pos[k] - p0 : new_pos[k]);
        item.t_lead = edges[new_index[k]].t;
        if (late) late_seen++;
        edge_list.push_back(item);
        rises.push_back(edges[new_index[k]].rise);
        if (edges[new_index[k]].rise) begin
          if (late) lead_out.flags.late = 1'b1;
          else lead_out.flags.now = 1'b1;
        end
      end

      // Edge modes
      orphan = 1'b0;
      if (!(enabled && cfg_now.edge_mode == EMODE_TOT)) begin
        if (pulse_open) begin
          cand.push_back(overflow_record(snap_err));
          pulse_open = 1'b0;
        end
        drop_fall = 1'b0;
      end
      foreach (edge_list[k]) begin
        exp_record_t item = edge_list[k];
        item.rec.enc_err = snap_err;
        item.rec.bypass  = cfg_now.bypass;
        item.rec.res     = cfg_now.res;
        item.rec.walk    = cfg_now.walk;
        if (cfg_now.edge_mode != EMODE_TOT) begin
          item.rec.edge_type = rises[k] ? EDGE_LEAD : EDGE_TRAIL;
          item.rec.cluster = rises[k] && cfg_now.cluster;
          if (rises[k] || cfg_now.edge_mode == EMODE_LEAD_TRAIL) cand.push_back(item);
        end else if (rises[k]) begin
          if (pulse_open) cand.push_back(overflow_record(snap_err));
          pulse_open = 1'b1;
          lead_stamp = item.rec.stamp;
          lead_code = item.rec.code;
          lead_err = snap_err;
          lead_res = cfg_now.res;
          lead_walk = cfg_now.walk;
          lead_cluster_model = cfg_now.cluster;
          lead_t = item.t_lead;
          drop_fall = 1'b0;
        end else if (pulse_open) begin
          logic [STAMP_W-1:0] width;
          width = item.rec.stamp - lead_stamp;
          if (width > STAMP_W'(cfg_now.tot_max)) begin
            cand.push_back(overflow_record(snap_err));
          end else begin
            exp_record_t pulse;
            pulse.rec = '0;
            pulse.rec.edge_type = EDGE_TOT;
            pulse.rec.stamp = lead_stamp;
            pulse.rec.code = lead_code;
            pulse.rec.tot_cycles = TOT_CYC_W'(width);
            pulse.rec.trail_code = item.rec.code;
            pulse.rec.enc_err = lead_err | snap_err;
            pulse.rec.bypass = cfg_now.bypass;
            pulse.rec.res = lead_res;
            pulse.rec.walk = lead_walk;
            pulse.rec.cluster = lead_cluster_model;
            pulse.t_lead = lead_t;
            pulse.t_trail = item.t_lead;
            cand.push_back(pulse);
            pulses_seen++;
          end
          pulse_open = 1'b0;
        end else if (drop_fall) begin
          drop_fall = 1'b0;
        end else begin
          orphan = 1'b1;
          orphans_seen++;
        end
      end
      if (enabled && cfg_now.edge_mode == EMODE_TOT && pulse_open &&
          STAMP_W'(e_stamp - lead_stamp) > STAMP_W'(cfg_now.tot_max)) begin
        cand.push_back(overflow_record(snap_err));
        pulse_open = 1'b0;
        drop_fall  = 1'b1;
      end
    end

    // P0 measurement from a lone image of an edge first seen near tap 0
    if (enabled && prev_enabled && !after_reset && !restart && level == hist_level &&
        vis_pos.size() == 1 && !enc.err && prev_new_count == 1 && vis_pos[0] > prev_new_pos &&
        prev_new_pos <= 2) begin
      int sample = vis_pos[0] - prev_new_pos;
      if (!p0_measured) p0_acc = 4 * sample + 2;
      else p0_acc = p0_acc - (p0_acc >> 2) + sample;
      p0_measured = 1'b1;
    end
    hist_level = level;
    prev_new_count = enabled ? new_index.size() : 0;
    prev_new_pos = (new_pos.size() > 0) ? new_pos[new_pos.size()-1] : 0;
    prev_enabled = enabled;
    cfg_prev = cfg_now;
    after_reset = 1'b0;

    // Expected outputs of this snapshot
    // A record beyond the two ports is lost, not an encoder error.
    out.err = snap_err || orphan;
    out.lost = 0;
    out.lost_waits = 1'b0;
    while (cand.size() > 2) begin
      if (cand.pop_back().rec.cluster) out.lost_waits = 1'b1;
      out.lost++;
    end
    out.recs = cand;
    out.tot_open = pulse_open;
    out.tot_oldest = lead_stamp;
    for (int k = cand.size() - 1; k >= 0; k--) begin
      if (cand[k].rec.edge_type == EDGE_TOT) begin
        out.tot_open   = 1'b1;
        out.tot_oldest = cand[k].rec.stamp;
      end
    end
    expected[out_cycle] = out;
    if (lead_out.flags != '0) expected_lead[out_cycle-1] = lead_out;
  endtask

  function automatic exp_record_t overflow_record(bit snap_err);
    exp_record_t pulse;
    pulse.rec = '0;
    pulse.rec.edge_type = EDGE_TOT;
    pulse.rec.stamp = lead_stamp;
    pulse.rec.code = lead_code;
    pulse.rec.tot_cycles = cfg_now.tot_max;
    pulse.rec.tot_ovf = 1'b1;
    pulse.rec.enc_err = lead_err | snap_err;
    pulse.rec.bypass = cfg_now.bypass;
    pulse.rec.res = lead_res;
    pulse.rec.walk = lead_walk;
    pulse.rec.cluster = lead_cluster_model;
    pulse.t_lead = lead_t;
    pulse.t_trail = -1.0;
    overflows_seen++;
    return pulse;
  endfunction

  // OUTPUT CHECK
  function automatic real record_time(logic [STAMP_W-1:0] stamp, int code);
    longint cycle;
    cycle = reset_cycle + longint'(stamp);
    while (cycle > abs_cycle) cycle -= 2 ** STAMP_W;
    return real'(cycle + 1) * PERIOD_PS - (cum_ps[code] + 0.5 * bin_ps[code]);
  endfunction

  task automatic check_outputs();
    exp_cycle_t want;
    exp_lead_t want_lead;
    int n;
    if (expected.exists(abs_cycle)) begin
      want = expected[abs_cycle];
      expected.delete(abs_cycle);
    end else begin
      want.err = 1'b0;
      want.lost = 0;
      want.lost_waits = 1'b0;
      want.tot_open = 1'b0;
      want.tot_oldest = '0;
    end
    want_lead.flags = '0;
    want_lead.cluster = 1'b0;
    if (expected_lead.exists(abs_cycle)) begin
      want_lead = expected_lead[abs_cycle];
      expected_lead.delete(abs_cycle);
    end
    n = want.recs.size();
    checks++;
    if (rec_valid != ((n == 0) ? 2'b00 : (n == 1) ? 2'b01 : 2'b11)) begin
      $error("cycle %0d: valid %b, expected %0d records", abs_cycle, rec_valid, n);
      errors++;
    end
    for (int k = 0; k < n && k < 2; k++) begin
      if (rec_valid[k] && rec[k] != want.recs[k].rec) begin
        $error(
            "cycle %0d slot %0d: got type %0d stamp %0d code %0d tot %0d trail %0d err %b ovf %b byp %b res %0d wait %b, expected type %0d stamp %0d code %0d tot %0d trail %0d err %b ovf %b byp %b res %0d wait %b",
            abs_cycle, k, rec[k].edge_type, rec[k].stamp, rec[k].code, rec[k].tot_cycles,
            rec[k].trail_code, rec[k].enc_err, rec[k].tot_ovf, rec[k].bypass, rec[k].res,
            rec[k].cluster, want.recs[k].rec.edge_type, want.recs[k].rec.stamp,
            want.recs[k].rec.code, want.recs[k].rec.tot_cycles, want.recs[k].rec.trail_code,
            want.recs[k].rec.enc_err, want.recs[k].rec.tot_ovf, want.recs[k].rec.bypass,
            want.recs[k].rec.res, want.recs[k].rec.cluster);
        errors++;
      end else if (rec_valid[k]) begin
        real error_ps;
        records_seen++;
        if (int'(rec[k].code) >= code_low && int'(rec[k].code) <= code_high) codes_in_range++;
        if (rec[k].edge_type == EDGE_LEAD) lead_records++;
        error_ps = record_time(rec[k].stamp, rec[k].code) - want.recs[k].t_lead;
        if (error_ps > FOLD_LIMIT_PS || error_ps < -FOLD_LIMIT_PS) begin
          $error("cycle %0d slot %0d: reported time off by %0.1f ps (fold)", abs_cycle, k,
                 error_ps);
          errors++;
        end
        if (rec[k].edge_type == EDGE_TOT && !rec[k].tot_ovf) begin
          error_ps = record_time(rec[k].stamp + STAMP_W'(rec[k].tot_cycles), rec[k].trail_code) -
              want.recs[k].t_trail;
          if (error_ps > FOLD_LIMIT_PS || error_ps < -FOLD_LIMIT_PS) begin
            $error("cycle %0d slot %0d: trailing time off by %0.1f ps", abs_cycle, k, error_ps);
            errors++;
          end
        end
      end
    end
    if (enc_err != want.err) begin
      $error("cycle %0d: enc_err %b, expected %b", abs_cycle, enc_err, want.err);
      errors++;
    end
    if (enc_err) err_pulses_seen++;
    if (want.lost > 1) begin
      $error("cycle %0d: model drops %0d records, the port counts one", abs_cycle, want.lost);
      errors++;
    end
    if (rec_drop != (want.lost != 0)) begin
      $error("cycle %0d: rec_drop %b, expected %0d records lost", abs_cycle, rec_drop, want.lost);
      errors++;
    end
    if (rec_drop) lost_seen++;
    lost_expected += want.lost;

    // Leading-edge flags and the records that wait for a decision
    if (lead != want_lead.flags) begin
      $error("cycle %0d: lead flags %b, expected %b", abs_cycle, lead, want_lead.flags);
      errors++;
    end else if (lead != '0 && lead_cluster != want_lead.cluster) begin
      $error("cycle %0d: lead cluster bit %b, expected %b", abs_cycle, lead_cluster,
             want_lead.cluster);
      errors++;
    end
    if (drop_wait != want.lost_waits) begin
      $error("cycle %0d: drop_wait %b, expected %b", abs_cycle, drop_wait, want.lost_waits);
      errors++;
    end
    for (int k = 0; k < 2; k++) begin
      if (rec_valid[k] && rec[k].cluster) begin
        waiting_seen++;
        flags_open--;
      end
    end
    if (drop_wait) begin
      drop_waits_seen++;
      waiting_seen++;
      flags_open--;
    end
    if (flags_open < 0) begin
      $error("cycle %0d: more waiting records than flagged rising edges", abs_cycle);
      errors++;
      flags_open = 0;
    end
    if (lead != '0 && lead_cluster) begin
      lead_flags_seen++;
      flags_open++;
    end
    if (flags_open > 2) begin
      $error("cycle %0d: %0d flagged rising edges without a record", abs_cycle, flags_open);
      errors++;
    end

    if (tot_open != want.tot_open) begin
      $error("cycle %0d: tot_open %b, expected %b", abs_cycle, tot_open, want.tot_open);
      errors++;
    end else if (tot_open && STAMP_W'(want.tot_oldest - tot_stamp) >= STAMP_W'(2 ** (STAMP_W - 1))) begin
      $error("cycle %0d: tot_stamp %0d later than open pulse %0d", abs_cycle, tot_stamp,
             want.tot_oldest);
      errors++;
    end
    if (count != COUNT_W'(count_expect)) begin
      $error("cycle %0d: count %0d, expected %0d", abs_cycle, count, count_expect);
      errors++;
    end
    if (frame_last != (count_expect % FRAME_CYCLES == FRAME_CYCLES - 1)) begin
      $error("cycle %0d: frame_last %b at count %0d", abs_cycle, frame_last, count_expect);
      errors++;
    end
  endtask

  // CYCLE STEP

  task automatic random_edges(longint b);
    real t;
    real start;
    if (!random_traffic || ($urandom % edge_rate) != 0) return;
    start = real'(b) * PERIOD_PS;
    if ($urandom % 16 == 0) begin
      t = real'(b + 1) * PERIOD_PS - cum_ps[$urandom % 4] - 0.9 * real'($urandom % 1000) / 1000.0 * bin_ps[0];
    end else begin
      t = start + PERIOD_PS * real'($urandom % 10000) / 10000.0;
    end
    if (t - last_edge_t < MIN_SEP_PS || t - before_last_edge_t < PERIOD_PS + 60.0) return;
    add_edge(t, $urandom % 2);
  endtask

  task automatic step();
    longint b;
    @(negedge clk);
    if (!in_reset) check_outputs();
    b = abs_cycle - PIPE;
    random_edges(b);
    if (in_reset) begin
      cfg = cfg_now;
      cfg.enable = 1'b0;
      enc = '0;
    end else begin
      snapshot_and_expect(b, abs_cycle + ASM_LATENCY);
    end
    rst_n = !reset_next;
    in_reset = reset_next;
    abs_cycle++;
    count_expect++;
    if (reset_next) begin
      expected.delete();
      expected_lead.delete();
      flags_open = 0;
      reset_cycle = abs_cycle;
      count_expect = 0;
      after_reset = 1'b1;
      prev_enabled = 1'b0;
      pulse_open = 1'b0;
      drop_fall = 1'b0;
      p0_measured = 1'b0;
    end
  endtask

  task automatic reset_for(int cycles);
    reset_next = 1'b1;
    repeat (cycles) step();
    reset_next = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic longint next_snap();
    return abs_cycle - PIPE;
  endfunction

  // Measures P0 with a few lone edges first seen at tap 1 or 2
  task automatic train_p0(int edges_count);
    for (int k = 0; k < edges_count; k++) begin
      add_edge_at_tap(next_snap() + 1, 1 + (k % 2), 1'b0);
      idle(6);
    end
  endtask

  task automatic add_edge_elapsed(longint b, real elapsed, bit meta);
    add_edge(real'(b + 1) * PERIOD_PS - elapsed, meta);
  endtask

  // IDEAL LINE FIGURES
  int p0_ideal;
  int span_ideal;
  int span_low;
  int span_high;

  task automatic line_figures();
    int total = 0;
    p0_ideal  = taps_after(PERIOD_PS);
    span_low  = NUM_TAPS;
    span_high = 0;
    for (int r = 1; r < 120; r++) begin
      int image = taps_after(cum_ps[r] + 0.5 * bin_ps[r] + PERIOD_PS);
      if (image - r < span_low) span_low = image - r;
      if (image - r > span_high) span_high = image - r;
      total += image - r;
    end
    span_ideal = (total + 59) / 119;
    $display("line: P0 %0d taps, image distance %0d to %0d, mean %0d", p0_ideal, span_low,
             span_high, span_ideal);
  endtask

  // DIRECTED CASES
  task automatic directed();
    int end_tap;

    // Edge at tap 0 before P0 is measured: no correction
    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    add_edge_elapsed(next_snap() + 1, 0.3 * bin_ps[0], 1'b0);
    idle(8);
    add_edge_at_tap(next_snap() + 1, 120, 1'b0);
    idle(8);

    // P0 from edges near tap 0
    train_p0(8);
    if (!p0_measured) $fatal(1, "P0 training did not measure");
    $display("P0 measured %0d", p0_acc >> 2);

    // Late edges: at tap 0 and metastable start taps
    add_edge_elapsed(next_snap() + 1, 0.3 * bin_ps[0], 1'b0);
    idle(6);
    add_edge_at_tap(next_snap() + 1, 1, 1'b1);
    idle(6);
    add_edge_at_tap(next_snap() + 1, 2, 1'b1);
    idle(6);

    // Late edge beside the image of an edge near tap 0: both fall in the
    // image window, only one image is due
    add_edge_at_tap(next_snap() + 1, 8, 1'b0);
    add_edge_elapsed(next_snap() + 1, 0.3 * bin_ps[0], 1'b0);
    idle(6);

    // Image at the end of the line and just beyond it
    end_tap = 0;
    for (int r = 1; r < 200; r++) begin
      if (taps_after(cum_ps[r] + 0.5 * bin_ps[r] + PERIOD_PS) >= NUM_TAPS - 1 && end_tap == 0) begin
        end_tap = r;
      end
    end
    for (int r = end_tap - 2; r <= end_tap + 2; r++) begin
      add_edge_at_tap(next_snap() + 1, r, 1'b0);
      idle(5);
    end

    // Two edges in one period
    add_edge_at_tap(next_snap() + 1, 230, 1'b0);
    add_edge_at_tap(next_snap() + 1, 40, 1'b0);
    idle(6);
    add_edge_at_tap(next_snap() + 1, 250, 1'b0);
    add_edge_at_tap(next_snap() + 1, 3, 1'b0);
    idle(6);

    // Edges along the whole period for the uneven bins
    for (int tap = 3; tap < p0_ideal + 4; tap += 7) begin
      add_edge_at_tap(next_snap() + 1, tap, 1'b0);
      idle(3);
    end

    // LEAD mode drops falling edges
    cfg_now.edge_mode = EMODE_LEAD;
    for (int k = 0; k < 6; k++) begin
      add_edge_at_tap(next_snap() + 1, 30 + 31 * k, 1'b0);
      idle(4);
    end

    // TOT pairs, one within a single period, and every leading record from
    // here on waiting for a cluster decision
    cfg_now.edge_mode = EMODE_TOT;
    cfg_now.tot_max   = 9'd12;
    cfg_now.cluster   = 1'b1;
    idle(4);
    if (last_level) begin
      add_edge_at_tap(next_snap() + 1, 100, 1'b0);
      idle(4);
    end
    for (int k = 0; k < 4; k++) begin
      add_edge_at_tap(next_snap() + 1, 20 + 40 * k, 1'b0);
      idle(2 + k);
      add_edge_at_tap(next_snap() + 1, 200 - 30 * k, 1'b0);
      idle(4);
    end
    add_edge_at_tap(next_snap() + 1, 240, 1'b0);
    add_edge_at_tap(next_snap() + 1, 60, 1'b0);
    idle(5);

    // Width exactly TOT_MAX and one cycle more
    add_edge_at_tap(next_snap() + 1, 100, 1'b0);
    idle(12);
    add_edge_at_tap(next_snap() + 1, 100, 1'b0);
    idle(5);
    add_edge_at_tap(next_snap() + 1, 100, 1'b0);
    idle(13);
    add_edge_at_tap(next_snap() + 1, 100, 1'b0);
    idle(5);

    // Overflow of a long pulse, its trailing edge dropped silently
    add_edge_at_tap(next_snap() + 1, 50, 1'b0);
    idle(40);
    add_edge_at_tap(next_snap() + 1, 50, 1'b0);
    idle(6);

    // Orphan trailing edge: pulse opened in LEAD_TRAIL, closed in TOT
    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    add_edge_at_tap(next_snap() + 1, 150, 1'b0);
    idle(1);
    cfg_now.edge_mode = EMODE_TOT;
    idle(1);
    add_edge_at_tap(next_snap() + 1, 150, 1'b0);
    idle(6);

    // Mode change with a pulse open: TOT to LEAD_TRAIL, edges on both sides
    add_edge_at_tap(next_snap() + 2, 90, 1'b0);
    idle(3);
    add_edge_at_tap(next_snap(), 260, 1'b0);
    add_edge_at_tap(next_snap(), 70, 1'b0);
    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    idle(1);
    cfg_now.edge_mode = EMODE_TOT;
    idle(4);
    add_edge_at_tap(next_snap() + 1, 90, 1'b0);
    idle(6);

    // Disable mid-pulse, then the falling edge while disabled
    if (last_level) begin
      add_edge_at_tap(next_snap() + 1, 100, 1'b0);
      idle(4);
    end
    add_edge_at_tap(next_snap() + 1, 80, 1'b0);
    idle(3);
    cfg_now.enable = 1'b0;
    idle(6);
    add_edge_at_tap(next_snap() + 1, 80, 1'b0);
    idle(10);
    cfg_now.enable = 1'b1;
    idle(4);
    add_edge_at_tap(next_snap() + 1, 120, 1'b0);
    idle(3);
    add_edge_at_tap(next_snap() + 1, 60, 1'b0);
    idle(6);

    // Re-enable with the pulse high: orphan trailing edge
    add_edge_at_tap(next_snap() + 1, 80, 1'b0);
    idle(3);
    cfg_now.enable = 1'b0;
    idle(8);
    cfg_now.enable = 1'b1;
    idle(6);
    add_edge_at_tap(next_snap() + 1, 80, 1'b0);
    idle(6);

    // Disable and enable keep P0: a late edge right after enable
    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    cfg_now.enable = 1'b0;
    idle(20);
    cfg_now.enable = 1'b1;
    idle(3);
    if (!p0_measured) $fatal(1, "P0 lost over disable in the model");
    add_edge_elapsed(next_snap() + 1, 0.2 * bin_ps[0], 1'b0);
    idle(6);

    // Span change: P0 unmeasured until retrained
    cfg_now.tdl_span = cfg_now.tdl_span + 9'd3;
    idle(3);
    add_edge_elapsed(next_snap() + 1, 0.2 * bin_ps[0], 1'b0);
    idle(6);
    train_p0(4);
    add_edge_elapsed(next_snap() + 1, 0.2 * bin_ps[0], 1'b0);
    idle(6);

    // Span far off: lone images outside the window are taken as old
    cfg_now.tdl_span = 9'(span_ideal + 30);
    for (int k = 0; k < 10; k++) begin
      add_edge_at_tap(next_snap() + 1, 10 + 9 * k, 1'b0);
      idle(3);
    end
    cfg_now.tdl_span = 9'(span_ideal);
    idle(3);
    train_p0(4);

    // Half resolution
    cfg_now.res = RES_HALF;
    for (int tap = 1; tap < p0_ideal + 4; tap += 23) begin
      add_edge_at_tap(next_snap() + 1, tap, 1'b0);
      idle(3);
    end
    train_p0(4);
    add_edge_elapsed(next_snap() + 1, 0.2 * bin_ps[0], 1'b0);
    idle(6);
    cfg_now.res = RES_FULL;
    cfg_now.bypass = 1'b1;
    idle(2);

    // Encoder errors
    err_rate = 3;
    for (int k = 0; k < 6; k++) begin
      add_edge_at_tap(next_snap() + 1, 40 + 17 * k, 1'b0);
      idle(3);
    end
    err_rate = 0;
    cfg_now.bypass = 1'b0;
    idle(6);

    // Reset in mid-traffic, access in the first cycle after it
    cfg_now.edge_mode = EMODE_TOT;
    random_traffic = 1'b1;
    edge_rate = 3;
    idle(200);
    reset_for(2);
    idle(200);
    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    idle(200);
    random_traffic = 1'b0;
  endtask

  // SPAN MISMATCH AND QUIET SNAPSHOTS
  // TDL_SPAN is left at 300 on a line of 306 taps a period. Lone images at
  // tap 307 make no record but must still move P0, or edges at codes 300 to
  // 305 are corrected as late by six taps. In LEAD mode the falling edges
  // make no record but must still move the line level, or the next rising
  // edge is taken for an image.
  task automatic span_mismatch();
    int lead_before;
    int rising;

    cfg_now.edge_mode = EMODE_LEAD_TRAIL;
    cfg_now.tdl_span  = 9'd300;
    idle(6);
    train_p0(8);
    if (!p0_measured || (p0_acc >> 2) < 304) begin
      $fatal(1, "model P0 %0d after training, expected about 306", p0_acc >> 2);
    end

    code_low = 300;
    code_high = 305;
    codes_in_range = 0;
    for (int tap = code_low; tap <= code_high; tap++) begin
      add_edge_at_tap(next_snap() + 1, tap, 1'b0);
      idle(6);
    end
    idle(4);
    if (codes_in_range != code_high - code_low + 1) begin
      $error("%0d records with codes %0d to %0d, expected %0d", codes_in_range, code_low,
             code_high, code_high - code_low + 1);
      errors++;
    end
    code_low = NUM_TAPS;

    // Metastable edges near tap 0, first seen beyond P0 and corrected
    for (int k = 0; k < 4; k++) begin
      add_edge_at_tap(next_snap() + 1, 1 + (k % 2), 1'b1);
      idle(6);
    end

    cfg_now.edge_mode = EMODE_LEAD;
    idle(6);
    lead_before = lead_records;
    rising = 0;
    for (int k = 0; k < 16; k++) begin
      if (!last_level) rising++;
      add_edge_at_tap(next_snap() + 1, 40 + 13 * k, 1'b0);
      idle(5);
    end
    idle(4);
    if (lead_records - lead_before != rising) begin
      $error("%0d LEAD records for %0d rising edges", lead_records - lead_before, rising);
      errors++;
    end
  endtask

  // MORE THAN TWO NEW EDGES
  // Each crowd lands in one snapshot after a quiet stretch, so that the
  // previous snapshot has no new edge. A crowd right behind an edge is left
  // out. The image of that edge can hide behind the single "more" flag, and
  // two new edges then explain the snapshot as well as four.
  localparam int CROWD_SEP_TAPS = 36;

  int crowds_placed;

  task automatic add_crowd(longint b, int count);
    int taps[$];
    int gap;
    gap = (p0_ideal - 24) / count;
    if (gap <= CROWD_SEP_TAPS) $fatal(1, "no room for %0d edges in %0d taps", count, p0_ideal);
    for (int k = 0; k < count; k++) begin
      taps.push_front(4 + k * gap + int'($urandom % (gap - CROWD_SEP_TAPS)));
    end
    foreach (taps[k]) add_edge_at_tap(b, taps[k], 1'b0);
    crowds_placed++;
  endtask

  task automatic crowded(int rounds);
    for (int k = 0; k < rounds; k++) begin
      cfg_now.edge_mode = edge_mode_e'(k % 3);
      idle(6);

      // Level unchanged: four or six new edges
      add_crowd(next_snap() + 1, 4 + 2 * ($urandom % 2));
      idle(6);

      // Level changed: three or five new edges
      add_crowd(next_snap() + 1, 3 + 2 * ($urandom % 2));
      idle(6);

      // First snapshot after enable
      cfg_now.enable = 1'b0;
      idle(4);
      cfg_now.enable = 1'b1;
      add_crowd(next_snap(), 3 + ($urandom % 2));
      idle(6);
    end
  endtask

  // RANDOM TRAFFIC
  task automatic random_run(int cycles, bit mixed);
    random_traffic = 1'b1;
    for (int done = 0; done < cycles; done += 50) begin
      if (mixed && $urandom % 20 == 0) begin
        case ($urandom % 8)
          0: cfg_now.enable = !cfg_now.enable;
          1: cfg_now.res = res_e'(!cfg_now.res);
          2: cfg_now.tdl_span = 9'(span_ideal - 2 + $urandom % 5);
          3: cfg_now.bypass = !cfg_now.bypass;
          4: cfg_now.tot_max = 9'($urandom % 64);
          5: reset_for(1 + $urandom % 3);
          6: {cfg_now.cluster, cfg_now.walk} = 3'($urandom % 8);
          default: cfg_now.edge_mode = edge_mode_e'($urandom % 3);
        endcase
        if (!cfg_now.enable && $urandom % 2 == 0) cfg_now.enable = 1'b1;
      end
      idle(50);
    end
    random_traffic = 1'b0;
  endtask

  // QUIET SNAPSHOTS
  // A snapshot without a transition, error or level change, under the
  // configuration of the two before it, must leave the input stage, the
  // tracking state and the held leading edge as they are.
  logic quiet_in;
  logic level_in_r;
  fe_cfg_t cfg_in_r;
  fe_cfg_t cfg_in_rr;
  logic    [3:0] image_window;  // packed copy, as Verilator takes no unpacked array in $stable

  assign image_window = {u_dut.in_window_r[1], u_dut.in_window_r[0]};

  assign quiet_in = (enc.found == '0) && !enc.more && !enc.err && (enc.level == level_in_r) &&
      (cfg == cfg_in_r) && (cfg == cfg_in_rr);

  always @(posedge clk) begin
    if (!rst_n) begin
      level_in_r <= 1'b0;
      cfg_in_r   <= '0;
      cfg_in_rr  <= '0;
    end else begin
      level_in_r <= enc.level;
      cfg_in_r   <= cfg;
      cfg_in_rr  <= cfg_in_r;
    end
  end

  a_quiet_holds_input :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_in |=> $stable(
      u_dut.enc_a
  ) && $stable(
      u_dut.cfg_a
  ) && $stable(
      u_dut.stamp_a
  ) && $stable(
      image_window
  ));

  a_quiet_holds_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_in ##1 rst_n |=> $stable(
      u_dut.level_r
  ) && $stable(
      u_dut.prev_count_r
  ) && $stable(
      u_dut.prev_pos_r
  ) && $stable(
      u_dut.span_acc_r
  ) && $stable(
      u_dut.p0_acc_r
  ) && $stable(
      u_dut.edge_b
  ) && $stable(
      u_dut.tot_max_b
  ));

  a_quiet_holds_lead :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_in ##1 rst_n ##1 rst_n |=> $stable(
      u_dut.lead_r
  ) && $stable(
      u_dut.age_base_r
  ));

  // WATCHDOG
  always @(posedge clk) begin
    if (abs_cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", abs_cycle);
  end

  // MAIN
  string test_name;
  int    cycles;
  int    mode;

  initial begin
    enc = '0;
    cfg = '0;
    errors = 0;
    checks = 0;
    records_seen = 0;
    late_seen = 0;
    orphans_seen = 0;
    overflows_seen = 0;
    pulses_seen = 0;
    err_pulses_seen = 0;
    lost_expected = 0;
    lost_seen = 0;
    crowded_seen = 0;
    crowds_placed = 0;
    code_low = NUM_TAPS;
    code_high = 0;
    codes_in_range = 0;
    lead_records = 0;
    lead_flags_seen = 0;
    waiting_seen = 0;
    drop_waits_seen = 0;
    flags_open = 0;
    period_taps = 0;
    void'($value$plusargs("period_taps=%d", period_taps));
    abs_cycle = 0;
    reset_cycle = 0;
    count_expect = 0;
    reset_next = 1'b0;
    in_reset = 1'b1;
    base_level = 1'b0;
    last_level = 1'b0;
    last_edge_t = -1.0e9;
    before_last_edge_t = -1.0e9;
    p0_acc = 0;
    p0_measured = 1'b0;
    prev_enabled = 1'b0;
    random_traffic = 1'b0;
    err_rate = 0;
    edge_rate = 4;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("mode=%d", mode)) mode = 1;
    void'($value$plusargs("rate=%d", edge_rate));
    void'($value$plusargs("err_rate=%d", err_rate));

    build_line();
    line_figures();
    cfg_now = '0;
    cfg_now.enable = 1'b1;
    cfg_now.edge_mode = edge_mode_e'(mode);
    cfg_now.res = RES_FULL;
    cfg_now.tot_max = 9'd24;
    cfg_now.tdl_span = 9'(span_ideal);
    cfg_prev = cfg_now;
    if ($test$plusargs("half")) cfg_now.res = RES_HALF;
    if ($test$plusargs("cluster")) cfg_now.cluster = 1'b1;

    reset_for(4);
    idle(12);
    if (test_name == "directed") begin
      directed();
    end else if (test_name == "span_mismatch") begin
      span_mismatch();
    end else if (test_name == "crowded") begin
      crowded(cycles / 100);
    end else begin
      random_run(cycles, $test$plusargs("mixed"));
    end
    cfg_now.enable = 1'b0;
    idle(40);

    $display(
        "checked %0d cycles, %0d records (%0d late, %0d pulses, %0d overflows), %0d orphans, %0d error pulses, %0d lost, P0 %0d (%0s)",
        checks, records_seen, late_seen, pulses_seen, overflows_seen, orphans_seen,
        err_pulses_seen, lost_seen, p0_acc >> 2, p0_measured ? "measured" : "unmeasured");
    $display("%0d rising edges flagged for clustering, %0d waiting records (%0d dropped)",
             lead_flags_seen, waiting_seen, drop_waits_seen);
    foreach (expected[cycle]) begin
      if (cycle < abs_cycle || expected[cycle].recs.size() != 0 || expected[cycle].err ||
          expected[cycle].lost != 0) begin
        $error("expected outputs of cycle %0d never checked", cycle);
        errors++;
      end
    end
    foreach (expected_lead[cycle]) begin
      $error("expected lead flags of cycle %0d never checked", cycle);
      errors++;
    end
    if (flags_open != 0) begin
      $error("%0d flagged rising edges left without a record", flags_open);
      errors++;
    end
    if (test_name == "directed" && drop_waits_seen == 0) begin
      $error("no dropped record waited for a decision");
      errors++;
    end
    if ($test$plusargs("cluster") && waiting_seen == 0) begin
      $error("no record waited for a decision");
      errors++;
    end
    if (lost_seen != lost_expected) begin
      $error("%0d records reported lost, the model lost %0d", lost_seen, lost_expected);
      errors++;
    end
    if (test_name == "directed" && lost_expected == 0) begin
      $error("the mode change from TOT to LEAD_TRAIL lost no record");
      errors++;
    end
    if (test_name == "crowded" && (crowds_placed == 0 || crowded_seen != crowds_placed)) begin
      $error("%0d snapshots with more than two new edges, %0d crowds placed", crowded_seen,
             crowds_placed);
      errors++;
    end
    if (records_seen < 20) begin
      $error("only %0d records checked", records_seen);
      errors++;
    end
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

endmodule
