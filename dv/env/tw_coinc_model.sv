// Coincidences of channel pairs and the triggers they make, beside the pin's.
class tw_coinc_model;

  localparam int PAIRS = 32;
  localparam int SOURCE_EXTERNAL = 0;
  localparam int SOURCE_COINCIDENCE = 1;
  localparam int SOURCE_EITHER = 2;
  localparam int MAX_WINDOW = 7;

  // SPECIFICATION CONSTANTS
  int d_coinc = 12;  // stamp t minus the cycle e of the later edge
  int d_take_part = 9;  // an edge takes part by the source in force in cycle s + 9
  int d_output = 3;  // o_coinc is high in cycles t + 3 and t + 4
  int d_count = 4;  // a read from t + 4 on sees the coincidence or trigger

  tw_ref_model model;
  int num_channels;

  // PER EPOCH
  longint next_cycle;  // next cycle e to decide
  bit triggered_before;
  longint last_stamp;  // stamp t0 of the last internal trigger
  int last_holdoff;  // hold-off in force in cycle t0
  longint coincidences[$];  // stamp t of every coincidence
  longint internal_stamps[$];  // internal triggers not yet numbered
  longint pin_stamps[$];  // pin edges not yet numbered
  longint pulse_cycles[$];  // cycles in which o_coinc must be high
  longint made;  // internal triggers
  longint merged;  // internal triggers that a pin edge joined
  longint pins_ignored;
  longint held;  // coincidences in a hold-off

  function new(tw_ref_model model);
    this.model = model;
    num_channels = model.num_channels;
    reset();
  endfunction

  function void reset();
    next_cycle = 0;
    triggered_before = 1'b0;
    coincidences.delete();
    internal_stamps.delete();
    pin_stamps.delete();
    pulse_cycles.delete();
    made = 0;
    merged = 0;
    pins_ignored = 0;
    held = 0;
  endfunction

  function bit takes_coincidence(int source);
    return source == SOURCE_COINCIDENCE || source == SOURCE_EITHER;
  endfunction

  function bit takes_pin(int source);
    return source == SOURCE_EXTERNAL || source == SOURCE_EITHER;
  endfunction

  // A leading edge of the channel in cycle e that takes part: the source in
  // force in cycle s + 9 includes COINCIDENCE
  function bit has_lead(int channel, longint cycle);
    if (channel >= num_channels || cycle < 0) return 1'b0;
    for (int i = 0; i < model.lead_cycles[channel].size(); i++) begin
      if (model.lead_cycles[channel][i] == cycle &&
          takes_coincidence(model.cfg_at(model.lead_seen[channel][i] + d_take_part).coinc_source)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit lead_within(int channel, longint first, longint last);
    for (longint cycle = first; cycle <= last; cycle++) begin
      if (has_lead(channel, cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pair i fires in cycle e under the given configuration
  function bit pair_fires(tw_cfg cfg, int pair, longint cycle);
    int a = cfg.pair_a[pair];
    int b = cfg.pair_b[pair];
    int window = cfg.coinc_window;
    if (!cfg.pair_en[pair] || a == b || a >= num_channels || b >= num_channels) return 1'b0;
    if (has_lead(a, cycle) && lead_within(b, cycle - window, cycle)) return 1'b1;
    if (has_lead(b, cycle) && lead_within(a, cycle - window, cycle)) return 1'b1;
    return 1'b0;
  endfunction

  // A coincidence whose later edge is in cycle e, under the configuration
  // in force in its stamp's cycle
  function bit coincidence_at(longint cycle);
    tw_cfg cfg = model.cfg_at(cycle + d_coinc);
    bit any = 1'b0;
    if (!takes_coincidence(cfg.coinc_source)) return 1'b0;
    for (int channel = 0; channel < num_channels; channel++) begin
      if (has_lead(channel, cycle)) any = 1'b1;
    end
    if (!any) return 1'b0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (pair_fires(cfg, pair, cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void decide(longint cycle);
    longint stamp = cycle + longint'(d_coinc);
    if (!coincidence_at(cycle)) return;
    coincidences.push_back(stamp);
    if (triggered_before && stamp < last_stamp + longint'(last_holdoff)) begin
      held++;
      return;
    end
    triggered_before = 1'b1;
    last_stamp = stamp;
    last_holdoff = model.cfg_at(stamp).coinc_holdoff;
    internal_stamps.push_back(stamp);
    pulse_cycles.push_back(stamp + longint'(d_output));
    pulse_cycles.push_back(stamp + longint'(d_output + 1));
    made++;
  endfunction

  // A pin edge stamped in the given cycle
  function void pin(longint cycle);
    pin_stamps.push_back(cycle);
  endfunction

  // Numbers the triggers stamped up to the given cycle, in stamp order. A pin
  // edge and an internal trigger of one cycle make one trigger, and the
  // source in force in cycle t decides whether a pin edge is taken.
  local function void number_until(longint last);
    forever begin
      longint stamp;
      bit from_pin;
      bit from_unit;
      tw_trigger_event trigger;
      if (pin_stamps.size() == 0 && internal_stamps.size() == 0) break;
      if (pin_stamps.size() == 0) stamp = internal_stamps[0];
      else if (internal_stamps.size() == 0) stamp = pin_stamps[0];
      else stamp = pin_stamps[0] < internal_stamps[0] ? pin_stamps[0] : internal_stamps[0];
      if (stamp > last) break;
      from_pin = pin_stamps.size() > 0 && pin_stamps[0] == stamp;
      from_unit = internal_stamps.size() > 0 && internal_stamps[0] == stamp;
      if (from_pin) void'(pin_stamps.pop_front());
      if (from_unit) void'(internal_stamps.pop_front());
      if (from_pin && !takes_pin(model.cfg_at(stamp).coinc_source)) begin
        pins_ignored++;
        from_pin = 1'b0;
      end
      if (!from_pin && !from_unit) continue;
      if (from_pin && from_unit) merged++;
      trigger = model.add_trigger(stamp);
      trigger.internal = from_unit;
    end
  endfunction

  // Called once the edges of every cycle before the given count are known
  // and every pin edge before it has been noted
  function void step(longint count);
    while (next_cycle < count) begin
      decide(next_cycle);
      next_cycle++;
    end
    number_until(count - 1);
    prune(count);
  endfunction

  local function void prune(longint count);
    for (int channel = 0; channel < num_channels; channel++) begin
      while (model.lead_cycles[channel].size() > 0 &&
             model.lead_cycles[channel][0] < count - 4 * MAX_WINDOW) begin
        void'(model.lead_cycles[channel].pop_front());
        void'(model.lead_seen[channel].pop_front());
      end
    end
  endfunction

  // Coincidences whose stamp lies in a range
  function int coincidences_in(longint first, longint last);
    int total = 0;
    foreach (coincidences[i]) begin
      if (coincidences[i] >= first && coincidences[i] <= last) total++;
    end
    return total;
  endfunction

  // Internal triggers decided and not yet numbered, stamped up to a cycle
  function int pending_until(longint last);
    int total = 0;
    foreach (internal_stamps[i]) begin
      if (internal_stamps[i] <= last) total++;
    end
    return total;
  endfunction

endclass
