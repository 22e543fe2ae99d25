// Transaction-level reference model of the block's hits and configuration.
class tw_ref_model;

  localparam int FRAME_CYCLES = 4096;
  localparam int P0_WARMUP = 8;  // lone edges near tap 0 after which P0 counts as measured
  localparam int OVF_WIDTH = 2 ** 21 - 1;

  int num_channels;
  int epoch;

  // CONFIGURATION
  tw_cfg written;  // values the registers read back
  tw_cfg schedule[$];  // active configuration from each boundary on
  longint schedule_from[$];
  bit apply_pending;
  longint apply_boundary;
  longint apply_active;  // boundary from which the last APPLY's values are active
  tw_cfg waiting;  // APPLY values that wait for a place in the readout queue
  longint full_from = -1;  // boundaries of a full readout queue, as the testbench
  longint full_until = -1;  // arranges them: from full_from up to full_until

  // HITS
  tw_exp_hit hits[$];  // every expected hit of every epoch
  int enc_err_count;  // expected ENC_ERR counter of the epoch
  int edges_seen;
  int edges_suppressed;
  tw_cal_model cal;  // set by calibration tests, every hit RAW without it
  tw_walk_model walk;
  longint walk_free_from[2];  // see walk_bank_state

  typedef struct {
    longint after;  // first cycle after the transfer
    logic [63:0] data;
  } walk_sent_t;
  walk_sent_t walk_sent[$];  // words of the epoch as transferred, see walk_bank_rule

  // TRIGGERS
  tw_trigger_event triggers[$];  // every trigger of every epoch
  longint trigger_count;  // triggers of the epoch, the next event number

  // LEADING EDGES
  // Every leading edge of the epoch for the coincidence model: its reported
  // cycle e after any late correction, and the cycle s of the snapshot that
  // first showed it
  longint lead_cycles[][$];
  longint lead_seen[][$];

  // PER CHANNEL
  int p0_count[];
  bit p0_measured[];
  bit p0_half[];
  int p0_span[];
  bit tot_open[];
  tw_exp_hit tot_lead[];
  int tot_max_of[];
  longint tot_seen[];  // snapshot that showed the open pulse's rising edge
  bit tot_dropping[];  // pulse closed by overflow, its falling edge is dropped

  // CLUSTERING
  // The cluster finder is built with the first edge that takes part. A
  // simulator seeds every new object from the random state of the thread
  // that builds it, so building it earlier would change every random
  // stimulus drawn after it, also in runs with clustering off.
  localparam int CLUSTER_LAG = 2;  // cycles e taken this far behind the snapshots
  tw_cluster_model clusters;
  local longint record_cycle;  // cycle e and snapshot of the edge or overflow being handled
  local longint record_seen;

  function new(int num_channels);
    this.num_channels = num_channels;
    p0_count = new[num_channels];
    p0_measured = new[num_channels];
    p0_half = new[num_channels];
    p0_span = new[num_channels];
    tot_open = new[num_channels];
    tot_lead = new[num_channels];
    tot_max_of = new[num_channels];
    tot_seen = new[num_channels];
    tot_dropping = new[num_channels];
    lead_cycles = new[num_channels];
    lead_seen = new[num_channels];
    epoch = -1;
    walk = new(num_channels);
    reset();
  endfunction

  // A reset of the block restarts the time base and every register
  function void reset();
    tw_cfg reset_cfg = new();
    foreach (triggers[i]) begin
      if (triggers[i].epoch == epoch) place_window(triggers[i]);
    end
    trigger_count = 0;
    epoch++;
    walk.reset(epoch);
    if (clusters != null) clusters.reset(epoch);
    walk_free_from[0] = -1;
    walk_free_from[1] = -1;
    walk_open_event = -1;
    walk_sent.delete();
    walk_rule_cache.delete();
    walk_trailer_at.delete();
    written = reset_cfg.copy();
    schedule.delete();
    schedule_from.delete();
    schedule.push_back(reset_cfg);
    schedule_from.push_back(0);
    apply_pending = 1'b0;
    apply_active = 0;
    waiting = null;
    full_from = -1;
    full_until = -1;
    enc_err_count = 0;
    for (int channel = 0; channel < num_channels; channel++) begin
      p0_count[channel] = 0;
      p0_measured[channel] = 1'b0;
      p0_half[channel] = 1'b0;
      p0_span[channel] = 268;
      tot_open[channel] = 1'b0;
      tot_dropping[channel] = 1'b0;
      lead_cycles[channel].delete();
      lead_seen[channel].delete();
    end
  endfunction

  function tw_cfg cfg_at(longint cycle);
    release_waiting(cycle);
    for (int i = schedule.size() - 1; i >= 0; i--) begin
      if (schedule_from[i] <= cycle) return schedule[i];
    end
    return schedule[0];
  endfunction

  // Configuration that becomes active at a boundary, made from the last one
  local function tw_cfg change_at(longint boundary);
    int last;
    release_waiting(boundary);
    last = schedule.size() - 1;
    if (schedule_from[last] > boundary) begin
      $fatal(1, "model: configuration change at %0d before %0d", boundary, schedule_from[last]);
    end
    if (schedule_from[last] != boundary) begin
      schedule.push_back(schedule[last].copy());
      schedule_from.push_back(boundary);
    end
    return schedule[schedule.size()-1];
  endfunction

  local function logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                    logic [3:0] strb);
    logic [31:0] value = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) value[8*lane+:8] = new_value[8*lane+:8];
    end
    return value;
  endfunction

  function logic [31:0] read_back(logic [11:0] addr);
    case (addr)
      12'h010: return written.ch_en[31:0];
      12'h014: return written.ch_en[63:32];
      12'h018: begin
        return {
          18'd0,
          1'(written.walk_bank),
          written.walk,
          3'd0,
          written.half,
          2'd0,
          2'(written.edge_mode),
          3'd0,
          written.triggered
        };
      end
      12'h01C: return 32'(written.tot_max);
      12'h020: return 32'(written.tdl_span);
      12'h030: return 32'(written.trig_lat);
      12'h034: return 32'(written.trig_win);
      12'h038: return {19'd0, 5'(written.hits_log2), 6'd0, 2'(written.cal_mode)};
      12'h03C: return 32'(written.cal_timeout);
      12'h040: return {8'd0, 16'(written.idle_cycles), 7'd0, written.idle_gate};
      12'h044: begin
        return {
          4'd0, 12'(written.coinc_holdoff), 9'd0, 3'(written.coinc_window), 2'd0,
          2'(written.coinc_source)
        };
      end
      12'h090: return {25'd0, 3'(written.cluster_window), 3'd0, written.cluster_en};
      12'h094: return written.cluster_break[31:0];
      12'h098: return written.cluster_break[63:32];
      default: begin
        if (walk.is_walk_register(addr)) return walk.read_back(addr);
        if (addr >= 12'h200 && addr < 12'h280 && addr[1:0] == 2'd0) begin
          int pair = int'((addr - 12'h200) >> 2);
          return {
            written.pair_en[pair], 17'd0, 6'(written.pair_b[pair]), 2'd0, 6'(written.pair_a[pair])
          };
        end
        return 32'd0;
      end
    endcase
  endfunction

  // REGISTER WRITE
  // done_count is the count of the cycle that the completing rising edge
  // starts. A write completing on a boundary counts for the next one.
  function void apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                          longint done_count);
    longint boundary = (done_count / FRAME_CYCLES + 1) * FRAME_CYCLES;
    logic [31:0] value = merge(read_back(addr), data, strb);
    tw_cfg next;
    case (addr)
      12'h010: written.ch_en[31:0] = value;
      12'h014: written.ch_en[63:32] = value;
      12'h018: begin
        written.triggered = value[0];
        written.edge_mode = int'(value[5:4]);
        written.half = value[8];
        written.walk = value[12];
        written.walk_bank = int'(value[13]);
      end
      12'h01C: written.tot_max = int'(value[8:0]);
      12'h020: begin
        written.tdl_span = int'(value[8:0]);
        if (written.tdl_span < 193) written.tdl_span = 193;
        if (written.tdl_span > 384) written.tdl_span = 384;
      end
      12'h024: begin
        if (data[0] && strb[0]) apply(boundary);
      end
      12'h030: begin
        written.trig_lat = int'(value[12:0]);
        next = change_at(boundary);
        next.trig_lat = written.trig_lat;
      end
      12'h034: begin
        written.trig_win = int'(value[11:0]);
        next = change_at(boundary);
        next.trig_win = written.trig_win;
      end
      12'h038: begin
        written.cal_mode  = int'(value[1:0]);
        written.hits_log2 = int'(value[12:8]);
        if (written.hits_log2 < 12) written.hits_log2 = 12;
        if (written.hits_log2 > 26) written.hits_log2 = 26;
        next = change_at(boundary);
        next.cal_mode = written.cal_mode;
        next.hits_log2 = written.hits_log2;
      end
      12'h03C: begin
        written.cal_timeout = int'(value[15:0]);
        next = change_at(boundary);
        next.cal_timeout = written.cal_timeout;
      end
      12'h040: begin
        written.idle_gate = value[0];
        written.idle_cycles = int'(value[23:8]);
        next = change_at(boundary);
        next.idle_gate = written.idle_gate;
        next.idle_cycles = written.idle_cycles;
      end
      12'h044: begin
        written.coinc_source = (value[1:0] == 2'd3) ? 0 : int'(value[1:0]);
        written.coinc_window = int'(value[6:4]);
        written.coinc_holdoff = int'(value[27:16]);
        if (written.coinc_holdoff < 4) written.coinc_holdoff = 4;
        next = change_at(boundary);
        next.coinc_source = written.coinc_source;
        next.coinc_window = written.coinc_window;
        next.coinc_holdoff = written.coinc_holdoff;
      end
      12'h090: begin
        written.cluster_en = value[0];
        written.cluster_window = int'(value[6:4]);
        next = change_at(boundary);
        next.cluster_en = written.cluster_en;
        next.cluster_window = written.cluster_window;
      end
      12'h094: begin
        written.cluster_break[31:0] = value;
        next = change_at(boundary);
        next.cluster_break[31:0] = value;
      end
      12'h098: begin
        written.cluster_break[63:32] = value;
        next = change_at(boundary);
        next.cluster_break[63:32] = value;
      end
      default: begin
        if (walk.is_walk_register(addr)) walk.write_accepted(addr, data, strb, done_count);
        if (addr >= 12'h200 && addr < 12'h280 && addr[1:0] == 2'd0) begin
          int pair = int'((addr - 12'h200) >> 2);
          written.pair_a[pair] = int'(value[5:0]);
          written.pair_b[pair] = int'(value[13:8]);
          written.pair_en[pair] = value[31];
          next = change_at(boundary);
          next.pair_a[pair] = written.pair_a[pair];
          next.pair_b[pair] = written.pair_b[pair];
          next.pair_en[pair] = written.pair_en[pair];
        end
      end
    endcase
  endfunction

  // APPLY
  local function void copy_shadows(tw_cfg source, tw_cfg target);
    target.ch_en = source.ch_en;
    target.triggered = source.triggered;
    target.edge_mode = source.edge_mode;
    target.half = source.half;
    target.walk = source.walk;
    target.walk_bank = source.walk_bank;
    target.tot_max = source.tot_max;
    target.tdl_span = source.tdl_span;
  endfunction

  // Values that change the readout mode at a boundary where the readout
  // queue is full wait for the first boundary with a free place, and a later
  // APPLY replaces them. Values that keep the mode in force need no place.
  local function void apply(longint boundary);
    bit in_force = cfg_at(boundary - 1).triggered;
    if (written.triggered != in_force && boundary >= full_from && boundary < full_until) begin
      waiting = written.copy();
      apply_active = full_until;
      return;
    end
    waiting = null;
    copy_shadows(written, change_at(boundary));
    apply_active = boundary;
  endfunction

  local function void release_waiting(longint cycle);
    tw_cfg values = waiting;
    if (values == null || cycle < full_until) return;
    waiting = null;
    copy_shadows(values, change_at(full_until));
  endfunction

  // The testbench keeps every place of the readout queue taken at the
  // boundaries from first_boundary on, and frees one before free_boundary
  function void queue_full_between(longint first_boundary, longint free_boundary);
    full_from  = first_boundary;
    full_until = free_boundary;
  endfunction

  // APPLY reads 1 from the write until the cycle its values become active.
  // A read near that boundary may see either value.
  function bit apply_reads(longint cycle);
    return cycle < apply_active;
  endfunction

  // EDGES
  local function void emit(tw_exp_hit hit);
    hit.epoch = epoch;
    hit.raw   = 1'b1;  // no table is valid before the code-density engine swaps one in
    hit.emitted = 1'b1;
    hit.list_index = hits.size();
    hit.done_seen = record_seen;
    if (hit.edge_type == 2) begin
      hit.end_cycle = record_cycle;
      hit.end_seen  = record_seen;
    end
    hits.push_back(hit);
    if (cal != null) cal.on_hit(hit, cfg_at(hit.cycle).cal_mode == 2);
  endfunction

  local function void close_overflow(int channel);
    tw_exp_hit hit = tot_lead[channel];
    hit.tot_ovf = 1'b1;
    hit.width   = OVF_WIDTH;
    emit(hit);
    tot_open[channel] = 1'b0;
  endfunction

  function void process_edge(tw_edge edge_item);
    int channel = edge_item.channel;
    tw_cfg cfg = cfg_at(edge_item.seen_cycle);
    tw_exp_hit hit;
    int code;

    edges_seen++;
    if (edge_item.suppressed || !cfg.ch_en[channel]) begin
      edges_suppressed++;
      return;
    end

    // P0 RESTARTS FROM TDL_SPAN
    if (cfg.half != p0_half[channel] || cfg.tdl_span != p0_span[channel]) begin
      p0_half[channel] = cfg.half;
      p0_span[channel] = cfg.tdl_span;
      p0_measured[channel] = 1'b0;
      p0_count[channel] = 0;
    end

    // The encoder counts by its own resolution, the line floats odd taps by its own
    code = cfg.half ? edge_item.code_half : edge_item.code_full;
    hit = new();
    hit.epoch = epoch;
    hit.channel = channel;
    hit.note = edge_item.note;
    hit.triggered = cfg.triggered;
    hit.tau_ps = edge_item.tau_ps;
    hit.walk = cfg.walk;
    hit.walk_bank = cfg.walk_bank;
    if (edge_item.late && p0_measured[channel]) begin
      hit.cycle = edge_item.cycle;
      hit.fine = code - edge_item.p0_estimate;
      hit.fine_tol = edge_item.code_tol;
      hit.late = 1'b1;
    end else begin
      hit.cycle = edge_item.seen_cycle;
      hit.fine  = code;
    end
    record_cycle = hit.cycle;
    record_seen  = edge_item.seen_cycle;
    if (edge_item.rising) begin
      lead_cycles[channel].push_back(hit.cycle);
      lead_seen[channel].push_back(edge_item.seen_cycle);
      hit.lead_seen = edge_item.seen_cycle;
      if (cfg.cluster_en) begin
        hit.cluster_part = 1'b1;
        if (clusters == null) begin
          clusters = new(num_channels);
          clusters.reset(epoch);
        end
        clusters.add_edge(hit);
      end
    end
    if (!edge_item.late && edge_item.lone && code <= 2) begin
      p0_count[channel]++;
      if (p0_count[channel] >= P0_WARMUP) p0_measured[channel] = 1'b1;
    end

    case (cfg.edge_mode)
      0: begin
        if (edge_item.rising) begin
          hit.edge_type = 0;
          emit(hit);
        end
      end
      1: begin
        hit.edge_type = edge_item.rising ? 0 : 1;
        emit(hit);
      end
      default: begin
        if (edge_item.rising) begin
          hit.edge_type = 2;
          tot_open[channel] = 1'b1;
          tot_lead[channel] = hit;
          tot_max_of[channel] = cfg.tot_max;
          tot_seen[channel] = edge_item.seen_cycle;
          tot_dropping[channel] = 1'b0;
        end else if (tot_open[channel]) begin
          longint cycles = hit.cycle - tot_lead[channel].cycle;
          if (cycles > longint'(tot_max_of[channel])) begin
            close_overflow(channel);
          end else begin
            tw_exp_hit pulse = tot_lead[channel];
            pulse.width = int'(cycles) * 4096 + hit.fine;
            pulse.width_tol = hit.fine_tol;
            pulse.trail_tau_ps = hit.tau_ps;
            emit(pulse);
            tot_open[channel] = 1'b0;
          end
        end else if (tot_dropping[channel]) begin
          tot_dropping[channel] = 1'b0;
        end else begin
          enc_err_count++;
        end
      end
    endcase
  endfunction

  // Called once every edge of the cycle has been processed. A pulse opened
  // by a late-corrected edge was opened under the configuration of the
  // snapshot after its cycle, so the configuration of its own cycle does not
  // close it.
  function void tick(longint cycle);
    tw_cfg cfg = cfg_at(cycle);
    record_cycle = cycle;
    record_seen  = cycle;
    for (int channel = 0; channel < num_channels; channel++) begin
      if (!tot_open[channel] || cycle < tot_seen[channel]) continue;
      if (!cfg.ch_en[channel] || cfg.edge_mode != 2) begin
        close_overflow(channel);
      end else if (cycle - tot_lead[channel].cycle > longint'(tot_max_of[channel])) begin
        close_overflow(channel);
        tot_dropping[channel] = 1'b1;
      end
    end
    take_clusters(cycle - CLUSTER_LAG);
  endfunction

  // CLUSTERING
  // A frame boundary at which some setting becomes active closes every open cluster
  function bit setting_boundary(longint boundary);
    void'(cfg_at(boundary));
    for (int i = 1; i < schedule.size(); i++) begin
      if (schedule_from[i] == boundary) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Takes the leading edges cycle by cycle up to the given one, with the
  // window and breaks in force in each cycle. Cycles with nothing to take
  // and no open cluster are skipped.
  function void take_clusters(longint last);
    if (clusters == null) return;
    while (clusters.next_cycle <= last) begin
      longint cycle = clusters.next_cycle;
      tw_cfg cfg;
      if (clusters.idle()) begin
        cycle = clusters.next_pending(last + 1);
        clusters.next_cycle = cycle;
        if (cycle > last) break;
      end
      cfg = cfg_at(cycle);
      clusters.step(cycle, cfg.cluster_window, cfg.cluster_break, setting_boundary(cycle + 1));
      clusters.next_cycle = cycle + 1;
    end
  endfunction

  // Expected conversion of a hit once the table history is known
  function void resolve_conversion(tw_exp_hit hit);
    if (cal == null) return;
    cal.resolve(hit, cfg_at(hit.cycle).cal_mode == 2);
  endfunction

  function void set_p0_measured(int channel);
    p0_measured[channel] = 1'b1;
  endfunction

  // A readout switch applied for one boundary that found the readout queue
  // full acts from a later boundary instead
  function void defer_readout(longint boundary, longint later);
    bit held = cfg_at(boundary - 1).triggered;
    tw_cfg next = change_at(later);
    next.triggered = cfg_at(boundary).triggered;
    for (int i = 0; i < schedule.size(); i++) begin
      if (schedule_from[i] >= boundary && schedule_from[i] < later) schedule[i].triggered = held;
    end
  endfunction

  // TRIGGERS AND WINDOWS
  // A trigger that rose at the pin during the given cycle
  function tw_trigger_event add_trigger(longint cycle);
    tw_trigger_event trigger = new();
    trigger.epoch = epoch;
    trigger.number = trigger_count;
    trigger.cycle = cycle;
    trigger.triggered = cfg_at(cycle).triggered;
    trigger_count++;
    place_window(trigger);
    triggers.push_back(trigger);
    return trigger;
  endfunction

  local function bit readout_changed(int index);
    return schedule[index].triggered != schedule[index-1].triggered ||
        schedule[index].trig_lat != schedule[index-1].trig_lat;
  endfunction

  // A window is cut at the boundaries where the readout mode or TRIG_LAT
  // changes, so that it only holds hits of its trigger's own configuration.
  // Only valid for a trigger of the current epoch.
  function void place_window(tw_trigger_event trigger);
    tw_cfg  cfg = cfg_at(trigger.cycle);
    longint low = 0;
    longint high = trigger.cycle + 2 * FRAME_CYCLES * 4;
    trigger.start = trigger.cycle - longint'(cfg.trig_lat);
    for (int i = 1; i < schedule.size(); i++) begin
      if (!readout_changed(i)) continue;
      if (schedule_from[i] <= trigger.cycle) low = schedule_from[i];
      else if (schedule_from[i] < high) high = schedule_from[i];
    end
    trigger.first = trigger.start < low ? low : trigger.start;
    trigger.stop  = trigger.start + longint'(cfg.trig_win);
    trigger.cut   = trigger.first != trigger.start;
    if (trigger.stop > high) begin
      trigger.stop = high;
      trigger.cut  = 1'b1;
    end
    if (trigger.stop < trigger.first) trigger.stop = trigger.first;
  endfunction

  // WALK BANKS
  // What the host must see of a bank's busy state in a cycle. A bank is busy
  // while in force, and after it leaves force at boundary B until the unit
  // has taken in the header that ends its hits. The model cannot see the
  // unit, so a test that saw such a header transferred on the stream sets
  // walk_free_from, and the bank counts as free from a few cycles later.
  // Until then the model allows either state.
  localparam int WALK_FREE = 0;
  localparam int WALK_BUSY = 1;
  localparam int WALK_EITHER = 2;
  localparam int WALK_MARGIN = 6;  // cycles around a boundary or a header where either is right

  // The clearing pass runs in cycles 0 to NUM_CHANNELS x 32 - 1
  function int walk_clearing(longint cycle);
    longint clear_end = longint'(num_channels * tw_walk_model::SEGMENTS);
    if (cycle < clear_end - WALK_MARGIN) return WALK_BUSY;
    if (cycle < clear_end + WALK_MARGIN) return WALK_EITHER;
    return WALK_FREE;
  endfunction

  // The last boundary at or before a cycle where MODE.walk_bank left a bank,
  // -1 when there is none in the epoch
  function longint walk_left_at(int bank, longint cycle);
    longint left = -1;
    void'(cfg_at(cycle));
    for (int i = 1; i < schedule.size(); i++) begin
      if (schedule_from[i] > cycle) break;
      if (schedule[i-1].walk_bank == bank && schedule[i].walk_bank != bank) left = schedule_from[i];
    end
    return left;
  endfunction

  function int walk_bank_state(int bank, longint cycle);
    bit in_force_early = cfg_at(cycle - WALK_MARGIN).walk_bank == bank;
    bit in_force_now = cfg_at(cycle).walk_bank == bank;
    bit in_force_late = cfg_at(cycle + WALK_MARGIN).walk_bank == bank;
    longint left = -1;
    int clearing = walk_clearing(cycle);
    if (clearing == WALK_BUSY) return WALK_BUSY;
    if (in_force_early && in_force_now && in_force_late) return WALK_BUSY;
    if (in_force_early || in_force_now || in_force_late) return WALK_EITHER;
    left = walk_left_at(bank, cycle);
    if (left >= 0 && (walk_free_from[bank] < left || cycle < walk_free_from[bank] + WALK_MARGIN)) begin
      return WALK_EITHER;
    end
    return clearing;
  endfunction

  // BANK RULE FROM THE STREAM
  // Once the stream of an epoch is known, a bank's state in a cycle follows
  // from the specification's rule alone. The bank left at B is busy while the
  // unit cannot yet have taken in the first header that frees it (eight or
  // more words ahead of it still wait, or it cannot exist yet) and the idle
  // readout queue rule cannot have acted. It is free from the cycle after
  // that header's transfer, or once the idle rule has surely acted. Between
  // the two the specification allows either state.
  localparam longint WALK_EVENT_GAP = 8192;  // a freeing event's trigger is at least B + this
  localparam longint WALK_IDLE_FROM = 8208;  // the idle rule acts from B + this
  localparam longint WALK_RELEASE = 4;  // cycles from a freeing event to a free bank
  localparam int WALK_AHEAD = 8;  // words ahead of the header that keep the bank busy
  localparam int WALK_TRAILER_AHEAD = 9;  // the same for the last trailer under the idle rule
  localparam longint WALK_TRAILER_GAP = 16;  // last trailer to a free bank under the idle rule
  localparam longint WALK_TAKEN = 8;  // a trigger is taken at the latest this long after t
  localparam longint WALK_NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  local longint walk_rule_cache[string];

  // Frame numbers compare modulo 2^40: of two numbers less than 2^39 apart,
  // the newer lies less than 2^39 ahead of the other.
  function bit walk_newer(logic [39:0] number, logic [39:0] than);
    logic [39:0] distance = number - than;
    return !distance[39];
  endfunction
  local int walk_trailer_at[longint];  // trailer index by event number
  local longint walk_open_event = -1;

  function void walk_sent_add(longint after, logic [63:0] data);
    walk_sent_t word;
    word.after = after;
    word.data = data;
    walk_sent.push_back(word);
    walk_rule_cache.delete();
    if (data[63:62] == 2'b01) walk_open_event = data[61] ? longint'(data[39:0]) : -1;
    if (data[63:62] == 2'b11 && walk_open_event >= 0) begin
      walk_trailer_at[walk_open_event] = walk_sent.size() - 1;
      walk_open_event = -1;
    end
  endfunction

  // Words transferred before a cycle starts
  local function int walk_sent_by(longint cycle);
    int low = 0;
    int high = walk_sent.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (walk_sent[middle].after <= cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  local function tw_trigger_event walk_trigger(longint number);
    foreach (triggers[i]) begin
      if (triggers[i].epoch == epoch && triggers[i].number == number) return triggers[i];
    end
    return null;
  endfunction

  // Index of the trailer of an event, -1 when it was not received
  local function int walk_trailer_of(longint number);
    return walk_trailer_at.exists(number) ? walk_trailer_at[number] : -1;
  endfunction

  // First header that frees the bank left at a boundary, -1 when none was received
  local function int walk_freeing_header(longint left);
    string key = $sformatf("header %0d", left);
    int found = -1;
    if (walk_rule_cache.exists(key)) return int'(walk_rule_cache[key]);
    foreach (walk_sent[i]) begin
      logic [63:0] data = walk_sent[i].data;
      if (data[63:62] != 2'b01) continue;
      if (!data[61] && walk_newer(data[39:0], 40'(left / FRAME_CYCLES))) found = i;
      if (data[61]) begin
        tw_trigger_event trigger = walk_trigger(longint'(data[39:0]));
        if (trigger != null && trigger.cycle >= left + WALK_EVENT_GAP) found = i;
      end
      if (found >= 0) break;
    end
    walk_rule_cache[key] = found;
    return found;
  endfunction

  // Earliest cycle in which the unit can take in a freeing header that was
  // not received: the trigger of an event at least B + 8192, or the start of
  // a frame at or after B in triggerless readout
  local function longint walk_header_possible(longint left);
    longint earliest = WALK_NEVER;
    foreach (triggers[i]) begin
      if (triggers[i].epoch == epoch && triggers[i].triggered &&
          triggers[i].cycle >= left + WALK_EVENT_GAP && triggers[i].cycle < earliest) begin
        earliest = triggers[i].cycle;
      end
    end
    for (int i = 0; i < schedule.size(); i++) begin
      longint from = schedule_from[i] < left ? left : schedule_from[i];
      bit reaches = (i + 1 == schedule.size()) || schedule_from[i+1] > left;
      if (reaches && !schedule[i].triggered && from < earliest) earliest = from;
    end
    return earliest;
  endfunction

  // Triggers of triggered readout with t at most a cycle, and the last
  // trailer among their events; the trailer is -1 when one of them has none
  local function void walk_taken(longint cycle, output int count, output int last_trailer);
    count = 0;
    last_trailer = -1;
    foreach (triggers[i]) begin
      int trailer;
      if (triggers[i].epoch != epoch || !triggers[i].triggered || triggers[i].cycle > cycle) continue;
      count++;
      trailer = walk_trailer_of(triggers[i].number);
      if (trailer < 0) begin
        last_trailer = -1;
        return;
      end
      if (trailer > last_trailer) last_trailer = trailer;
    end
  endfunction

  // First cycle from B + 8208 in which the idle readout queue rule may act:
  // the output may be in triggered readout, and fewer than nine words wait
  // ahead of the last trailer of the triggers surely taken
  local function longint walk_idle_possible(longint left);
    string key = $sformatf("idle %0d", left);
    longint cycle = left + WALK_IDLE_FROM;
    longint last_after = walk_sent.size() > 0 ? walk_sent[$].after : 0;
    bit ever_triggered = 1'b0;
    if (walk_rule_cache.exists(key)) return walk_rule_cache[key];
    foreach (schedule[i]) ever_triggered |= schedule[i].triggered;
    if (!ever_triggered) begin
      walk_rule_cache[key] = WALK_NEVER;
      return WALK_NEVER;
    end
    for (; cycle <= last_after; cycle++) begin
      int count;
      int last_trailer;
      walk_taken(cycle - WALK_TAKEN, count, last_trailer);
      if (count == 0 || last_trailer < 0) break;
      if (last_trailer - walk_sent_by(cycle) < WALK_TRAILER_AHEAD) break;
    end
    walk_rule_cache[key] = cycle;
    return cycle;
  endfunction

  // First cycle from which the idle rule has surely freed the bank: the
  // readout stays triggered from B on, every trigger up to that cycle has its
  // event, and the last trailer left 16 cycles before
  local function bit walk_idle_done(longint left, longint cycle);
    int count;
    int last_trailer;
    if (cycle < left + WALK_IDLE_FROM + WALK_RELEASE) return 1'b0;
    for (int i = 0; i < schedule.size(); i++) begin
      bit overlaps = schedule_from[i] <= cycle &&
          (i + 1 == schedule.size() || schedule_from[i+1] > left);
      if (overlaps && !schedule[i].triggered) return 1'b0;
    end
    walk_taken(cycle, count, last_trailer);
    if (count > 0 && last_trailer < 0) return 1'b0;
    if (count > 0 && cycle < walk_sent[last_trailer].after + WALK_TRAILER_GAP) return 1'b0;
    return 1'b1;
  endfunction

  // The bank's state in a cycle by the rule, with the reason
  function int walk_bank_rule(int bank, longint cycle, output string why);
    longint clear_end = longint'(num_channels * tw_walk_model::SEGMENTS);
    longint left;
    int header;
    int ahead;
    longint possible;
    longint idle;
    if (cycle < clear_end) begin
      why = "clearing pass";
      return WALK_BUSY;
    end
    if (cfg_at(cycle).walk_bank == bank) begin
      why = "bank in force";
      return WALK_BUSY;
    end
    left = walk_left_at(bank, cycle);
    if (left < 0) begin
      why = "never in force";
      return WALK_FREE;
    end
    header = walk_freeing_header(left);
    if (header >= 0 && cycle >= walk_sent[header].after) begin
      why = $sformatf("left at %0d, freeing header transferred before %0d", left,
                      walk_sent[header].after);
      return WALK_FREE;
    end
    if (walk_idle_done(left, cycle)) begin
      why = $sformatf("left at %0d, readout queue idle from %0d", left, left + WALK_IDLE_FROM);
      return WALK_FREE;
    end
    ahead = (header >= 0 ? header : walk_sent.size()) - walk_sent_by(cycle);
    if (header >= 0) begin
      logic [63:0] data = walk_sent[header].data;
      possible = data[61] ? walk_trigger(longint'(data[39:0])).cycle :
          longint'(data[39:0]) * FRAME_CYCLES;
    end else begin
      possible = walk_header_possible(left);
    end
    idle = walk_idle_possible(left);
    why = $sformatf("left at %0d, %0d words wait ahead of the freeing header%s, %s", left, ahead,
                    header >= 0 ? $sformatf(" (transferred before %0d)", walk_sent[header].after) :
                    " (not received)", idle == WALK_NEVER ? "no idle readout queue" :
                    $sformatf("idle readout queue possible from %0d", idle));
    if ((ahead >= WALK_AHEAD || cycle < possible) && cycle < idle) return WALK_BUSY;
    return WALK_EITHER;
  endfunction

endclass
