// Cluster finder testbench against a model of the clustering rules, one edge cycle a step.
module tb_cluster_finder #(
    parameter int CHANNELS = 8
);
  import tw_pkg::*;

  localparam int SLOTS = CLUSTER_SLOTS;
  localparam int DELAY = CLUSTER_DEC_DELAY;
  localparam int TRACE = 14;
  localparam int IDLE_LIMIT = 16;  // quiet cycles after which o_busy must have fallen
  localparam int REPORT_LIMIT = 4;  // printed mismatches of each kind

  typedef enum int {
    CHECK_ALLOC,
    CHECK_COUNT,
    CHECK_DEC_VALID,
    CHECK_DEC,
    CHECK_BUSY,
    CHECK_IDLE,
    CHECK_MODEL,
    CHECK_KINDS
  } check_e;

  typedef enum int {
    CLOSE_LONE,
    CLOSE_FORMED,
    CLOSE_MISSED
  } close_e;

  // RUN SETTINGS
  string test_name = "random";
  int cycles = 20000;
  int rate_permille = 120;  // flag chance per channel and cycle in a busy phase
  int late_pct = 30;  // share of late-corrected flags
  int cut_permille = 4;
  int break_pct = 25;
  int hold_min = 1;  // slot hold after an allocation, cycles
  int hold_max = 40;
  int resets = 0;
  int test_mode = 0;
  int min_formed = 1;
  int min_missed = 0;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  lead_flags_t [CHANNELS-1:0] flags = '0;
  logic [2:0] window = 3'd2;
  logic [CHANNELS-1:0] breaks = '0;
  logic cut = 1'b0;
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] alloc_valid;
  cluster_alloc_t [SLOTS-1:0] alloc;
  logic [CHANNELS-1:0] dec_valid;
  cluster_dec_t [CHANNELS-1:0] dec;
  logic [2:0] formed;
  logic [2:0] missed;
  logic busy;

  always #1 clk = ~clk;

  tw_cluster_finder #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode != 0),
      .i_flags      (flags),
      .i_window     (window),
      .i_breaks     (breaks),
      .i_cut        (cut),
      .i_slot_free  (slot_free),
      .o_alloc_valid(alloc_valid),
      .o_alloc      (alloc),
      .o_dec_valid  (dec_valid),
      .o_dec        (dec),
      .o_formed     (formed),
      .o_missed     (missed),
      .o_busy       (busy)
  );

  // SLOT ACCUMULATOR
  // An allocation holds its slot from the next cycle on, for a random time.
  logic [SLOTS-1:0] held_r = '0;
  int hold_left[SLOTS];
  int hold_for_slot[SLOTS];  // fixed holds of directed tests, 0 for random

  assign slot_free = ~held_r;

  // Directed tests hold a slot three cycles unless they set their own holds.
  function automatic void default_holds();
    for (int k = 0; k < SLOTS; k++) hold_for_slot[k] = (test_name == "random") ? 0 : 3;
  endfunction

  function automatic int pick_hold(int slot);
    if (hold_for_slot[slot] != 0) return hold_for_slot[slot];
    if ($urandom_range(99) < 5) return $urandom_range(hold_max * 4, hold_max);
    return $urandom_range(hold_max, hold_min);
  endfunction

  always @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (rst_n !== 1'b1) begin
        held_r[k] <= 1'b0;
        hold_left[k] = 0;
      end else if (alloc_valid[k] === 1'b1) begin
        held_r[k] <= 1'b1;
        hold_left[k] = pick_hold(k);
      end else if (held_r[k]) begin
        hold_left[k]--;
        if (hold_left[k] <= 0) held_r[k] <= 1'b0;
      end
    end
  end

  // MODEL STATE
  typedef struct {
    longint flag_cycle;
    int channel;
    bit late;
    bit known;
    bit member;
    int slot;
  } flag_t;

  typedef struct {
    longint step;
    int first;
    int size;
    close_e kind;
    int slot;
    bit by_cut;
    int window;
  } close_t;

  typedef struct {
    logic [CHANNELS-1:0] now;
    logic [CHANNELS-1:0] late;
    logic cut;
    logic [2:0] window;
    logic [CHANNELS-1:0] breaks;
    logic [SLOTS-1:0] slot_free;
    logic rst_n;
  } trace_t;

  longint cycle = 0;  // cycle being driven, and then checked at its closing edge
  flag_t flag_rec[int];
  int next_flag = 0;
  int pending_q[CHANNELS][$];  // flags of each channel waiting for their decision
  int now_prev[CHANNELS];  // now flag of the previous cycle, -1 for none
  int owner[CHANNELS];  // open cluster of a member channel, -1 for none
  int member_flag[CHANNELS];  // the member's edge
  longint cluster_e0[int];
  int next_cluster = 0;

  close_t slot_q[$];  // clusters of two or more closed in the last step
  int slot_members_q[$];  // their member edges, cluster after cluster
  logic [SLOTS-1:0] exp_alloc_valid = '0;  // outputs due in the cycle being checked
  cluster_alloc_t [SLOTS-1:0] exp_alloc;
  int exp_formed = 0;
  int exp_missed = 0;

  close_t close_log[$];
  bit keep_log = 1'b0;
  flag_t dec_log[longint];  // key flag cycle x 64 + channel, directed tests only
  trace_t trace[TRACE];

  bit checking = 1'b0;
  logic rst_prev = 1'b0;
  logic cut_prev = 1'b0;
  logic [2:0] window_prev;
  logic [CHANNELS-1:0] breaks_prev;
  int idle_busy_run = 0;

  // RESULTS
  int errors = 0;
  int mismatches[CHECK_KINDS];
  int count_one_early = 0;  // count mismatches that equal this cycle's allocations
  int exp_formed_prev = 0;
  int exp_missed_prev = 0;
  int flags_seen = 0;
  int flags_cut = 0;  // pending when a reset came
  int decisions_checked = 0;
  int member_decisions = 0;
  int formed_total = 0;
  int missed_total = 0;
  int lone_total = 0;
  int second_edges = 0;
  int double_edges = 0;  // now and late edge of one channel in one edge cycle
  int merges = 0;
  int joins = 0;  // free edges that joined an open cluster
  int cut_closes = 0;
  int max_close = 0;
  int size_seen[9];
  int window_formed[8];
  int busy_cycles_required = 0;

  // MODEL HELPERS
  function automatic bit neighbours(int c, logic [CHANNELS-1:0] brk);
    if (c + 1 >= CHANNELS) return 1'b0;
    if ((c % GROUP_CHANNELS) == GROUP_CHANNELS - 1) return 1'b0;
    return !brk[c];
  endfunction

  function automatic int new_flag(longint t, int c, bit late);
    flag_t rec;
    int id = next_flag++;
    rec.flag_cycle = t;
    rec.channel = c;
    rec.late = late;
    rec.known = 1'b0;
    rec.member = 1'b0;
    rec.slot = 0;
    flag_rec[id] = rec;
    pending_q[c].push_back(id);
    flags_seen++;
    return id;
  endfunction

  function automatic void decide(int id, bit member, int slot);
    if (flag_rec[id].known) begin
      $error("model: flag %0d decided twice", id);
      errors++;
    end
    flag_rec[id].known  = 1'b1;
    flag_rec[id].member = member;
    flag_rec[id].slot   = slot;
    if (keep_log) dec_log[flag_rec[id].flag_cycle*64+flag_rec[id].channel] = flag_rec[id];
  endfunction

  function automatic void model_clear();
    for (int c = 0; c < CHANNELS; c++) begin
      flags_cut += pending_q[c].size();
      for (int i = 0; i < pending_q[c].size(); i++) flag_rec.delete(pending_q[c][i]);
      pending_q[c].delete();
      now_prev[c] = -1;
      owner[c] = -1;
      member_flag[c] = -1;
    end
    cluster_e0.delete();
    slot_q.delete();
    slot_members_q.delete();
  endfunction

  // SLOT ASSIGNMENT
  // The clusters closed in one step take their slots in the next cycle, from
  // the slot state of that cycle, which is when the allocation is shown.
  function automatic void model_assign(logic [SLOTS-1:0] free_slots);
    exp_formed_prev = exp_formed;
    exp_missed_prev = exp_missed;
    exp_alloc_valid = '0;
    exp_alloc = '0;
    exp_formed = 0;
    exp_missed = 0;
    while (slot_q.size() != 0) begin
      close_t entry = slot_q.pop_front();
      int slot = -1;
      for (int k = SLOTS - 1; k >= 0; k--) if (free_slots[k]) slot = k;
      if (slot >= 0) begin
        free_slots[slot] = 1'b0;
        entry.kind = CLOSE_FORMED;
        entry.slot = slot;
        exp_alloc_valid[slot] = 1'b1;
        exp_alloc[slot].first = 3'(entry.first % GROUP_CHANNELS);
        exp_alloc[slot].size = CLUSTER_SIZE_W'(entry.size);
        exp_formed++;
        formed_total++;
        size_seen[entry.size]++;
        window_formed[entry.window]++;
      end else begin
        entry.kind = CLOSE_MISSED;
        exp_missed++;
        missed_total++;
      end
      for (int i = 0; i < entry.size; i++) begin
        decide(slot_members_q.pop_front(), slot >= 0, (slot < 0) ? 0 : slot);
      end
      close_log.push_back(entry);
    end
  endfunction

  // MODEL STEP
  // One edge cycle: the now flags of the previous cycle and the late flags of
  // this one, judged, joined along neighbours, then closed by age or cut.
  function automatic void model_step(longint t, lead_flags_t [CHANNELS-1:0] in_flags, logic in_cut,
                                     int w, logic [CHANNELS-1:0] brk);
    int first_edge[CHANNELS];
    bit free_edge[CHANNELS];
    int label[CHANNELS];
    bit done[CHANNELS];
    int closing = 0;


    // Edges of the cycle
    for (int c = 0; c < CHANNELS; c++) begin
      int late_id = -1;
      if (in_flags[c].late) late_id = new_flag(t, c, 1'b1);
      first_edge[c] = -1;
      free_edge[c]  = 1'b0;
      if (now_prev[c] >= 0) begin
        first_edge[c] = now_prev[c];
        if (late_id >= 0) begin
          decide(late_id, 1'b0, 0);
          double_edges++;
        end
      end else begin
        first_edge[c] = late_id;
      end
      if (first_edge[c] >= 0) begin
        if (owner[c] >= 0) begin
          decide(first_edge[c], 1'b0, 0);
          second_edges++;
        end else begin
          free_edge[c] = 1'b1;
        end
      end
    end

    // Joining along neighbours
    for (int c = 0; c < CHANNELS; c++) begin
      if (owner[c] >= 0) label[c] = owner[c];
      else if (free_edge[c]) label[c] = next_cluster++;
      else label[c] = -1;
    end
    for (int pass = 0; pass < CHANNELS; pass++) begin
      for (int c = 0; c + 1 < CHANNELS; c++) begin
        bit both = label[c] >= 0 && label[c+1] >= 0 && label[c] != label[c+1];
        if (both && neighbours(c, brk) && (free_edge[c] || free_edge[c+1])) begin
          int from = label[c+1];
          for (int d = 0; d < CHANNELS; d++) if (label[d] == from) label[d] = label[c];
        end
      end
    end

    // New open clusters
    for (int c = 0; c < CHANNELS; c++) done[c] = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      bit has_free = 1'b0;
      int old_ids[$];
      longint e0 = t;
      int id;
      old_ids.delete();
      if (label[c] < 0 || done[c]) continue;
      for (int d = 0; d < CHANNELS; d++) begin
        if (label[d] != label[c]) continue;
        if (free_edge[d]) has_free = 1'b1;
        if (owner[d] >= 0) begin
          bit fresh = 1'b1;
          foreach (old_ids[i]) if (old_ids[i] == owner[d]) fresh = 1'b0;
          if (fresh) old_ids.push_back(owner[d]);
        end
      end
      for (int d = 0; d < CHANNELS; d++) if (label[d] == label[c]) done[d] = 1'b1;
      if (!has_free) continue;
      foreach (old_ids[i]) begin
        if (cluster_e0[old_ids[i]] < e0) e0 = cluster_e0[old_ids[i]];
      end
      if (old_ids.size() > 1) merges++;
      if (old_ids.size() > 0) joins++;
      id = next_cluster++;
      for (int d = 0; d < CHANNELS; d++) begin
        if (label[d] != label[c]) continue;
        if (free_edge[d]) member_flag[d] = first_edge[d];
        owner[d] = id;
      end
      foreach (old_ids[i]) cluster_e0.delete(old_ids[i]);
      cluster_e0[id] = e0;
    end

    // Closing, in order of first channel
    for (int c = 0; c < CHANNELS; c++) done[c] = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      int id = owner[c];
      int size = 0;
      close_t entry;
      if (id < 0 || done[c]) continue;
      for (int d = 0; d < CHANNELS; d++) if (owner[d] == id) done[d] = 1'b1;
      if (!(in_cut || t >= cluster_e0[id] + w)) continue;
      for (int d = 0; d < CHANNELS; d++) if (owner[d] == id) size++;
      entry.step   = t;
      entry.first  = c;
      entry.size   = size;
      entry.slot   = -1;
      entry.by_cut = in_cut && (t < cluster_e0[id] + w);
      entry.window = w;
      entry.kind   = CLOSE_LONE;
      if (entry.by_cut) cut_closes++;
      if (size == 1) begin
        lone_total++;
        decide(member_flag[c], 1'b0, 0);
        close_log.push_back(entry);
      end else begin
        closing++;
        slot_q.push_back(entry);
        for (int d = 0; d < CHANNELS; d++)
        if (owner[d] == id) slot_members_q.push_back(member_flag[d]);
      end
      for (int d = 0; d < CHANNELS; d++) begin
        if (owner[d] != id) continue;
        owner[d] = -1;
        member_flag[d] = -1;
      end
      cluster_e0.delete(id);
    end
    if (closing > max_close) max_close = closing;

    // Now flags, for the next step
    for (int c = 0; c < CHANNELS; c++) begin
      now_prev[c] = in_flags[c].now ? new_flag(t, c, 1'b0) : -1;
    end
  endfunction

  // CHECKS
  task automatic report(check_e kind, string text);
    errors++;
    mismatches[kind]++;
    if (mismatches[kind] <= REPORT_LIMIT) begin
      $error("cycle %0d: %s", cycle, text);
      if (mismatches[kind] > 1) return;
      for (int i = TRACE - 1; i >= 0; i--) begin
        trace_t tr;
        if (cycle - i < 0) continue;
        tr = trace[(cycle-i)%TRACE];
        $display("  cycle %0d: rst_n %b now %b late %b cut %b W %0d breaks %b slot_free %b",
                 cycle - i, tr.rst_n, tr.now, tr.late, tr.cut, tr.window, tr.breaks, tr.slot_free);
      end
    end
  endtask

  function automatic bit model_busy(longint t);
    for (int c = 0; c < CHANNELS; c++) begin
      if (owner[c] >= 0) return 1'b1;
      for (int i = 0; i < pending_q[c].size(); i++) begin
        longint f = flag_rec[pending_q[c][i]].flag_cycle;
        if (f < t && f + DELAY > t) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_outputs();
    bit idle;
    for (int k = 0; k < SLOTS; k++) begin
      if (alloc_valid[k] !== exp_alloc_valid[k]) begin
        report(CHECK_ALLOC, $sformatf(
               "o_alloc_valid[%0d] %b, expected %b (first %0d size %0d)",
               k,
               alloc_valid[k],
               exp_alloc_valid[k],
               exp_alloc[k].first,
               exp_alloc[k].size
               ));
      end else if (exp_alloc_valid[k] && alloc[k] !== exp_alloc[k]) begin
        report(CHECK_ALLOC, $sformatf(
               "o_alloc[%0d] first %0d size %0d, expected first %0d size %0d",
               k,
               alloc[k].first,
               alloc[k].size,
               exp_alloc[k].first,
               exp_alloc[k].size
               ));
      end
    end
    // The counts come from a register, a cycle after their allocations.
    if (formed !== 3'(exp_formed_prev) || missed !== 3'(exp_missed_prev)) begin
      if (formed === 3'(exp_formed) && missed === 3'(exp_missed)) count_one_early++;
      report(
          CHECK_COUNT, $sformatf(
          "o_formed %0d o_missed %0d, expected %0d and %0d", formed, missed, exp_formed_prev,
          exp_missed_prev
          ));
    end

    for (int c = 0; c < CHANNELS; c++) begin
      int id = -1;
      if (pending_q[c].size() != 0 && flag_rec[pending_q[c][0]].flag_cycle + DELAY <= cycle) begin
        id = pending_q[c].pop_front();
      end
      if (id >= 0 && flag_rec[id].flag_cycle + DELAY != cycle) begin
        $error("model: flag of cycle %0d channel %0d past its decision", flag_rec[id].flag_cycle,
               c);
        errors++;
      end
      if (id >= 0 && !flag_rec[id].known) begin
        report(CHECK_MODEL, $sformatf(
               "model: flag of cycle %0d channel %0d undecided at its decision cycle",
               flag_rec[id].flag_cycle,
               c
               ));
      end
      if (dec_valid[c] !== (id >= 0)) begin
        report(CHECK_DEC_VALID, $sformatf(
               "o_dec_valid[%0d] %b, expected %b%s",
               c,
               dec_valid[c],
               id >= 0,
               (id >= 0) ? $sformatf(
                   " for the %s flag of cycle %0d",
                   flag_rec[id].late ? "late" : "now",
                   flag_rec[id].flag_cycle
               ) : ""
               ));
      end else if (id >= 0) begin
        decisions_checked++;
        if (flag_rec[id].member) member_decisions++;
        if (dec[c].member !== flag_rec[id].member ||
            (flag_rec[id].member && dec[c].slot !== SLOT_W'(flag_rec[id].slot))) begin
          report(CHECK_DEC, $sformatf(
                 "o_dec[%0d] member %b slot %0d, expected member %b slot %0d (%s flag of cycle %0d)",
                 c,
                 dec[c].member,
                 dec[c].slot,
                 flag_rec[id].member,
                 flag_rec[id].slot,
                 flag_rec[id].late ? "late" : "now",
                 flag_rec[id].flag_cycle
                 ));
        end
      end
      if (id >= 0) flag_rec.delete(id);
    end

    if (model_busy(cycle)) begin
      busy_cycles_required++;
      if (busy !== 1'b1)
        report(CHECK_BUSY, "o_busy low with a cluster open or a decision on its way");
    end

    // A busy flag that never falls would keep the group clock running.
    idle = !model_busy(cycle) && exp_alloc_valid == '0 && flags == '0;
    for (int c = 0; c < CHANNELS; c++) if (pending_q[c].size() != 0) idle = 1'b0;
    if (idle && busy === 1'b1) idle_busy_run++;
    else idle_busy_run = 0;
    if (idle_busy_run == IDLE_LIMIT) begin
      report(CHECK_IDLE, $sformatf(
             "o_busy high for %0d cycles with nothing open or pending", IDLE_LIMIT));
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    trace_t tr;
    lead_flags_t [CHANNELS-1:0] in_flags;
    in_flags = flags;
    for (int c = 0; c < CHANNELS; c++) begin
      tr.now[c]  = flags[c].now;
      tr.late[c] = flags[c].late;
    end
    tr.cut = cut;
    tr.window = window;
    tr.breaks = breaks;
    tr.slot_free = slot_free;
    tr.rst_n = rst_n;
    trace[cycle%TRACE] = tr;

    // Driving rules of the bench itself
    if (rst_n === 1'b1 && rst_prev === 1'b1 && (window !== window_prev || breaks !== breaks_prev) &&
        cut_prev !== 1'b1) begin
      $fatal(1, "bench changed the window or the breaks outside the cycle after a cut");
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (flags[c].now && flags[c].late) $fatal(1, "bench drove two flags on channel %0d", c);
    end

    // Outputs of this cycle. The first cycle of a reset still shows the
    // registers from before it, so it is not checked.
    model_assign(slot_free);
    if (rst_n !== 1'b1) begin
      // An allocation shown in a reset cycle is never taken, so it is not counted.
      exp_formed = 0;
      exp_missed = 0;
    end
    if (rst_n === 1'b0 && !checking) checking = 1'b1;
    else if (checking && !(rst_n === 1'b0 && rst_prev === 1'b1)) check_outputs();

    // Step of this cycle
    if (rst_n !== 1'b1) begin
      model_clear();
    end else begin
      model_step(cycle, in_flags, cut, int'(window), breaks);
    end

    rst_prev = rst_n;
    cut_prev = cut;
    window_prev = window;
    breaks_prev = breaks;
    cycle++;
  end

  // DRIVER
  task automatic tick();
    @(negedge clk);
    flags = '0;
    cut   = 1'b0;
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  task automatic edges(logic [7:0] now_mask, logic [7:0] late_mask = '0);
    for (int c = 0; c < CHANNELS; c++) begin
      flags[c].now  = now_mask[c];
      flags[c].late = late_mask[c];
    end
    for (int c = CHANNELS; c < 8; c++) begin
      if (now_mask[c] || late_mask[c]) $fatal(1, "edge on channel %0d of %0d", c, CHANNELS);
    end
    tick();
  endtask

  // A cut after every open cluster has had its step, then the new setting.
  task automatic set_window(int w, logic [7:0] brk = '0);
    cut = 1'b1;
    tick();
    window = 3'(w);
    breaks = brk[CHANNELS-1:0];
  endtask

  task automatic drain();
    idle(DELAY + 10);
  endtask

  // DIRECTED EXPECTATIONS
  // These hold the model to the rules as written before the design is compared
  // with it.
  task automatic expect_dec(longint flag_cycle, int c, bit member, int slot = 0);
    longint key = flag_cycle * 64 + c;
    if (!dec_log.exists(key)) begin
      $error("no decision for the flag of cycle %0d channel %0d", flag_cycle, c);
      errors++;
    end else if (dec_log[key].member != member || (member && slot >= 0 && dec_log[key].slot != slot)) begin
      $error(
          "flag of cycle %0d channel %0d: model decided member %b slot %0d, the rules give %b slot %0d",
          flag_cycle, c, dec_log[key].member, dec_log[key].slot, member, slot);
      errors++;
    end
  endtask

  task automatic expect_no_dec(longint flag_cycle, int c);
    if (dec_log.exists(flag_cycle * 64 + c)) begin
      $error("flag of cycle %0d channel %0d decided across a reset", flag_cycle, c);
      errors++;
    end
  endtask

  task automatic expect_close(close_e kind, int first, int size, int slot = -1, longint from = 0);
    foreach (close_log[i]) begin
      if (close_log[i].step >= from && close_log[i].kind == kind && close_log[i].first == first &&
          close_log[i].size == size && (slot < 0 || close_log[i].slot == slot)) begin
        return;
      end
    end
    $error("no %s close of first channel %0d size %0d%s since cycle %0d", kind.name(), first, size,
           (slot >= 0) ? $sformatf(" in slot %0d", slot) : "", from);
    errors++;
  endtask

  task automatic expect_closes(longint from, int count);
    int n = 0;
    foreach (close_log[i]) if (close_log[i].step >= from) n++;
    if (n != count) begin
      $error("%0d closes since cycle %0d, the rules give %0d", n, from, count);
      errors++;
    end
  endtask

  task automatic need_channels(int n);
    if (CHANNELS < n) $fatal(1, "test %s needs %0d channels", test_name, n);
  endtask

  // DIRECTED TESTS
  task automatic test_pairs();
    longint a;
    need_channels(2);
    a = cycle;
    edges(8'b0000_0011);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 0, a);
    expect_dec(a, 0, 1'b1, 0);
    expect_dec(a, 1, 1'b1, 0);
    if (CHANNELS < 8) return;

    // channel 2 comes after the step that closed 3 and 4
    a = cycle;
    edges(8'b0001_1000);
    idle(2);
    edges(8'b0000_0111);
    drain();
    expect_close(CLOSE_FORMED, 3, 2, -1, a);
    expect_close(CLOSE_FORMED, 0, 3, -1, a);
    expect_closes(a, 2);
    expect_dec(a + 3, 2, 1'b1, -1);

    // a chain over the window: 5 and 6 one cycle apart, 7 at e0 + W
    a = cycle;
    edges(8'b0010_0000);
    edges(8'b0100_0000);
    edges(8'b1000_0000);
    drain();
    expect_closes(a, 1);
    expect_close(CLOSE_FORMED, 5, 3, -1, a);
  endtask

  task automatic test_breaks();
    longint a;
    need_channels(2);
    if (CHANNELS == 2) begin
      set_window(1, 8'b0000_0001);
      a = cycle;
      edges(8'b0000_0011);
      drain();
      expect_close(CLOSE_LONE, 0, 1, -1, a);
      expect_close(CLOSE_LONE, 1, 1, -1, a);
      expect_dec(a, 0, 1'b0);
      set_window(1, 8'b0000_0010);  // bit of the last channel, unused
      a = cycle;
      edges(8'b0000_0011);
      drain();
      expect_close(CLOSE_FORMED, 0, 2, -1, a);
      return;
    end
    set_window(2, 8'b1010_1000);
    a = cycle;
    edges(8'b1111_1100);
    drain();
    expect_close(CLOSE_FORMED, 2, 2, 0, a);
    expect_close(CLOSE_FORMED, 4, 2, 1, a);
    expect_close(CLOSE_FORMED, 6, 2, 2, a);
    expect_closes(a, 3);

    // a break stops a join into an open cluster as well
    a = cycle;
    edges(8'b0000_1100);
    edges(8'b0001_0000);
    drain();
    expect_close(CLOSE_FORMED, 2, 2, -1, a);
    expect_close(CLOSE_LONE, 4, 1, -1, a);
    expect_dec(a + 1, 4, 1'b0);
  endtask

  // Two open clusters merged by an edge between them, keeping the earlier e0.
  task automatic test_merge();
    longint a;
    need_channels(8);
    set_window(2);
    a = cycle;
    edges(8'b0001_0100);
    edges(8'b0000_1000);
    drain();
    expect_closes(a, 1);
    expect_close(CLOSE_FORMED, 2, 3, 0, a);
    expect_dec(a + 1, 3, 1'b1, 0);

    a = cycle;
    edges(8'b0000_0100);
    edges(8'b0001_0000);
    edges(8'b0000_1000);
    edges(8'b0010_0000);
    drain();
    expect_close(CLOSE_FORMED, 2, 3, -1, a);
    expect_close(CLOSE_LONE, 5, 1, -1, a);
    expect_closes(a, 2);
    expect_dec(a + 3, 5, 1'b0);

    // two open clusters joined through one edge
    set_window(4);
    a = cycle;
    edges(8'b0000_0011);
    edges(8'b0001_1000);
    edges(8'b0000_0100);
    drain();
    expect_closes(a, 1);
    expect_close(CLOSE_FORMED, 0, 5, -1, a);
  endtask

  task automatic test_second_edge();
    longint a;
    need_channels(8);
    set_window(2);
    a = cycle;
    edges(8'b0001_1000);
    edges(8'b0001_0000);
    edges(8'b0010_0000);
    edges(8'b0100_0000);
    drain();
    expect_close(CLOSE_FORMED, 3, 3, 0, a);
    expect_close(CLOSE_LONE, 6, 1, -1, a);
    expect_closes(a, 2);
    expect_dec(a, 3, 1'b1, 0);
    expect_dec(a, 4, 1'b1, 0);
    expect_dec(a + 1, 4, 1'b0);
    expect_dec(a + 2, 5, 1'b1, 0);
    expect_dec(a + 3, 6, 1'b0);

    // a lone open edge makes its channel a member too
    set_window(3);
    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0001);
    edges(8'b0000_0010);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, -1, a);
    expect_dec(a + 1, 0, 1'b0);
    expect_dec(a + 2, 1, 1'b1, 0);
  endtask

  // Edge cycle of a now flag is its own cycle, of a late flag the cycle before.
  task automatic test_now_late();
    longint a;
    need_channels(2);
    set_window(0);
    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0000, 8'b0000_0011);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 0, a);
    expect_dec(a, 0, 1'b1, 0);
    expect_dec(a + 1, 0, 1'b0);
    expect_dec(a + 1, 1, 1'b1, 0);

    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0010);
    drain();
    expect_close(CLOSE_LONE, 0, 1, -1, a);
    expect_close(CLOSE_LONE, 1, 1, -1, a);

    a = cycle;
    edges(8'b0000_0010, 8'b0000_0001);
    drain();
    expect_close(CLOSE_LONE, 0, 1, -1, a);
    expect_close(CLOSE_LONE, 1, 1, -1, a);

    a = cycle;
    edges(8'b0000_0010);
    edges(8'b0000_0000, 8'b0000_0001);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, -1, a);

    // the second edge of a channel in one cycle, neighbour free
    set_window(1);
    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0010, 8'b0000_0001);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, -1, a);
    expect_closes(a, 1);
    expect_dec(a, 0, 1'b1, -1);
    expect_dec(a + 1, 0, 1'b0);
    expect_dec(a + 1, 1, 1'b1, -1);

    // flags on every cycle of one channel alternate between now and late
    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0000, 8'b0000_0001);
    edges(8'b0000_0001);
    edges(8'b0000_0000, 8'b0000_0001);
    drain();
    expect_dec(a, 0, 1'b0);
    expect_dec(a + 1, 0, 1'b0);
    expect_dec(a + 2, 0, 1'b0);
    expect_dec(a + 3, 0, 1'b0);
  endtask

  task automatic test_windows();
    longint a;
    need_channels(2);
    for (int w = 0; w < 8; w++) begin
      set_window(w);
      a = cycle;
      if (w == 0) begin
        edges(8'b0000_0011);
      end else begin
        edges(8'b0000_0001);
        idle(w - 1);
        edges(8'b0000_0010);
      end
      drain();
      expect_close(CLOSE_FORMED, 0, 2, -1, a);
      expect_closes(a, 1);

      a = cycle;
      edges(8'b0000_0010);
      idle(w);
      edges(8'b0000_0001);
      drain();
      expect_close(CLOSE_LONE, 1, 1, -1, a);
      expect_close(CLOSE_LONE, 0, 1, -1, a);
      expect_closes(a, 2);

      // the same pair through a late flag at W and at W + 1
      a = cycle;
      edges(8'b0000_0001);
      idle(w);
      edges(8'b0000_0000, 8'b0000_0010);
      drain();
      expect_close(CLOSE_FORMED, 0, 2, -1, a);

      a = cycle;
      edges(8'b0000_0001);
      idle(w + 1);
      edges(8'b0000_0000, 8'b0000_0010);
      drain();
      expect_closes(a, 2);
    end
  endtask

  // Four clusters close in one step, a fifth finds no slot, and free slots
  // go in order of first channel.
  task automatic test_slots();
    longint a;
    need_channels(8);
    set_window(1, 8'b0010_1010);
    for (int k = 0; k < SLOTS; k++) hold_for_slot[k] = 30;
    a = cycle;
    edges(8'b1111_1111);
    idle(4);
    edges(8'b0000_1100);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 0, a);
    expect_close(CLOSE_FORMED, 2, 2, 1, a);
    expect_close(CLOSE_FORMED, 4, 2, 2, a);
    expect_close(CLOSE_FORMED, 6, 2, 3, a);
    expect_close(CLOSE_MISSED, 2, 2, -1, a);
    expect_dec(a + 5, 2, 1'b0);
    idle(40);

    hold_for_slot = '{40, 2, 40, 2};
    edges(8'b1111_1111);
    idle(8);
    a = cycle;
    edges(8'b1111_1111);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 1, a);
    expect_close(CLOSE_FORMED, 2, 2, 3, a);
    expect_close(CLOSE_MISSED, 4, 2, -1, a);
    expect_close(CLOSE_MISSED, 6, 2, -1, a);
    idle(60);

    // one slot left, taken by the lowest first channel
    hold_for_slot = '{50, 50, 3, 50};
    edges(8'b1111_1111);
    idle(8);
    a = cycle;
    edges(8'b1100_0011);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 2, a);
    expect_close(CLOSE_MISSED, 6, 2, -1, a);
    idle(60);
    default_holds();
  endtask

  // Clusters formed one after another until every slot is held.
  task automatic test_slots_full();
    longint a;
    need_channels(2);
    set_window(0);
    for (int k = 0; k < SLOTS; k++) hold_for_slot[k] = 60;
    a = cycle;
    for (int k = 0; k <= SLOTS; k++) begin
      edges(8'b0000_0011);
      idle(2);
    end
    edges(8'b0000_0011);
    drain();
    for (int k = 0; k < SLOTS; k++) expect_close(CLOSE_FORMED, 0, 2, k, a);
    expect_closes(a, SLOTS + 2);
    expect_dec(a + 3 * SLOTS, 0, 1'b0);
    idle(60);

    // clusters in consecutive steps must not share a slot
    a = cycle;
    edges(8'b0000_0011);
    edges(8'b0000_0011);
    edges(8'b0000_0011);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 0, a);
    expect_close(CLOSE_FORMED, 0, 2, 1, a);
    expect_close(CLOSE_FORMED, 0, 2, 2, a);
    idle(70);
    default_holds();
  endtask

  task automatic test_cut();
    longint a;
    need_channels(8);
    set_window(7);
    a = cycle;
    edges(8'b0000_0011);
    edges(8'b0000_1000);
    edges(8'b0001_0000);
    cut = 1'b1;
    edges(8'b0000_0100);
    window = 3'd1;
    idle(2);
    edges(8'b0010_0000);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, 0, a);
    expect_close(CLOSE_FORMED, 3, 2, 1, a);
    expect_close(CLOSE_LONE, 2, 1, -1, a);
    expect_close(CLOSE_LONE, 5, 1, -1, a);
    expect_closes(a, 4);
    expect_dec(a + 3, 2, 1'b0);

    // the late flags of the cut's own edge cycle still join
    set_window(7);
    a = cycle;
    edges(8'b0000_0001);
    cut = 1'b1;
    edges(8'b0000_0000, 8'b0000_0010);
    drain();
    expect_close(CLOSE_FORMED, 0, 2, -1, a);
    expect_closes(a, 1);
  endtask

  // Slots held and a cluster open when the reset comes, then edges from the
  // first cycle after it.
  task automatic test_reset();
    longint a;
    longint r;
    need_channels(2);
    set_window(0);
    for (int k = 0; k < SLOTS; k++) hold_for_slot[k] = 60;
    edges(8'b0000_0011);
    idle(2);
    edges(8'b0000_0011);
    set_window(7);
    a = cycle;
    edges(8'b0000_0001);
    edges(8'b0000_0010);
    idle(2);
    rst_n = 1'b0;
    edges(8'b0000_0011);
    idle(1);
    rst_n = 1'b1;
    r = cycle;
    edges(8'b0000_0010);
    edges(8'b0000_0001);
    drain();
    expect_no_dec(a, 0);
    expect_no_dec(a + 1, 1);
    expect_no_dec(a + 4, 0);
    expect_close(CLOSE_FORMED, 0, 2, 0, r);
    expect_closes(r, 1);
    expect_dec(r, 1, 1'b1, 0);
    idle(70);
    default_holds();
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(int n, bit with_resets);
    int rate = rate_permille;
    int reset_at[$];
    bit change = 1'b0;
    for (int i = 0; i < resets && with_resets; i++) reset_at.push_back($urandom_range(n - 1, 1));
    reset_at.sort();
    for (int i = 0; i < n; i++) begin
      if (i % 200 == 0) begin
        case ($urandom_range(
            5
        ))
          0: rate = 0;
          1: rate = rate_permille / 4;
          2: rate = rate_permille * 3;
          default: rate = rate_permille;
        endcase
      end

      if (reset_at.size() != 0 && i >= reset_at[0]) begin
        void'(reset_at.pop_front());
        change = 1'b0;
        rst_n  = 1'b0;
        repeat ($urandom_range(
            4, 1
        )) begin
          for (int c = 0; c < CHANNELS; c++) begin
            flags[c].now  = $urandom_range(999) < rate;
            flags[c].late = !flags[c].now && ($urandom_range(999) < rate);
          end
          tick();
        end
        rst_n = 1'b1;
        for (int c = 0; c < CHANNELS; c++) flags[c].now = $urandom_range(1);
        tick();
        continue;
      end

      if (change) begin
        window = 3'($urandom_range(7));
        for (int c = 0; c < CHANNELS; c++) breaks[c] = $urandom_range(99) < break_pct;
        change = 1'b0;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(999) < rate) begin
          if ($urandom_range(99) < late_pct) flags[c].late = 1'b1;
          else flags[c].now = 1'b1;
        end
      end
      if ($urandom_range(999) < cut_permille) begin
        cut = 1'b1;
        change = $urandom_range(1);
      end
      tick();
    end
    drain();
  endtask

  // RUN
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("RATE=%d", rate_permille));
    void'($value$plusargs("LATE=%d", late_pct));
    void'($value$plusargs("CUT=%d", cut_permille));
    void'($value$plusargs("BREAK=%d", break_pct));
    void'($value$plusargs("HOLD_MIN=%d", hold_min));
    void'($value$plusargs("HOLD_MAX=%d", hold_max));
    void'($value$plusargs("RESETS=%d", resets));
    void'($value$plusargs("TEST_MODE=%d", test_mode));
    void'($value$plusargs("MIN_FORMED=%d", min_formed));
    void'($value$plusargs("MIN_MISSED=%d", min_missed));
    default_holds();
    model_clear();
    keep_log = (test_name != "random");

    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    case (test_name)
      "pairs": test_pairs();
      "breaks": test_breaks();
      "merge": test_merge();
      "second_edge": test_second_edge();
      "now_late": test_now_late();
      "windows": test_windows();
      "slots": test_slots();
      "slots_full": test_slots_full();
      "cut": test_cut();
      "reset": test_reset();
      "random": random_traffic(cycles, 1'b1);
      "all": begin
        test_pairs();
        test_breaks();
        test_now_late();
        test_windows();
        test_slots_full();
        test_reset();
        if (CHANNELS >= 8) begin
          test_merge();
          test_second_edge();
          test_slots();
          test_cut();
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display(
        "flags %0d, decisions checked %0d (%0d members), closes: formed %0d missed %0d lone %0d",
        flags_seen, decisions_checked, member_decisions, formed_total, missed_total, lone_total);
    $display(
        "second edges %0d, double edges %0d, joins %0d, merges %0d, cut closes %0d, most closes in a step %0d",
        second_edges, double_edges, joins, merges, cut_closes, max_close);
    $display("sizes 2..8: %0d %0d %0d %0d %0d %0d %0d, formed per window 0..7: %p", size_seen[2],
             size_seen[3], size_seen[4], size_seen[5], size_seen[6], size_seen[7], size_seen[8],
             window_formed);
    $display("flags cut by reset %0d, cycles that required o_busy %0d", flags_cut,
             busy_cycles_required);
    if (errors != 0) begin
      for (int kind = 0; kind < CHECK_KINDS; kind++) begin
        check_e check;
        check = check_e'(kind);
        if (mismatches[kind] != 0) $display("%s mismatches %0d", check.name(), mismatches[kind]);
      end
      if (mismatches[CHECK_COUNT] != 0) begin
        $display("%0d count mismatches show the counts of this cycle's allocations", count_one_early);
      end
      $fatal(1, "%0d errors", errors);
    end
    if (formed_total < min_formed || missed_total < min_missed || decisions_checked == 0 ||
        decisions_checked + flags_cut != flags_seen) begin
      $fatal(1,
             "too little checked: %0d formed, %0d missed, %0d of %0d decisions, %0d cut by reset",
             formed_total, missed_total, decisions_checked, flags_seen, flags_cut);
    end
    $display("TB PASS");
    $finish;
  end

endmodule
