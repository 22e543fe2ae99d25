// Calibration tables and code-density histogram as the reference model predicts them.
class tw_cal_table;
  int channel;
  longint swap_first;  // earliest lookup cycle that can read this table
  longint swap_last;  // latest lookup cycle that can still read the one before
  bit valid;  // clear: hits leave RAW
  bit known;  // entries predicted from the model's own histogram
  int hits_log2;
  int entry[];
endclass

class tw_cal_model;

  localparam int FINE_ONE = 4096;
  localparam int F_MIN = 1;
  localparam int F_MAX = 4095;

  int num_channels;
  int num_taps;
  real period_ps = 1739.0;

  // LOOKUP WINDOW
  // Cycles from a record's cycle e (the trailing edge's for a TOT hit) to its
  // table read. A hit whose window holds a swap may use either table.
  int lookup_min = 10;
  int lookup_max = 160;
  int overflow_max = 520;  // an overflowing TOT record leaves this late at most

  int tot_codes = 2;  // codes a closed TOT hit offers, lead and trail

  // HISTOGRAM
  int collect_channel = -1;
  int collect_log2;
  longint collect_from;
  int histogram[];
  int counted;
  bit collect_exact;  // every counted code was known exactly
  tw_cal_table built;  // complete, waiting for its swap

  // TABLE HISTORY PER CHANNEL, OLDEST FIRST
  tw_cal_table tables[][$];
  int swaps;
  int tables_built;

  // UNPREDICTED TABLES
  // Expected fine of a hit converted with a table the model did not build:
  // the true edge time within the code-density error.
  bit loose_fine_check = 1'b1;
  real loose_tol_lsb = 200.0;

  // CHECKS
  int errors;
  int order_checked;
  int table_pairs_checked;

  function new(int num_channels, int num_taps);
    this.num_channels = num_channels;
    this.num_taps = num_taps;
    histogram = new[num_taps];
    tables = new[num_channels];
    reset(0);
  endfunction

  function void report(string text);
    errors++;
    if (errors <= 20) $error("CALMODEL %s", text);
  endfunction

  // A reset leaves no table valid and no collection running
  function void reset(longint cycle);
    collect_channel = -1;
    built = null;
    for (int channel = 0; channel < num_channels; channel++) begin
      tw_cal_table table_item = new();
      table_item.channel = channel;
      table_item.swap_first = cycle;
      table_item.swap_last = cycle;
      tables[channel].delete();
      tables[channel].push_back(table_item);
    end
  endfunction

  // HISTOGRAM
  // Codes of the channel's hits with a cycle at or after from_cycle count, in
  // the channel's time order, until 2^hits_log2 have been counted.
  function void start_collection(int channel, int hits_log2, longint from_cycle);
    collect_channel = channel;
    collect_log2 = hits_log2;
    collect_from = from_cycle;
    counted = 0;
    collect_exact = 1'b1;
    built = null;
    foreach (histogram[k]) histogram[k] = 0;
  endfunction

  function void abandon();
    collect_channel = -1;
    built = null;
  endfunction

  function bit collecting();
    return collect_channel >= 0;
  endfunction

  function int remaining();
    return collecting() ? (1 << collect_log2) - counted : 0;
  endfunction

  local function void count_code(int code, int tolerance);
    if (counted >= (1 << collect_log2)) return;
    if (code < 0 || code >= num_taps) begin
      report($sformatf("code %0d of channel %0d outside the line", code, collect_channel));
      return;
    end
    if (tolerance != 0) collect_exact = 1'b0;
    histogram[code]++;
    counted++;
    if (counted == (1 << collect_log2)) build_table();
  endfunction

  // Called by the reference model for every hit it emits, with raw fields.
  // Hits flagged ENC_ERR or captured in BYPASS are not sampled.
  function void on_hit(tw_exp_hit hit, bit bypass);
    if (hit.channel != collect_channel || hit.cycle < collect_from) return;
    if (hit.enc_err || bypass) return;
    count_code(hit.fine, hit.fine_tol);
    if (hit.edge_type == 2 && !hit.tot_ovf && tot_codes == 2) begin
      count_code(hit.width % FINE_ONE, hit.width_tol);
    end
  endfunction

  // F(k) = clamp((2 C_k + h_k + 2^(N - 12)) >> (N - 11), 1, 4095)
  function void compute_table(int counts[], int hits_log2, ref int entry[]);
    longint below = 0;
    longint half = longint'(1) << (hits_log2 - 12);
    entry = new[num_taps];
    for (int code = 0; code < num_taps; code++) begin
      longint value = (2 * below + longint'(counts[code]) + half) >>> (hits_log2 - 11);
      if (value < F_MIN) value = F_MIN;
      if (value > F_MAX) value = F_MAX;
      entry[code] = int'(value);
      below += longint'(counts[code]);
    end
  endfunction

  local function void build_table();
    built = new();
    built.channel = collect_channel;
    built.valid = 1'b1;
    built.known = collect_exact;
    built.hits_log2 = collect_log2;
    compute_table(histogram, collect_log2, built.entry);
    tables_built++;
    collect_channel = -1;
  endfunction

  // SWAPS AND INVALIDATION
  // The swap of a channel was seen between two lookup cycles. A table the
  // model built for it takes effect, otherwise an unpredicted one.
  function void on_swap(int channel, longint first_cycle, longint last_cycle);
    tw_cal_table table_item;
    swaps++;
    if (built != null && built.channel == channel) begin
      table_item = built;
      built = null;
    end else begin
      if (built != null) begin
        report($sformatf(
               "swap of channel %0d while the model's table of channel %0d waits",
               channel,
               built.channel
               ));
        built = null;
      end
      table_item = new();
      table_item.channel = channel;
      table_item.valid = 1'b1;
    end
    table_item.swap_first = first_cycle;
    table_item.swap_last = last_cycle;
    tables[channel].push_back(table_item);
  endfunction

  function void invalidate_all(longint first_cycle, longint last_cycle);
    abandon();
    for (int channel = 0; channel < num_channels; channel++) begin
      tw_cal_table table_item = new();
      table_item.channel = channel;
      table_item.swap_first = first_cycle;
      table_item.swap_last = last_cycle;
      tables[channel].push_back(table_item);
    end
  endfunction

  function tw_cal_table current(int channel);
    return tables[channel][tables[channel].size()-1];
  endfunction

  function bit has_known_table(int channel);
    return current(channel).valid && current(channel).known;
  endfunction

  // CONVERSION
  local function int entry_of(tw_cal_table table_item, int code);
    if (code < 0) code = 0;
    if (code >= num_taps) code = num_taps - 1;
    return table_item.entry[code];
  endfunction

  // Range of F over a code and its tolerance; tables are monotonic
  local function void f_range(tw_cal_table table_item, int code, int tolerance, output int low,
                              output int high);
    low  = entry_of(table_item, code - tolerance);
    high = entry_of(table_item, code + tolerance);
  endfunction

  // Fills one conversion of a hit with the given table
  local function void convert(tw_exp_hit hit, tw_cal_table table_item, output bit raw,
                              output int fine, output int fine_tol, output int width,
                              output int width_tol);
    raw = 1'b0;
    width = 0;
    width_tol = 0;
    if (!table_item.valid) begin
      raw = 1'b1;
      fine = hit.raw_fine;
      fine_tol = hit.raw_fine_tol;
      width = hit.raw_width;
      width_tol = hit.raw_width_tol;
      return;
    end
    if (table_item.known) begin
      int low;
      int high;
      f_range(table_item, hit.raw_fine, hit.raw_fine_tol, low, high);
      fine = FINE_ONE - (low + high) / 2;
      fine_tol = (high - low + 1) / 2;
      if (hit.edge_type == 2 && !hit.tot_ovf) begin
        int cycles = hit.raw_width / FINE_ONE;
        int trail_low;
        int trail_high;
        int width_low;
        int width_high;
        f_range(table_item, hit.raw_width % FINE_ONE, hit.raw_width_tol, trail_low, trail_high);
        width_low = cycles * FINE_ONE + low - trail_high;
        width_high = cycles * FINE_ONE + high - trail_low;
        if (width_low < 0) width_low = 0;
        if (width_high < 0) width_high = 0;
        width = (width_low + width_high) / 2;
        width_tol = (width_high - width_low + 1) / 2;
      end else begin
        width = hit.raw_width;
      end
      return;
    end
    fine = int'(hit.tau_ps * FINE_ONE / period_ps);
    fine_tol = loose_fine_check ? int'(loose_tol_lsb) : FINE_ONE;
    if (hit.edge_type == 2 && !hit.tot_ovf) begin
      int cycles = hit.raw_width / FINE_ONE;
      real span_ps = real'(cycles) * period_ps + hit.trail_tau_ps - hit.tau_ps;
      width = int'(span_ps * FINE_ONE / period_ps);
      if (width < 0) width = 0;
      width_tol = loose_fine_check ? int'(2.0 * loose_tol_lsb) : 2 * FINE_ONE;
    end else begin
      width = hit.raw_width;
    end
  endfunction

  // Cycle of the record that carries the hit into the lookup
  function longint record_cycle(tw_exp_hit hit);
    if (hit.edge_type == 2 && !hit.tot_ovf) return hit.cycle + longint'(hit.raw_width / FINE_ONE);
    return hit.cycle;
  endfunction

  // Expected conversion of a hit; bypass when CAL_CTRL.mode was BYPASS in its cycle
  function void resolve(tw_exp_hit hit, bit bypass);
    longint first;
    longint last;
    int candidates[$];
    bit raw;
    int fine;
    int fine_tol;
    int width;
    int width_tol;

    if (!hit.raw_kept) begin
      hit.raw_fine = hit.fine;
      hit.raw_fine_tol = hit.fine_tol;
      hit.raw_width = hit.width;
      hit.raw_width_tol = hit.width_tol;
      hit.raw_kept = 1'b1;
    end
    hit.has_alt = 1'b0;
    hit.used_alt = 1'b0;
    hit.width_linear = 1'b0;

    // Lookup window of the record
    first = record_cycle(hit) + lookup_min;
    last = record_cycle(hit) + lookup_max;
    if (hit.tot_ovf) last = hit.cycle + overflow_max + lookup_max;

    // Tables that can be in force somewhere in the window
    for (int i = 0; i < tables[hit.channel].size(); i++) begin
      tw_cal_table table_item = tables[hit.channel][i];
      bit later_in_force = (i + 1 < tables[hit.channel].size()) &&
          tables[hit.channel][i+1].swap_last <= first;
      if (table_item.swap_first > last || later_in_force) continue;
      candidates.push_back(i);
    end

    if (bypass || candidates.size() == 0) begin
      hit.raw = 1'b1;
      hit.fine = hit.raw_fine;
      hit.fine_tol = hit.raw_fine_tol;
      hit.width = hit.raw_width;
      hit.width_tol = hit.raw_width_tol;
      hit.table_epoch = -1;
      return;
    end

    hit.table_epoch = candidates[0];
    convert(hit, tables[hit.channel][candidates[0]], raw, fine, fine_tol, width, width_tol);
    hit.raw = raw;
    hit.fine = fine;
    hit.fine_tol = fine_tol;
    hit.width = width;
    hit.width_tol = width_tol;
    hit.width_linear = !raw && hit.edge_type == 2 && !hit.tot_ovf;
    if (candidates.size() > 1) begin
      hit.alt_epoch = candidates[candidates.size()-1];
      convert(hit, tables[hit.channel][hit.alt_epoch], raw, fine, fine_tol, width, width_tol);
      hit.has_alt = 1'b1;
      hit.alt_raw = raw;
      hit.alt_fine = fine;
      hit.alt_fine_tol = fine_tol;
      hit.alt_width = width;
      hit.alt_width_tol = width_tol;
    end
  endfunction

  // CHECKS AFTER MATCHING
  // Two unpredicted tables both accept any fine near the true time, so a
  // hit that could use either tells nothing about which one it used.
  function bit distinguishable(tw_exp_hit hit);
    tw_cal_table first = tables[hit.channel][hit.table_epoch];
    tw_cal_table second = tables[hit.channel][hit.alt_epoch];
    return (!first.valid || first.known) && (!second.valid || second.known);
  endfunction

  // Hits of one channel reach the lookup in time order, so once one of them
  // used the newer table no later one may use the older.
  function void check_order(tw_exp_hit hits[$], int epoch);
    for (int channel = 0; channel < num_channels; channel++) begin
      tw_exp_hit near[$];
      foreach (hits[i]) begin
        if (hits[i].epoch == epoch && hits[i].channel == channel && hits[i].matched &&
            hits[i].has_alt && distinguishable(hits[i])) begin
          near.push_back(hits[i]);
        end
      end
      near.sort() with (record_cycle(item));
      for (int i = 0; i < near.size(); i++) begin
        for (int j = i + 1; j < near.size(); j++) begin
          if (near[i].used_alt && !near[j].used_alt && near[j].alt_epoch == near[i].alt_epoch &&
              record_cycle(near[j]) > record_cycle(near[i])) begin
            report($sformatf(
                   "ch %0d: hit of cycle %0d used the older table after the hit of cycle %0d used the newer",
                   channel,
                   near[j].cycle,
                   near[i].cycle
                   ));
          end
        end
        order_checked++;
      end
    end
  endfunction

  // Within one table, one code gives one fine and fine falls as the code rises
  function void check_tables(tw_exp_hit hits[$], int epoch);
    for (int channel = 0; channel < num_channels; channel++) begin
      for (int index = 0; index < tables[channel].size(); index++) begin
        int fine_of[int];
        int codes[$];
        if (!tables[channel][index].valid) continue;
        foreach (hits[i]) begin
          tw_exp_hit hit = hits[i];
          int used;
          if (hit.epoch != epoch || hit.channel != channel || !hit.matched) continue;
          if (hit.raw_fine_tol != 0 || hit.got_word[53]) continue;
          if (hit.has_alt && !distinguishable(hit)) continue;
          used = hit.used_alt ? hit.alt_epoch : hit.table_epoch;
          if (used != index) continue;
          if (fine_of.exists(hit.raw_fine)) begin
            if (fine_of[hit.raw_fine] != int'(hit.got_word[35:24])) begin
              report($sformatf(
                     "ch %0d table %0d: code %0d converted to fine %0d and %0d",
                     channel,
                     index,
                     hit.raw_fine,
                     fine_of[hit.raw_fine],
                     hit.got_word[35:24]
                     ));
            end
          end else begin
            fine_of[hit.raw_fine] = int'(hit.got_word[35:24]);
            codes.push_back(hit.raw_fine);
          end
        end
        codes.sort();
        for (int i = 1; i < codes.size(); i++) begin
          if (fine_of[codes[i]] > fine_of[codes[i-1]]) begin
            report($sformatf(
                   "ch %0d table %0d: code %0d fine %0d above code %0d fine %0d",
                   channel,
                   index,
                   codes[i],
                   fine_of[codes[i]],
                   codes[i-1],
                   fine_of[codes[i-1]]
                   ));
          end
          table_pairs_checked++;
        end
      end
    end
  endfunction

endclass
