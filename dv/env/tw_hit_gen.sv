// Directed and Poisson hit generators that feed the delay-line model.
class tw_hit_gen;

  tw_tdl_model line;
  real period_ps;
  real min_gap_ps = 500.0;  // between two edges of one channel
  real late_guard_ps = 30.0;  // edges kept this far from the sampling edge
  real start_guard_ps;  // edges kept this far after the start of a cycle
  bit allow_late;
  bit no_straddle;  // pulses never contain a frame boundary
  int generated;

  local real last_time[];
  local real previous_time[];

  function new(tw_tdl_model line);
    this.line = line;
    period_ps = line.period_ps;
    last_time = new[line.num_channels];
    previous_time = new[line.num_channels];
    restart();
  endfunction

  function void restart();
    foreach (last_time[i]) last_time[i] = -1.0e9;
    foreach (previous_time[i]) previous_time[i] = -2.0e9;
  endfunction

  function real cycle_start(longint cycle);
    return real'(cycle) * period_ps;
  endfunction

  // Keeps a time off the last picoseconds of its cycle
  function real guard(real time_ps);
    real tau = time_ps - $floor(time_ps / period_ps) * period_ps;
    if (!allow_late && tau > period_ps - late_guard_ps) return time_ps - late_guard_ps - 10.0;
    if (tau < start_guard_ps) return time_ps + start_guard_ps;
    return time_ps;
  endfunction

  // A missed edge at clean code 1 or 2 is first shown by the next snapshot
  function bit edge_at(int channel, real time_ps, bit rising, bit missed = 1'b0);
    tw_edge edge_item;
    if (time_ps < last_time[channel] + min_gap_ps) return 1'b0;
    if ($floor(previous_time[channel] / period_ps) == $floor(time_ps / period_ps)) return 1'b0;
    edge_item = new(channel, time_ps, rising, period_ps);
    edge_item.force_miss = missed;
    line.add_edge(edge_item);
    previous_time[channel] = last_time[channel];
    last_time[channel] = time_ps;
    generated++;
    return 1'b1;
  endfunction

  // One pulse; both edges or none
  function bit pulse(int channel, real rise_ps, real fall_ps);
    if (rise_ps < last_time[channel] + min_gap_ps || fall_ps < rise_ps + min_gap_ps) return 1'b0;
    if (!room_for(channel, rise_ps, fall_ps)) return 1'b0;
    void'(edge_at(channel, rise_ps, 1'b1));
    void'(edge_at(channel, fall_ps, 1'b0));
    return 1'b1;
  endfunction

  // Pulse of a signal that crosses the threshold at arrival_ps, seen by a
  // discriminator with walk: the leading edge comes walk_ps(width) late, and
  // the width is the time over threshold. Refused when the guards would
  // move an edge.
  function bit walked_pulse(int channel, real arrival_ps, real width_ps);
    real rise = arrival_ps + line.walk_ps(width_ps);
    real fall = rise + width_ps;
    if (guard(rise) != rise || guard(fall) != fall) return 1'b0;
    return pulse(channel, rise, fall);
  endfunction

  // Pulse whose rising edge lands at a given clean code of a cycle
  function bit pulse_at_code(int channel, longint cycle, int code, real width_ps);
    real rise = line.time_for_code(channel, cycle, code);
    return pulse(channel, rise, rise + width_ps);
  endfunction

  // Poisson pulses at a rate per channel over a range of cycles
  function int poisson(int channel, longint first_cycle, longint last_cycle, real rate_mhz,
                       real min_width_ps, real max_width_ps);
    real now = cycle_start(first_cycle);
    real stop = cycle_start(last_cycle);
    real mean_ps = 1.0e6 / rate_mhz;
    int  count = 0;
    forever begin
      real uniform = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
      real rise;
      real fall;
      now += -mean_ps * $ln(uniform);
      if (now >= stop) break;
      rise = guard(now);
      fall = guard(
          rise + min_width_ps + (max_width_ps - min_width_ps) * real'($urandom_range(
              10000)) / 10000.0
      );
      if (fall >= stop) break;
      if (no_straddle && $floor(rise / (4096.0 * period_ps)) != $floor(fall / (4096.0 * period_ps)))
        continue;
      if (pulse(channel, rise, fall)) count++;
    end
    return count;
  endfunction

  // At most two edges of one channel in a clock period
  local function bit room_for(int channel, real first_ps, real second_ps);
    real cycle_of_first = $floor(first_ps / period_ps);
    if ($floor(
            second_ps / period_ps
        ) == cycle_of_first && $floor(
            last_time[channel] / period_ps
        ) == cycle_of_first) begin
      return 1'b0;
    end
    if ($floor(
            previous_time[channel] / period_ps
        ) == cycle_of_first && $floor(
            last_time[channel] / period_ps
        ) == cycle_of_first) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
