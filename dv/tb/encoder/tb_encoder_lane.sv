// One encoder with its stimulus, reference model and scoreboard.
module tb_encoder_lane #(
    parameter int NUM_TAPS = 384
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors,
    output int   o_holes,
    output int   o_checks
);

  import tw_pkg::*;

  localparam int NUM_SEGS = NUM_TAPS / SEG_TAPS;
  localparam int BUBBLE_MAX = 3;
  localparam int MAX_ERRORS = 10;

  typedef logic [NUM_TAPS-1:0] line_t;

  typedef struct {
    fe_cfg_t  cfg;
    enc_out_t model;
    bit       known_valid;
    enc_out_t known;
    bit       rst_n;
    int       serial;
  } entry_t;

  // COVERAGE COUNTERS
  int checks_enabled;
  int checks_known;
  int checks_half;
  int checks_disabled;
  int checks_after_reset;
  int seen_err;
  int seen_more;
  int seen_two;
  int seen_fall;
  int seen_rise;
  int seen_cross_bubble;
  int seen_end_edge;
  int seen_held;
  int seen_held_switch;  // held line across a change of resolution or enable
  int seen_to_full_closed;  // full resolution after the odd half's clock had closed
  int seen_to_full_open;  // full resolution right after one half-resolution snapshot
  int seen_to_half;  // half resolution right after a full-resolution snapshot
  int quiet_odd_run;  // snapshots since the last enabled full-resolution one

  logic [NUM_TAPS-1:0] snapshot;
  fe_cfg_t cfg;
  fe_cfg_t plan;  // configuration of the next snapshot
  enc_out_t enc;
  fe_cfg_t cfg_out;

  tw_encoder #(
      .NUM_TAPS(NUM_TAPS)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(1'b0),
      .i_snapshot (snapshot),
      .i_cfg      (cfg),
      .o_enc      (enc),
      .o_cfg      (cfg_out),
      .o_busy     ()
  );

  // REFERENCE MODEL
  // Walks the segments from tap 0 and keeps the level on the tap-0 side of
  // the segment in hand. Segments that no clean level bounds are skipped
  // and raise err.
  function automatic enc_out_t model_encode(input line_t line, input bit half);
    int step;
    int span;
    int ones[NUM_SEGS];
    bit mixed[NUM_SEGS];
    bit clean_level[NUM_SEGS];
    int low_ones;
    int high_ones;
    bit start;
    bit current;
    bit current_known;
    bit far_level;
    bit far_known;
    int newer;
    int spill;
    int positions[$];
    bit rises[$];
    bit error_seen;
    int s;
    enc_out_t result;

    step = half ? 2 : 1;
    span = SEG_TAPS / step;
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      ones[seg] = 0;
      for (int t = seg * SEG_TAPS; t < (seg + 1) * SEG_TAPS; t += step) ones[seg] += int'(line[t]);
      mixed[seg] = (ones[seg] != 0) && (ones[seg] != span);
      clean_level[seg] = (ones[seg] == span);
    end

    low_ones  = 0;
    high_ones = 0;
    for (int t = 0; t < SEG_TAPS / 2; t += step) low_ones += int'(line[t]);
    for (int t = SEG_TAPS / 2; t < SEG_TAPS; t += step) high_ones += int'(line[t]);
    start = mixed[0] ? (low_ones > high_ones) : clean_level[0];

    error_seen = 0;
    current = start;
    current_known = 1;
    s = 0;
    while (s < NUM_SEGS) begin
      if (!mixed[s]) begin
        if (current_known && clean_level[s] != current) begin
          positions.push_back(s * SEG_TAPS);
          rises.push_back(current);
        end
        current = clean_level[s];
        current_known = 1;
        s++;
      end else if (!current_known) begin
        error_seen = 1;
        s++;
      end else begin
        newer = current ? ones[s] : span - ones[s];
        if (s == NUM_SEGS - 1) begin
          positions.push_back(s * SEG_TAPS + step * newer);
          rises.push_back(current);
          s++;
        end else if (!mixed[s+1]) begin
          if (clean_level[s+1] != current) begin
            positions.push_back(s * SEG_TAPS + step * newer);
            rises.push_back(current);
          end else begin
            error_seen = 1;
          end
          current = clean_level[s+1];
          s += 2;
        end else begin
          spill = current ? ones[s+1] : span - ones[s+1];
          if (s + 1 == NUM_SEGS - 1) begin
            far_known = 1;
            far_level = !current;
          end else begin
            far_known = !mixed[s+2];
            far_level = clean_level[s+2];
          end
          if (far_known && far_level != current && span - newer <= BUBBLE_MAX
              && spill <= BUBBLE_MAX) begin
            positions.push_back(s * SEG_TAPS + step * (newer + spill));
            rises.push_back(current);
          end else begin
            error_seen = 1;
          end
          if (far_known) begin
            current = far_level;
            s += 3;
          end else begin
            current_known = 0;
            s += 2;
          end
        end
      end
    end

    result = '0;
    result.level = start;
    result.err = error_seen;
    result.more = positions.size() > 2;
    for (int i = 0; i < 2 && i < positions.size(); i++) begin
      result.found[i] = 1'b1;
      result.pos[i]   = CODE_W'(positions[i]);
      result.rise[i]  = rises[i];
    end
    return result;
  endfunction

  function automatic string show(input enc_out_t value);
    return $sformatf(
        "level %0d found %b rise %b pos %0d/%0d more %0d err %0d",
        value.level,
        value.found,
        value.rise,
        value.pos[0],
        value.pos[1],
        value.more,
        value.err
    );
  endfunction

  // STIMULUS HELPERS
  function automatic int pick(input int low, input int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic int segment_of(input int tap);
    if (tap < 0) return 0;
    if (tap > NUM_TAPS - 1) return NUM_SEGS - 1;
    return tap / SEG_TAPS;
  endfunction

  // Swaps the counted taps of [k - width, k + width) at random, which keeps
  // the count of each level.
  function automatic line_t shuffle_window(input line_t line, input int k, input int width,
                                           input int step);
    int taps[$];
    bit value;
    int other;
    bit mirror;
    line_t result;
    result = line;
    mirror = pick(0, 1) == 1;
    for (int t = k - width; t < k + width; t++) begin
      if (t >= 0 && t < NUM_TAPS && t % step == 0) taps.push_back(t);
    end
    // Half of the bubbles are mirrored, which moves every tap of the window
    // across the transition and so reaches the merge limit.
    for (int i = taps.size() - 1; i > 0; i--) begin
      other = mirror ? taps.size() - 1 - i : pick(0, i);
      if (other >= i) continue;
      value = result[taps[i]];
      result[taps[i]] = result[taps[other]];
      result[taps[other]] = value;
    end
    return result;
  endfunction

  // Places up to wanted transitions so that every one is resolvable, at
  // clean positions with count-preserving bubbles. Returns the number placed.
  function automatic int place_edges(input int wanted, input bit half, input bit near_boundary,
                                     output int edges[3]);
    int step;
    int candidate[$];
    int count;
    bit ok;
    step = half ? 2 : 1;
    for (int tries = 0; tries < 64; tries++) begin
      count = wanted - tries / 16;
      if (count <= 0) return 0;
      candidate.delete();
      for (int i = 0; i < count; i++) begin
        if (near_boundary && NUM_SEGS > 1) begin
          candidate.push_back(SEG_TAPS * pick(1, NUM_SEGS - 1) + step * pick(-1, 1) * pick(
                              0, 3 / step));
        end else begin
          candidate.push_back(step * pick(1, (NUM_TAPS - 1) / step));
        end
      end
      candidate.sort();
      ok = 1;
      for (int i = 0; i < count; i++) begin
        if (candidate[i] < step || candidate[i] > NUM_TAPS - 1) ok = 0;
        if (half && candidate[i] % 2 != 0) ok = 0;
        if (i > 0 && segment_of(
                candidate[i] - BUBBLE_MAX
            ) < segment_of(
                candidate[i-1] + BUBBLE_MAX - 1
            ) + 2) begin
          ok = 0;
        end
      end
      if (ok) begin
        for (int i = 0; i < count; i++) edges[i] = candidate[i];
        return count;
      end
    end
    return 0;
  endfunction

  // Builds a snapshot from known transitions and the output they must give.
  function automatic void build_known(input int count, input int edges[3], input bit newest,
                                      input bit half, input int bubble_limit, output line_t line,
                                      output enc_out_t expected);
    int step;
    int width;
    bit level;
    step = half ? 2 : 1;
    for (int t = 0; t < NUM_TAPS; t++) begin
      level = newest;
      for (int i = 0; i < count; i++) if (t >= edges[i]) level = !level;
      line[t] = (half && t % 2 == 1) ? 1'($urandom) : level;
    end
    for (int i = 0; i < count; i++) begin
      width = pick(0, bubble_limit);
      line  = shuffle_window(line, edges[i], width, step);
      if (width > 0 && segment_of(edges[i] - width) != segment_of(edges[i] + width - 1)) begin
        seen_cross_bubble++;
      end
      if (edges[i] >= NUM_TAPS - 2) seen_end_edge++;
    end
    expected = '0;
    expected.level = newest;
    expected.more = count > 2;
    for (int i = 0; i < 2 && i < count; i++) begin
      expected.found[i] = 1'b1;
      expected.pos[i]   = CODE_W'(edges[i]);
      expected.rise[i]  = newest ^ 1'(i);
    end
  endfunction

  function automatic line_t random_runs(input int longest);
    line_t line;
    bit level;
    int t;
    int length;
    level = 1'($urandom);
    t = 0;
    while (t < NUM_TAPS) begin
      length = pick(1, longest);
      for (int i = 0; i < length && t < NUM_TAPS; i++) begin
        line[t] = level;
        t++;
      end
      level = !level;
    end
    for (int i = pick(0, 3); i > 0; i--) begin
      t = pick(0, NUM_TAPS - 1);
      line[t] = !line[t];
    end
    return line;
  endfunction

  // Segments drawn clean, filled from one end or random, with fills near
  // the merge limits weighted up.
  function automatic line_t random_segments();
    line_t line;
    int fill;
    int kind;
    for (int s = 0; s < NUM_SEGS; s++) begin
      kind = pick(0, 5);
      fill = (pick(0, 1) == 1) ? pick(1, 15) : ((pick(0, 1) == 1) ? pick(1, 4) : pick(12, 15));
      for (int t = 0; t < SEG_TAPS; t++) begin
        case (kind)
          0: line[s*SEG_TAPS+t] = 1'b0;
          1: line[s*SEG_TAPS+t] = 1'b1;
          2: line[s*SEG_TAPS+t] = t < fill;
          3: line[s*SEG_TAPS+t] = t >= SEG_TAPS - fill;
          4: line[s*SEG_TAPS+t] = t >= fill;
          default: line[s*SEG_TAPS+t] = 1'($urandom);
        endcase
      end
    end
    return line;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int t = 0; t < NUM_TAPS; t++) line[t] = 1'($urandom);
    return line;
  endfunction

  // DRIVER
  line_t last_line;
  entry_t pending;
  entry_t history[ENC_LATENCY];
  int history_count;
  bit armed;
  int serial;
  int half_percent;
  int cycles;

  task automatic apply(input line_t line, input bit known_valid, input enc_out_t known);
    enc_out_t model;
    @(negedge i_clk);
    if (cfg.enable && plan.enable && cfg.res == RES_FULL && plan.res == RES_HALF) seen_to_half++;
    if (plan.enable && plan.res == RES_FULL && quiet_odd_run > 0) begin
      if (quiet_odd_run >= ENC_LATENCY) seen_to_full_closed++;
      if (quiet_odd_run == 1) seen_to_full_open++;
    end
    quiet_odd_run = (plan.enable && plan.res == RES_FULL) ? 0 : quiet_odd_run + 1;
    last_line = line;
    snapshot = line;
    cfg = plan;
    model = model_encode(line, cfg.res == RES_HALF);
    if (known_valid && cfg.enable && model !== known) begin
      $error(
          "lane %0d: reference disagrees with the built pattern %h (res %0d): model %s, built %s",
          NUM_TAPS, line, cfg.res, show(model), show(known));
      o_errors++;
    end
    pending.cfg = cfg;
    pending.model = model;
    pending.known_valid = known_valid;
    pending.known = known;
    pending.serial = serial;
    serial++;
  endtask

  // The plan is copied to the port with the snapshot it belongs to.
  task automatic evolve_plan();
    if (pick(0, 99) < (plan.enable ? 1 : 10)) plan.enable = !plan.enable;
    if (pick(0, 99) < 4) plan.res = (pick(0, 99) < half_percent) ? RES_HALF : RES_FULL;
    if (pick(0, 99) < 5) begin
      plan.edge_mode = edge_mode_e'(pick(0, 2));
      plan.bypass = 1'($urandom);
      plan.tot_max = TOT_CYC_W'($urandom);
      plan.tdl_span = CODE_W'($urandom);
    end
  endtask

  task automatic apply_known(input int count, input int edges[3], input bit newest,
                             input int bubble_limit);
    line_t line;
    enc_out_t expected;
    build_known(count, edges, newest, plan.res == RES_HALF, bubble_limit, line, expected);
    apply(line, 1'b1, expected);
  endtask

  task automatic apply_free(input line_t line);
    apply(line, 1'b0, '0);
  endtask

  // Repeats the last line for some snapshots. In half resolution the odd
  // taps are drawn again, since only the even taps carry the line there.
  task automatic hold_line(input int count, input bit evolve);
    line_t line;
    for (int i = 0; i < count; i++) begin
      if (evolve) evolve_plan();
      line = last_line;
      if (plan.res == RES_HALF) for (int t = 1; t < NUM_TAPS; t += 2) line[t] = 1'($urandom);
      seen_held++;
      if (plan.res != cfg.res || plan.enable != cfg.enable) seen_held_switch++;
      apply_free(line);
    end
  endtask

  // A held line must still give its own result after every change of
  // resolution or enable, also when the odd bank was left stale in half
  // resolution and the odd taps moved meanwhile.
  task automatic run_held();
    int edges [3];
    int count;
    plan.enable = 1'b1;
    for (int n = 0; n < 24; n++) begin
      plan.res = RES_FULL;
      case (n % 3)
        0: apply_free(random_segments());
        1: apply_free(random_runs(60));
        default: begin
          count = place_edges(pick(1, 3), 1'b1, n % 2 == 1, edges);
          apply_known(count, edges, 1'($urandom), BUBBLE_MAX);
        end
      endcase
      hold_line(pick(1, 3), 1'b0);
      plan.res = RES_HALF;
      hold_line(pick(1, 4), 1'b0);
      plan.res = RES_FULL;
      if (n % 2 == 1) begin
        for (int t = 1; t < NUM_TAPS; t += 2) last_line[t] = 1'($urandom);
      end
      hold_line(pick(1, 3), 1'b0);
      plan.enable = 1'b0;
      hold_line(pick(1, 3), 1'b0);
      plan.enable = 1'b1;
      hold_line(pick(1, 3), 1'b0);
      plan.tdl_span = CODE_W'($urandom);
      hold_line(pick(1, 2), 1'b0);
    end
  endtask

  // Switches resolution between consecutive snapshots in both directions,
  // once with runs of half resolution long enough for the odd half's clock
  // to close and once alternating every snapshot so that it stays open. The
  // odd taps of a half-resolution snapshot are random, so a stale odd bank
  // shows up in the next full-resolution result.
  task automatic apply_any(input bit half);
    int edges [3];
    int count;
    case (pick(
        0, 3
    ))
      0: apply_free(random_segments());
      1: apply_free(random_runs((pick(0, 1) == 1) ? 8 : 60));
      default: begin
        count = place_edges(pick(1, 3), half, pick(0, 1) == 1, edges);
        apply_known(count, edges, 1'($urandom), BUBBLE_MAX);
      end
    endcase
  endtask

  task automatic run_switches();
    plan.enable = 1'b1;
    for (int n = 0; n < 32; n++) begin
      for (int i = pick(1, 2 * ENC_LATENCY); i > 0; i--) begin
        plan.res = RES_FULL;
        apply_any(1'b0);
      end
      for (int i = (n % 2 == 0) ? pick(ENC_LATENCY, 2 * ENC_LATENCY) : 1; i > 0; i--) begin
        plan.res = RES_HALF;
        apply_any(1'b1);
      end
      for (int i = pick(2, 8); i > 0; i--) begin
        plan.res = (i % 2 == 0) ? RES_FULL : RES_HALF;
        apply_any(plan.res == RES_HALF);
      end
    end
  endtask

  // DIRECTED CASES
  task automatic run_directed(input bit half);
    int edges[3];
    int step;
    line_t line;
    bit newest;
    enc_out_t pulse;
    step = half ? 2 : 1;
    plan.enable = 1'b1;
    plan.res = half ? RES_HALF : RES_FULL;

    // constant lines and an edge still at tap 0
    for (int n = 0; n < 2; n++) begin
      newest = 1'(n);
      apply_known(0, edges, newest, 0);
      apply_known(0, edges, !newest, 0);
    end

    // first tap and end of line
    for (int n = 0; n < 2; n++) begin
      newest   = 1'(n);
      edges[0] = step;
      apply_known(1, edges, newest, 0);
      edges[0] = half ? NUM_TAPS - 2 : NUM_TAPS - 1;
      apply_known(1, edges, newest, 0);
      apply_known(1, edges, newest, BUBBLE_MAX);
    end

    // every position, clean and with bubbles
    for (int k = step; k < NUM_TAPS; k += step) begin
      edges[0] = k;
      apply_known(1, edges, 1'($urandom), 0);
      apply_known(1, edges, 1'($urandom), BUBBLE_MAX);
    end

    // bubbles of each width across each boundary
    for (int s = 1; s < NUM_SEGS; s++) begin
      for (int d = -step * (BUBBLE_MAX / step); d <= BUBBLE_MAX; d += step) begin
        for (int width = 1; width <= BUBBLE_MAX; width++) begin
          edges[0] = s * SEG_TAPS + d;
          apply_known(1, edges, 1'($urandom), width);
        end
      end
    end

    // metastable start taps
    for (int width = 1; width <= 3; width++) begin
      for (int n = 0; n < 4; n++) begin
        newest = 1'(n);
        line   = {NUM_TAPS{!newest}};
        for (int t = 0; t < width * step; t++) line[t] = 1'($urandom);
        if (half) for (int t = 1; t < NUM_TAPS; t += 2) line[t] = 1'($urandom);
        apply_free(line);
      end
    end

    // two edges in one segment
    if (NUM_SEGS >= 3) begin
      for (int n = 0; n < 2; n++) begin
        pulse = '0;
        pulse.level = 1'(n);
        pulse.err = 1'b1;
        line = {NUM_TAPS{1'(n)}};
        for (int t = SEG_TAPS + 4; t < SEG_TAPS + 10; t++) line[t] = !line[t];
        apply(line, 1'b1, pulse);
        line = {NUM_TAPS{1'(n)}};
        for (int t = 10; t < 14; t++) line[t] = !line[t];
        apply(line, 1'b1, pulse);
      end
    end

    // two and three edges in one period
    if (NUM_SEGS >= 3) begin
      edges[0] = 2 * step;
      edges[1] = NUM_TAPS - 2 * step;
      apply_known(2, edges, 1'b1, 0);
      apply_known(2, edges, 1'b0, BUBBLE_MAX);
    end
    if (NUM_SEGS >= 5) begin
      edges[0] = 40;
      edges[1] = NUM_TAPS / 2;
      edges[2] = NUM_TAPS - 10;
      apply_known(3, edges, 1'b1, BUBBLE_MAX);
      apply_known(3, edges, 1'b0, 0);
    end

    // disabled channel sees a busy line
    plan.enable = 1'b0;
    for (int i = 0; i < 8; i++) apply_free(random_runs(20));
    plan.enable = 1'b1;
  endtask

  // MAIN SEQUENCE
  initial begin
    int edges [3];
    int count;
    int kind;
    o_done = 1'b0;
    o_errors = 0;
    serial = 0;
    history_count = 0;
    quiet_odd_run = 0;
    armed = 0;
    cfg = '0;
    plan = '0;
    o_holes = 0;
    o_checks = 0;
    snapshot = '0;
    pending = '{default: '0};
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("half_percent=%d", half_percent)) half_percent = 40;

    run_directed(1'b0);
    run_directed(1'b1);
    run_held();
    run_switches();

    for (int c = 0; c < cycles; c++) begin
      evolve_plan();
      kind = pick(0, 99);
      if (kind < 10) begin
        hold_line(pick(1, 6), 1'b1);
      end else if (kind < 35) begin
        count = place_edges(pick(1, 3), plan.res == RES_HALF, 1'b0, edges);
        apply_known(count, edges, 1'($urandom), BUBBLE_MAX);
      end else if (kind < 50) begin
        count = place_edges(pick(1, 3), plan.res == RES_HALF, 1'b1, edges);
        apply_known(count, edges, 1'($urandom), BUBBLE_MAX);
      end else if (kind < 65) begin
        apply_free(random_runs((pick(0, 1) == 1) ? 8 : 60));
      end else if (kind < 85) begin
        apply_free(random_segments());
      end else begin
        apply_free(random_line());
      end
    end
    repeat (2 * ENC_LATENCY) @(negedge i_clk);
    o_holes  = coverage_holes();
    o_checks = checks_enabled;
    $display(
        "lane %0d: %0d enabled (%0d known, %0d half), %0d disabled, %0d after reset, err %0d, two %0d, more %0d, cross bubbles %0d, held %0d (%0d across a switch), to full %0d closed %0d open, to half %0d",
        NUM_TAPS, checks_enabled, checks_known, checks_half, checks_disabled, checks_after_reset,
        seen_err, seen_two, seen_more, seen_cross_bubble, seen_held, seen_held_switch,
        seen_to_full_closed, seen_to_full_open, seen_to_half);
    o_done = 1'b1;
  end

  // SCOREBOARD
  always @(posedge i_clk) begin
    pending.rst_n = i_rst_n;
    for (int i = ENC_LATENCY - 1; i > 0; i--) history[i] = history[i-1];
    history[0] = pending;
    if (history_count < ENC_LATENCY) history_count++;
    if (!i_rst_n) armed = 1;
  end

  always @(negedge i_clk) begin
    if (armed && history_count == ENC_LATENCY) check_output();
  end

  task automatic check_output();
    entry_t sent;
    bit reset_inside;
    bit bad;
    sent = history[ENC_LATENCY-1];
    reset_inside = 1'b0;
    for (int i = 0; i < ENC_LATENCY; i++) begin
      if (!history[i].rst_n) reset_inside = 1'b1;
    end
    bad = 0;
    if (reset_inside) begin
      if (enc !== '0 || cfg_out !== '0) begin
        $error("lane %0d: output not quiet after reset: %s, cfg %p", NUM_TAPS, show(enc), cfg_out);
        bad = 1;
      end
      if (history[0].rst_n) checks_after_reset++;
    end else begin
      if (cfg_out !== sent.cfg) begin
        $error("lane %0d snapshot %0d: cfg %p, expected %p", NUM_TAPS, sent.serial, cfg_out,
               sent.cfg);
        bad = 1;
      end
      if (!sent.cfg.enable) begin
        checks_disabled++;
        if (enc !== '0) begin
          $error("lane %0d snapshot %0d: disabled channel reports %s", NUM_TAPS, sent.serial, show(
                 enc));
          bad = 1;
        end
      end else begin
        checks_enabled++;
        if (sent.cfg.res == RES_HALF) checks_half++;
        if (enc !== sent.model) begin
          $error("lane %0d snapshot %0d: got %s, reference %s", NUM_TAPS, sent.serial, show(enc),
                 show(sent.model));
          bad = 1;
        end
        if (sent.known_valid) begin
          checks_known++;
          if (enc !== sent.known) begin
            $error("lane %0d snapshot %0d: got %s, built for %s", NUM_TAPS, sent.serial, show(enc),
                   show(sent.known));
            bad = 1;
          end
        end
        if (enc.err) seen_err++;
        if (enc.more) seen_more++;
        if (enc.found[1]) seen_two++;
        if (enc.found[0] && enc.rise[0]) seen_rise++;
        if (enc.found[0] && !enc.rise[0]) seen_fall++;
      end
    end
    if (bad) begin
      o_errors++;
      if (o_errors >= MAX_ERRORS) $fatal(1, "lane %0d: too many errors", NUM_TAPS);
    end
  endtask

  // Every group of cases must have been reached, or the run proves little.
  function automatic int coverage_holes();
    int holes;
    holes = 0;
    if (checks_enabled == 0) holes++;
    if (checks_known == 0) holes++;
    if (checks_half == 0) holes++;
    if (checks_disabled == 0) holes++;
    if (NUM_SEGS >= 2 && seen_err == 0) holes++;
    if (seen_rise == 0 || seen_fall == 0) holes++;
    if (seen_end_edge == 0) holes++;
    if (seen_held == 0 || seen_held_switch == 0) holes++;
    if (seen_to_full_closed == 0 || seen_to_full_open == 0 || seen_to_half == 0) holes++;
    if (NUM_SEGS >= 2 && seen_cross_bubble == 0) holes++;
    if (NUM_SEGS >= 3 && seen_two == 0) holes++;
    if (NUM_SEGS >= 5 && seen_more == 0) holes++;
    return holes;
  endfunction

endmodule
