// Behavioral model of the delay-line macros of every channel.
class tw_tdl_model;

  real period_ps = 1739.0;
  int num_channels;
  int num_taps;
  real temperature_scale = 1.0;  // every bin is multiplied by this factor

  // PERTURBATIONS
  int bubble_percent;  // transitions that get a count-preserving bubble
  int meta_percent;  // new transitions whose neighbour taps resolve at random
  int miss_percent;  // new edges within two taps of tap 0 missed in their own snapshot
  int perturb_min_gap = 40;  // taps to the next transition for a perturbation
  bit own_random;  // perturbations drawn from random_state, so a replay repeats them
  int unsigned random_state;

  // TIME WALK
  // A discriminator fires late on a small pulse: a walked pulse's leading
  // edge is delayed by walk_ps of its time over threshold, which falls
  // smoothly from walk_amplitude_ps at zero width.
  real walk_amplitude_ps = 1200.0;
  real walk_scale_ps = 2000.0;

  // PER CHANNEL
  int span[];  // nominal taps per period
  bit periodic[];  // bin_width repeat with the span, so images sit exactly one span further
  real bin_width[][];  // at scale 1
  real cumulative[][];  // delay from the input to each tap at the current scale
  tw_edge edges[][$];  // edges not yet behind the whole line
  bit base_level[];  // level before the oldest kept edge
  bit held_level[];  // line output while disabled
  bit last_tap0[];

  // SNAPSHOTS BY EDGE CYCLE
  logic [383:0] snapshots[longint][];
  bit activity[longint][];
  bit enable_of[longint][];
  bit half_of[longint];

  tw_edge seen_queue[$];  // edges in the order snapshots first showed them

  function new(int num_channels, int num_taps);
    this.num_channels = num_channels;
    this.num_taps = num_taps;
    span = new[num_channels];
    periodic = new[num_channels];
    bin_width = new[num_channels];
    cumulative = new[num_channels];
    edges = new[num_channels];
    base_level = new[num_channels];
    held_level = new[num_channels];
    last_tap0 = new[num_channels];
    for (int channel = 0; channel < num_channels; channel++) begin
      set_line(channel, 268, 1'b1, 32'(channel + 1));
    end
  endfunction

  // BIN GENERATION
  // Bins are uneven: most between 0.3 and 1.7 times the average, a few at
  // 2.4 times. The first span bin_width add up to one period at scale 1.
  function void set_line(int channel, int taps_per_period, bit is_periodic, int unsigned seed);
    real raw[];
    real sum;
    int unsigned state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    raw = new[num_taps];
    span[channel] = taps_per_period;
    periodic[channel] = is_periodic;
    for (int tap = 0; tap < num_taps; tap++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      if (state[31:27] == 5'd0) raw[tap] = 2.4;
      else raw[tap] = 0.3 + 1.4 * real'(state[26:11]) / 65536.0;
    end
    sum = 0.0;
    for (int tap = 0; tap < taps_per_period; tap++) sum += raw[tap];
    bin_width[channel] = new[num_taps];
    for (int tap = 0; tap < num_taps; tap++) begin
      int source = (is_periodic && tap >= taps_per_period) ? tap % taps_per_period : tap;
      bin_width[channel][tap] = raw[source] * period_ps / sum;
    end
    update_cumulative(channel);
  endfunction

  function void update_cumulative(int channel);
    real delay = 0.0;
    cumulative[channel] = new[num_taps];
    for (int tap = 0; tap < num_taps; tap++) begin
      delay += bin_width[channel][tap] * temperature_scale;
      cumulative[channel][tap] = delay;
    end
  endfunction

  function void set_temperature(real scale);
    temperature_scale = scale;
    for (int channel = 0; channel < num_channels; channel++) update_cumulative(channel);
  endfunction

  function real widest_bin_ratio(int channel);
    real widest = 0.0;
    for (int tap = 0; tap < span[channel]; tap++) begin
      if (bin_width[channel][tap] > widest) widest = bin_width[channel][tap];
    end
    return widest / (period_ps / real'(span[channel]));
  endfunction

  function real walk_ps(real width_ps);
    return walk_amplitude_ps * walk_scale_ps / (width_ps + walk_scale_ps);
  endfunction

  // Taps whose delay is below the given time, that is the code of an edge
  // that age at the sampling edge
  function int taps_below(int channel, real age_ps);
    int low = 0;
    int high = num_taps;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (cumulative[channel][middle] < age_ps - 1.0e-6) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Taps one period covers from tap 0 at the current temperature
  function int p0_of(int channel);
    return taps_below(channel, period_ps - 0.001) + 1;
  endfunction

  // Time of an edge that lands at the given clean code in cycle e
  function real time_for_code(int channel, longint cycle, int code);
    real low_delay = (code == 0) ? 0.0 : cumulative[channel][code-1];
    real high_delay = cumulative[channel][code];
    real age = (low_delay + high_delay) / 2.0;
    return real'(cycle + 1) * period_ps - age;
  endfunction

  function void add_edge(tw_edge edge_item);
    int channel = edge_item.channel;
    int count = edges[channel].size();
    if (count > 0 && edges[channel][count-1].time_ps >= edge_item.time_ps) begin
      $fatal(1, "TDL edges of channel %0d out of order", channel);
    end
    edges[channel].push_back(edge_item);
  endfunction

  // Line controls seen by the macro during cycle e
  function void set_controls(longint cycle, logic [63:0] enable, logic half);
    enable_of[cycle] = new[num_channels];
    for (int channel = 0; channel < num_channels; channel++)
    enable_of[cycle][channel] = enable[channel];
    half_of[cycle] = half;
  endfunction

  // SNAPSHOT OF ONE CYCLE
  // Builds the snapshots sampled at the end of cycle e and marks the edges
  // they show first.
  function void sample (longint cycle);
    snapshots[cycle] = new[num_channels];
    activity[cycle]  = new[num_channels];
    for (int channel = 0; channel < num_channels; channel++) begin
      bit enabled = enable_of.exists(cycle) ? enable_of[cycle][channel] : 1'b0;
      bit half = half_of.exists(cycle) ? half_of[cycle] : 1'b0;
      snapshots[cycle][channel] = sample_channel(channel, cycle, enabled, half);
    end
    if (enable_of.exists(cycle - 8)) enable_of.delete(cycle - 8);
    if (half_of.exists(cycle - 8)) half_of.delete(cycle - 8);
    if (snapshots.exists(cycle - 8)) snapshots.delete(cycle - 8);
    if (activity.exists(cycle - 8)) activity.delete(cycle - 8);
  endfunction

  local function logic [383:0] sample_channel(int channel, longint cycle, bit enabled, bit half);
    logic [383:0] line;
    real sample_time = real'(cycle + 1) * period_ps;
    int positions[$];
    tw_edge shown[$];
    bit level;
    bit tap0;
    tw_edge fresh[$];
    int past;

    // RETIRE EDGES BEHIND THE LINE
    while (edges[channel].size() > 0 &&
           edges[channel][0].time_ps < sample_time - cumulative[channel][num_taps-1] - period_ps) begin
      tw_edge gone = edges[channel].pop_front();
      base_level[channel] = gone.rising;
      if (!gone.seen) begin
        gone.seen = 1'b1;
        gone.suppressed = 1'b1;
        gone.seen_cycle = cycle;
        seen_queue.push_back(gone);
      end
    end

    // EDGES ON THE LINE, NEWEST FIRST
    // The edges are kept in time order, so those before the sampling edge
    // are the first past_edges of the queue. Tests queue the edges of a whole
    // run at its start, so the later ones are never walked here.
    past = past_edges(channel, sample_time);
    for (int index = past - 1; index >= 0; index--) begin
      tw_edge edge_item = edges[channel][index];
      int position;
      position = taps_below(channel, sample_time - edge_item.time_ps);
      if (position >= num_taps) break;
      shown.push_back(edge_item);
      positions.push_back(position);
    end

    // A disabled snapshot marks nothing. An edge of its cycle can still show
    // as an image in the next snapshot, and when that one is enabled it is new
    // there, because that snapshot has no history. Edges never shown enabled
    // are suppressed when they retire.
    if (!enabled) begin
      line = {384{held_level[channel]}};
      activity[cycle][channel] = 1'b0;
      last_tap0[channel] = held_level[channel];
      return line;
    end

    // CLEAN LINE
    level = (shown.size() == 0) ? current_level(channel, past) : shown[0].rising;
    line  = '0;
    begin
      int start = 0;
      bit run_level = level;
      for (int i = 0; i < shown.size(); i++) begin
        for (int tap = start; tap < positions[i]; tap++) line[tap] = run_level;
        start = positions[i];
        run_level = !shown[i].rising;
      end
      for (int tap = start; tap < num_taps; tap++) line[tap] = run_level;
    end

    // PERTURBATIONS AND CODES
    for (int i = 0; i < shown.size(); i++) begin
      tw_edge edge_item = shown[i];
      int position = positions[i];
      bit is_new = !edge_item.seen && (edge_item.cycle == cycle || edge_item.cycle == cycle - 1);
      int gap_before = (i == 0) ? position : position - positions[i-1];
      int gap_after = (i == shown.size() - 1) ? num_taps - position : positions[i+1] - position;
      bit isolated = gap_before >= perturb_min_gap && gap_after >= perturb_min_gap;
      bit away_from_ends = position >= 4 && position <= num_taps - 4;

      if (edge_item.seen && !is_new) continue;

      // Start taps metastable: the edge stays hidden until the next snapshot
      if (is_new && edge_item.cycle == cycle && position <= 2 && position > 0 &&
          (edge_item.force_miss || (isolated && chance(
              miss_percent
          )))) begin
        for (int tap = 0; tap < position; tap++) line[tap] = !edge_item.rising;
        edge_item.note = {edge_item.note, $sformatf(" missed at %0d", position)};
        continue;
      end

      // A bubble and metastable taps never meet on one transition, because
      // together they can exceed the three taps that the encoder resolves.
      if (away_from_ends && isolated && chance(bubble_percent)) begin
        int width = draw(3, 1);
        for (int offset = 0; offset < width; offset++) begin
          logic swap = line[position-1-offset];
          line[position-1-offset] = line[position+offset];
          line[position+offset]   = swap;
        end
        if (!edge_item.seen) begin
          edge_item.note = {edge_item.note, $sformatf(" bubble %0d at %0d", width, position)};
        end
      end else if (is_new && away_from_ends && isolated && chance(meta_percent)) begin
        if (draw(1)) line[position-1] = draw(1);
        if (draw(1)) line[position] = draw(1);
        edge_item.note = {
          edge_item.note,
          $sformatf(" metastable %b%b at %0d", line[position-1], line[position], position)
        };
      end
    end

    // ODD TAPS FLOAT IN HALF RESOLUTION
    if (half) begin
      for (int tap = 1; tap < num_taps; tap += 2) line[tap] = draw(1);
    end

    // MARK NEW EDGES
    for (int i = 0; i < shown.size(); i++) begin
      tw_edge edge_item = shown[i];
      int position = positions[i];
      if (edge_item.seen) continue;
      if (position == 0) continue;
      if (line[0] != edge_item.rising && i == 0 && position <= 2) continue;  // missed
      edge_item.seen = 1'b1;
      edge_item.seen_cycle = cycle;
      edge_item.late = (cycle != edge_item.cycle);
      edge_item.half = half;
      edge_item.code = code_at(line, position, edge_item.rising, half);
      edge_item.code_full = code_at(line, position, edge_item.rising, 1'b0);
      edge_item.code_half = code_at(line, position, edge_item.rising, 1'b1);
      edge_item.clean_code = position;
      edge_item.p0_estimate = p0_of(channel);
      edge_item.code_tol = (periodic[channel] && temperature_scale == 1.0) ? 0 : 2;
      edge_item.lone = is_lone(channel, edge_item);
      fresh.push_front(edge_item);
    end
    foreach (fresh[i]) seen_queue.push_back(fresh[i]);

    tap0 = line[0];
    activity[cycle][channel] = (tap0 != last_tap0[channel]) || has_transition(line, half);
    last_tap0[channel] = tap0;
    held_level[channel] = tap0;
    return line;
  endfunction

  // No other edge of the channel within two periods
  local function bit is_lone(int channel, tw_edge edge_item);
    for (int i = 0; i < edges[channel].size(); i++) begin
      tw_edge other = edges[channel][i];
      if (other == edge_item) continue;
      if (other.time_ps > edge_item.time_ps - 2.5 * period_ps &&
          other.time_ps < edge_item.time_ps + 2.5 * period_ps) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  local function bit chance(int percent);
    return draw(99) < percent;
  endfunction

  // Draws low to high from the simulator, or from the model's own generator
  // after seed_perturbations
  local function int draw(int high, int low = 0);
    if (!own_random) return int'($urandom_range(high, low));
    random_state = random_state * 32'd1664525 + 32'd1013904223;
    return low + int'((longint'(random_state[31:8]) * longint'(high - low + 1)) >> 24);
  endfunction

  function void seed_perturbations(int unsigned seed);
    own_random   = 1'b1;
    random_state = seed;
  endfunction

  // Edges at the front of the channel's queue that come before the given
  // time. add_edge keeps the queue in strictly rising time order.
  local function int past_edges(int channel, real sample_time);
    int count = 0;
    while (count < edges[channel].size() && edges[channel][count].time_ps < sample_time) count++;
    return count;
  endfunction

  // The level after the last of the first past edges, the base level when
  // there is none
  local function bit current_level(int channel, int past);
    return (past == 0) ? base_level[channel] : edges[channel][past-1].rising;
  endfunction

  local function bit has_transition(logic [383:0] line, bit half);
    int step = half ? 2 : 1;
    for (int tap = step; tap < num_taps; tap += step) begin
      if (line[tap] != line[0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The code the encoder reports for the transition near a position: the
  // first tap of the counted span plus the taps in it that hold the newer
  // level (even taps only, twice, in half resolution)
  function int code_at(logic [383:0] line, int position, bit newer, bit half);
    int low = position - 6;
    int high = position + 6;
    int count = 0;
    if (low < 0) low = 0;
    low = low & ~1;
    if (high > num_taps) high = num_taps;
    for (int tap = low; tap < high; tap++) begin
      if (half && tap[0]) continue;
      if (line[tap] == newer) count++;
    end
    return half ? low + 2 * count : low + count;
  endfunction

  function logic [383:0] snapshot_of(longint cycle, int channel);
    if (!snapshots.exists(cycle)) return '0;
    return snapshots[cycle][channel];
  endfunction

  function bit activity_of(longint cycle, int channel);
    if (!activity.exists(cycle)) return 1'b0;
    return activity[cycle][channel];
  endfunction

  // Forgets every edge, for a reset of the testbench time base
  function void clear();
    for (int channel = 0; channel < num_channels; channel++) begin
      edges[channel].delete();
      seen_queue.delete();
      base_level[channel] = 1'b0;
      held_level[channel] = 1'b0;
      last_tap0[channel]  = 1'b0;
    end
    snapshots.delete();
    activity.delete();
    enable_of.delete();
    half_of.delete();
  endfunction

endclass
