// Channel clock gates as the ports and the active configuration determine them, and the activity flag check.
class tw_power_model;

  localparam int DEPTH = 7;  // front-end stages a snapshot passes before its records are queued
  localparam int KEEP = 64;  // cycles of history kept

  int num_channels;
  tw_ref_model model;

  // PORT HISTORY
  local logic [383:0] last_snapshot[];
  local bit last_activity_bit[];
  local bit half_history[longint];
  local longint last_cycle;
  local bit have_last;

  // GATE STATE
  local longint wake_cycle[];  // last wake-up
  local longint high_from[];  // first cycle of the current high level at tap 0, or -1
  local bit was_closed[];

  // Gate state of each channel in each recent cycle
  tw_gate_expect_e expect_of[longint][];
  bit test_mode_of[longint];

  // RESULTS
  int activity_checks;
  int activity_errors;
  int gated_checks;
  int open_checks;
  int gated_errors;
  int wake_ups;
  int closings;

  function new(int num_channels, tw_ref_model model);
    this.num_channels = num_channels;
    this.model = model;
    last_snapshot = new[num_channels];
    last_activity_bit = new[num_channels];
    wake_cycle = new[num_channels];
    high_from = new[num_channels];
    was_closed = new[num_channels];
    reset();
  endfunction

  // A reset counts as a configuration change at cycle 0, so every channel
  // wakes in cycle 2
  function void reset();
    have_last = 1'b0;
    half_history.delete();
    expect_of.delete();
    test_mode_of.delete();
    for (int channel = 0; channel < num_channels; channel++) begin
      wake_cycle[channel] = 2;
      high_from[channel] = -1;
      was_closed[channel] = 1'b0;
    end
  endfunction

  local function bit has_transition(logic [383:0] snapshot, bit half);
    int step = half ? 2 : 1;
    for (int tap = step; tap < 384; tap += step) begin
      if (snapshot[tap] != snapshot[0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Front-end configuration of one channel differs between two snapshots
  local function bit front_end_changed(tw_cfg older, tw_cfg newer, int channel);
    return older.ch_en[channel] != newer.ch_en[channel] || older.edge_mode != newer.edge_mode ||
        older.half != newer.half || older.tot_max != newer.tot_max ||
        older.tdl_span != newer.tdl_span || (older.cal_mode == 2) != (newer.cal_mode == 2);
  endfunction

  // PORT SAMPLE OF ONE CYCLE
  // Called once a cycle with what the ports held in that cycle. Returns the
  // activity mismatches found, as text.
  function string sample (longint cycle, logic [383:0] snapshots[], bit activity[], bit half,
                          bit test_mode);
    string text = "";
    bit consecutive = have_last && last_cycle == cycle - 1;
    tw_cfg active = model.cfg_at(cycle);
    tw_cfg previous = model.cfg_at(cycle - 1);
    tw_cfg on_port = model.cfg_at(cycle - 3);  // snapshot on the port
    tw_cfg announced = model.cfg_at(cycle - 2);  // snapshot the flag announces

    // ACTIVITY ONE CYCLE AHEAD OF ITS SNAPSHOT
    // The snapshot on the port in this cycle was sampled at the end of cycle
    // - 3, in that cycle's resolution.
    half_history[cycle] = half;
    if (half_history.exists(cycle - 8)) half_history.delete(cycle - 8);
    if (consecutive && half_history.exists(cycle - 3)) begin
      for (int channel = 0; channel < num_channels; channel++) begin
        bit expected = has_transition(snapshots[channel], half_history[cycle-3]) ||
            snapshots[channel][0] != last_snapshot[channel][0];
        activity_checks++;
        if (last_activity_bit[channel] != expected) begin
          activity_errors++;
          if (activity_errors <= 10) begin
            text = {
              text,
              $sformatf(
                  " ch %0d cycle %0d: activity %b, its snapshot %s",
                  channel,
                  cycle - 1,
                  last_activity_bit[channel],
                  expected ? "moved" : "is quiet"
              )
            };
          end
        end
      end
    end

    // GATE STATE IN THIS CYCLE
    // Taken from the last wake-up before this cycle; a wake-up opens the
    // gate from the next cycle.
    expect_of[cycle] = new[num_channels];
    test_mode_of[cycle] = test_mode;
    if (expect_of.exists(cycle - KEEP)) expect_of.delete(cycle - KEEP);
    if (test_mode_of.exists(cycle - KEEP)) test_mode_of.delete(cycle - KEEP);
    for (int channel = 0; channel < num_channels; channel++) begin
      bit enabled = on_port.ch_en[channel];
      // PWR_CTRL acts from the cycle after the boundary, set or cleared
      tw_cfg power = (cycle > 0) ? previous : active;
      int idle = power.idle_cycles > DEPTH ? power.idle_cycles : DEPTH;
      bit closed;
      bit unsure = 1'b0;

      if (!snapshots[channel][0]) high_from[channel] = -1;
      else if (high_from[channel] < 0) high_from[channel] = cycle;

      if (!enabled) begin
        closed = cycle >= wake_cycle[channel] + 3 + DEPTH;
      end else if (!power.idle_gate) begin
        closed = 1'b0;
      end else begin
        closed = cycle >= wake_cycle[channel] + 3 + longint'(idle) || was_closed[channel];
        // An open TOT pulse keeps the gate open until the block closes it
        // at TOT_MAX, a few cycles after the line shows it
        if (on_port.edge_mode == 2 && high_from[channel] >= 0) begin
          longint held = cycle - high_from[channel];
          if (held <= longint'(on_port.tot_max) - 3) closed = 1'b0;
          else if (held <= longint'(on_port.tot_max) + DEPTH + 6) unsure = 1'b1;
        end
      end
      if (closed && !was_closed[channel]) closings++;
      was_closed[channel] = closed;
      expect_of[cycle][channel] = unsure ? EITHER : closed ? MUST_GATE : MUST_OPEN;

      // WAKE-UPS IN THIS CYCLE
      if ((activity[channel] && announced.ch_en[channel]) ||
          front_end_changed(on_port, announced, channel)) begin
        wake_cycle[channel] = cycle;
        was_closed[channel] = 1'b0;
        wake_ups++;
      end
      last_snapshot[channel] = snapshots[channel];
      last_activity_bit[channel] = activity[channel];
    end
    have_last  = 1'b1;
    last_cycle = cycle;
    return text;
  endfunction

  function longint last_wake(int channel);
    return wake_cycle[channel];
  endfunction

  // GATED READ
  // Bit c of a read whose first access cycle is r is the gate state of
  // channel c in cycle r - 1, and 0 under test mode.
  function string check_read(longint first_access, int first_channel, logic [31:0] value);
    string text = "";
    longint cycle = first_access - 1;
    if (!expect_of.exists(cycle)) begin
      gated_errors++;
      return $sformatf(" no gate state for cycle %0d", cycle);
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      int channel = first_channel + bit_index;
      tw_gate_expect_e state;
      if (channel >= num_channels) begin
        if (value[bit_index] !== 1'b0) begin
          gated_errors++;
          text = {text, $sformatf(" bit %0d of a missing channel set", bit_index)};
        end
        continue;
      end
      state = test_mode_of[cycle] ? MUST_OPEN : expect_of[cycle][channel];
      if (state == EITHER) continue;
      if (state == MUST_GATE) gated_checks++;
      else open_checks++;
      if (value[bit_index] !== (state == MUST_GATE)) begin
        gated_errors++;
        text = {
          text,
          $sformatf(
              " ch %0d reads %b for cycle %0d, expected %0d (last wake-up %0d)",
              channel,
              value[bit_index],
              cycle,
              state == MUST_GATE,
              wake_cycle[channel]
          )
        };
      end
    end
    return text;
  endfunction

endclass
