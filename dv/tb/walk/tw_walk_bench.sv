// Time-walk unit at one build size against the correction computed from its definition.
module tw_walk_bench #(
    parameter int NUM_CHANNELS = 64
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import tw_pkg::walk_ctrl_t;
  import tw_pkg::walk_seg_t;

  localparam int SEGMENTS = 32;
  localparam int WORDS = NUM_CHANNELS * SEGMENTS;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int LATENCY = 6;
  localparam int WIDTH_LIMIT = 2 ** 21;
  localparam int SHIFT_MIN = 8;
  localparam int SHIFT_MAX = 20;

  // HIT WORD FIELDS
  // Taken from the word format of the specification, not from the package.
  localparam int TAG_LSB = 62;
  localparam int CHANNEL_LSB = 56;
  localparam int EDGE_LSB = 54;
  localparam int RAW_BIT = 53;
  localparam int ENC_ERR_BIT = 52;
  localparam int TOT_OVF_BIT = 51;
  localparam int WALK_BIT = 50;
  localparam int BEFORE_BIT = 49;
  localparam int COARSE_LSB = 36;
  localparam int FINE_LSB = 24;
  localparam logic [1:0] TAG_HEADER = 2'b01;
  localparam logic [1:0] TAG_HIT = 2'b10;
  localparam logic [1:0] TAG_TRAILER = 2'b11;
  localparam logic [1:0] EDGE_TOT = 2'd2;

  // DEVICE UNDER TEST
  logic rst_n;
  logic in_valid;
  logic [63:0] in_word;
  logic in_walk;
  logic in_bank;
  logic in_ready;
  logic out_valid;
  logic [63:0] out_word;
  logic out_ready;
  walk_ctrl_t [1:0] walk_ctrl;
  logic [1:0] host_en;
  logic [1:0] host_we;
  logic [1:0][ADDR_W-1:0] host_addr;
  walk_seg_t [1:0] host_wdata;
  walk_seg_t [1:0] host_rdata;
  logic clearing;

  tw_walk #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_word_valid(in_valid),
      .i_word      (in_word),
      .i_word_walk (in_walk),
      .i_word_bank (in_bank),
      .o_word_ready(in_ready),
      .o_word_valid(out_valid),
      .o_word      (out_word),
      .i_word_ready(out_ready),
      .i_walk_ctrl (walk_ctrl),
      .i_host_en   (host_en),
      .i_host_we   (host_we),
      .i_host_addr (host_addr),
      .i_host_wdata(host_wdata),
      .o_host_rdata(host_rdata),
      .o_clearing  (clearing)
  );

  // RAM selects, for the check that a bank is clocked only when it must be
  logic [1:0] ram_en;

  assign ram_en[0] = u_dut.g_bank[0].u_ram.i_en;
  assign ram_en[1] = u_dut.g_bank[1].u_ram.i_en;

  // A hit's table word must not wait on the macro output after the cycle of
  // its read, so while a stall holds the hit its bank's output is overwritten.
  // Banks in flops hold their output by construction and are left alone.
  localparam bit MACRO_BANKS = (WORDS * 25 > 4096);

  logic [24:0] scramble_value;
  bit scramble_on;
  bit scramble_bank;
  bit scramble_arm;
  bit scramble_off;

  if (MACRO_BANKS) begin : g_scramble
    always @(scramble_on or scramble_bank or scramble_value) begin
      if (scramble_on && scramble_bank) begin
        force u_dut.g_bank[1].u_ram.o_rdata = scramble_value;
      end else if (scramble_on) begin
        force u_dut.g_bank[0].u_ram.o_rdata = scramble_value;
      end else begin
        release u_dut.g_bank[0].u_ram.o_rdata;
        release u_dut.g_bank[1].u_ram.o_rdata;
      end
    end
  end

  // MODEL
  int offset_model[2] [WORDS];
  int slope_model [2] [WORDS];
  int base_model  [2];
  int shift_model [2];

  typedef struct {
    logic [63:0] word;
    logic [63:0] expected;
    bit corrected;
    bit bank;
    longint advance_index;
  } item_t;

  item_t queue[$];
  int outstanding[2];  // corrected words in flight per bank

  // Settings
  int cycles_per_phase = 3000;
  int phases = 4;
  int valid_percent = 80;
  int ready_percent = 70;
  int host_percent = 60;
  int stall_per_mille = 5;
  int resets = 0;
  bit full_rate = 1'b0;
  longint max_cycles = 400000;

  // Scenario counts
  int count_sent;
  int count_checked;
  int count_corrected;
  int count_below;
  int count_beyond;
  int count_edge[SEGMENTS];
  int count_clamp_low;
  int count_clamp_high;
  int count_borrow;
  int count_before;
  int count_negative;
  int count_positive;
  int count_host_writes;
  int count_host_reads;
  int count_dropped;  // in flight at a reset
  int count_held;  // stalls in the cycle after a table read
  int count_scrambled;  // cycles with a bank output overwritten
  int clear_cycles;

  // State of the stimulus
  longint cycle;
  longint advance_count;
  longint last_take_cycle;
  bit walk_on;
  bit hit_bank;
  bit hold_word;
  bit after_reset;
  bit draining;
  bit read_last;  // a walk hit was accepted at the last edge
  bit read_bank;
  int edge_next[2];  // segment start of the next width on an edge, per bank
  int stall_left;
  bit host_busy[2];  // a table write pass is running on the bank
  int host_next[2];
  bit readback[2];  // the pass reads and expects zero
  bit read_pending[2];
  int read_addr[2];

  // WALK CORRECTION FROM ITS DEFINITION
  function automatic logic [63:0] correct_word(input logic [63:0] word, input bit bank);
    int w;
    int d;
    int s;
    int r;
    int o;
    int m;
    int c;
    int t;
    int address;
    int channel;
    int coarse;
    int fine;
    logic [63:0] result;

    w = int'(word[20:0]);
    channel = int'(word[CHANNEL_LSB+:6]);
    coarse = int'(word[COARSE_LSB+:12]);
    fine = int'(word[FINE_LSB+:12]);
    d = (w > base_model[bank]) ? w - base_model[bank] : 0;
    s = d >> shift_model[bank];
    if (w < base_model[bank]) count_below++;
    if (s < SEGMENTS) begin
      address = channel * SEGMENTS + s;
      r = (d >> (shift_model[bank] - 8)) % 256;
      o = offset_model[bank][address];
      m = slope_model[bank][address];
      c = o + ((m * r + 128) >>> 8);
      if (d == (s << shift_model[bank])) count_edge[s]++;
    end else begin
      address = channel * SEGMENTS + SEGMENTS - 1;
      o = offset_model[bank][address];
      m = slope_model[bank][address];
      c = o + m;
      count_beyond++;
    end
    if (m < 0) count_negative++;
    if (m > 0) count_positive++;
    if (c < 0) begin
      c = 0;
      count_clamp_low++;
    end
    if (c > 4095) begin
      c = 4095;
      count_clamp_high++;
    end

    t = coarse * 4096 + fine - c;
    result = word;
    result[WALK_BIT] = 1'b1;
    if (fine < c) count_borrow++;
    if (t < 0) begin
      t = t + 4096 * 4096;
      result[BEFORE_BIT] = 1'b1;
      count_before++;
    end
    result[COARSE_LSB+:12] = 12'(t / 4096);
    result[FINE_LSB+:12]   = 12'(t % 4096);
    return result;
  endfunction

  function automatic bit is_corrected(input logic [63:0] word, input bit walk);
    return word[TAG_LSB+:2] == TAG_HIT && word[EDGE_LSB+:2] == EDGE_TOT && walk
        && !word[RAW_BIT] && !word[TOT_OVF_BIT];
  endfunction

  // STIMULUS
  // Widths land below the base, on segment edges, inside segments and past
  // the last segment of the bank the hit uses.
  function automatic int pick_width(input bit bank);
    int base;
    int shift;
    int d;
    int w;
    int pick;
    int last;  // last segment start that the width field reaches
    base  = base_model[bank];
    shift = shift_model[bank];
    last  = (WIDTH_LIMIT - 1 - base) >> shift;
    if (last > SEGMENTS) last = SEGMENTS;
    pick = $urandom_range(99);
    if (pick < 12) begin
      d = (base > 0) ? -int'($urandom_range(base, 1)) : 0;
    end else if (pick < 20) begin
      d = 0;
    end else if (pick < 60) begin
      edge_next[bank] = (edge_next[bank] + 1) % (last + 1);
      d = (edge_next[bank] << shift) + int'($urandom_range(2)) - 1;
    end else if (pick < 80) begin
      d = (int'($urandom_range(SEGMENTS - 1)) << shift) + int'($urandom_range((1 << shift) - 1));
    end else if (pick < 92) begin
      d = (int'($urandom_range(SEGMENTS + 8, SEGMENTS)) << shift) +
          int'($urandom_range((1 << shift) - 1));
    end else begin
      d = int'($urandom_range(WIDTH_LIMIT - 1)) - base;
    end
    w = base + d;
    if (w < 0 || w >= WIDTH_LIMIT) w = int'($urandom_range(WIDTH_LIMIT - 1));
    return w;
  endfunction

  function automatic logic [11:0] pick_coarse();
    int pick;
    pick = $urandom_range(99);
    if (pick < 25) return 12'd0;
    if (pick < 30) return 12'd1;
    if (pick < 35) return 12'd4095;
    return 12'($urandom);
  endfunction

  function automatic logic [11:0] pick_fine();
    int pick;
    pick = $urandom_range(99);
    if (pick < 4) return 12'd0;
    if (pick < 8) return 12'd1;
    if (pick < 12) return 12'd4095;
    return 12'($urandom);
  endfunction

  // A word of any kind. Walk hits use the bank in force, and the walk and
  // bank bits of every other word are random.
  task automatic new_word();
    int pick;
    logic [1:0] edge_type;
    logic raw;
    logic enc_err;
    logic tot_ovf;
    logic [20:0] width;
    pick = $urandom_range(99);
    in_walk = $urandom_range(1);
    in_bank = $urandom_range(1);
    if (pick < 10) begin
      in_word = {TAG_HEADER, 30'($urandom), 32'($urandom)};
    end else if (pick < 18) begin
      in_word = {TAG_TRAILER, 30'($urandom), 32'($urandom)};
    end else begin
      edge_type = (pick < 30) ? 2'($urandom_range(1)) : EDGE_TOT;
      raw = ($urandom_range(99) < 8);
      enc_err = ($urandom_range(99) < 10);
      tot_ovf = (edge_type == EDGE_TOT) && ($urandom_range(99) < 8);
      if (edge_type == EDGE_TOT && walk_on && $urandom_range(99) < 85) in_walk = 1'b1;
      if (edge_type == EDGE_TOT && in_walk && !raw && !tot_ovf) begin
        if (walk_on) in_bank = hit_bank;
        else in_walk = 1'b0;
      end
      width = (edge_type == EDGE_TOT) ? 21'(pick_width(in_bank)) : '0;
      in_word = {
        TAG_HIT,
        6'($urandom_range(NUM_CHANNELS - 1)),
        edge_type,
        raw,
        enc_err,
        tot_ovf,
        3'b000,
        pick_coarse(),
        pick_fine(),
        3'b000,
        width
      };
    end
  endtask

  // A short segment and a small base let the widths reach every segment and
  // the ground below the base, so every other table takes them.
  function automatic void new_control(input bit bank, input bit reach_all);
    int pick;
    if (reach_all) begin
      shift_model[bank] = $urandom_range(12, SHIFT_MIN);
      base_model[bank]  = $urandom_range(4095, 1);
      return;
    end
    pick = $urandom_range(99);
    if (pick < 50) shift_model[bank] = $urandom_range(12, SHIFT_MIN);
    else if (pick < 80) shift_model[bank] = $urandom_range(16, 13);
    else shift_model[bank] = $urandom_range(SHIFT_MAX, 17);
    pick = $urandom_range(99);
    if (pick < 40) base_model[bank] = 0;
    else if (pick < 70) base_model[bank] = $urandom_range(4095);
    else base_model[bank] = $urandom_range(2 ** 20 - 1);
  endfunction

  // Table entries: uniform, clamping low, clamping high and extreme values
  function automatic void new_entry(output int offset, output int slope);
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) begin
      offset = $urandom_range(4095);
      slope  = int'($urandom_range(8191)) - 4096;
    end else if (pick < 80) begin
      offset = $urandom_range(300);
      slope  = -int'($urandom_range(4096, 500));
    end else if (pick < 92) begin
      offset = $urandom_range(4095, 3800);
      slope  = $urandom_range(4095, 500);
    end else begin
      offset = $urandom_range(1) ? 4095 : 0;
      slope  = $urandom_range(1) ? 4095 : -4096;
    end
  endfunction

  // Host port of one bank: a write pass over the whole table with reads of
  // written words mixed in, or a read pass that expects the cleared table.
  task automatic drive_host(input bit bank);
    int offset;
    int slope;
    host_en[bank] = 1'b0;
    host_we[bank] = 1'b0;
    host_addr[bank] = ADDR_W'($urandom);
    host_wdata[bank] = 25'($urandom);
    if (!host_busy[bank] || $urandom_range(99) >= host_percent) return;
    if (outstanding[bank] != 0) begin
      errors++;
      $error("TB host access to bank %0d with %0d of its hits in flight", bank, outstanding[bank]);
    end
    if (readback[bank] || (host_next[bank] > 0 && $urandom_range(99) < 15)) begin
      read_addr[bank] = readback[bank] ? host_next[bank] : $urandom_range(host_next[bank] - 1);
      host_en[bank] = 1'b1;
      host_addr[bank] = ADDR_W'(read_addr[bank]);
      read_pending[bank] = 1'b1;
      count_host_reads++;
      if (readback[bank]) host_next[bank]++;
    end else begin
      new_entry(offset, slope);
      offset_model[bank][host_next[bank]] = offset;
      slope_model[bank][host_next[bank]] = slope;
      host_en[bank] = 1'b1;
      host_we[bank] = 1'b1;
      host_addr[bank] = ADDR_W'(host_next[bank]);
      host_wdata[bank] = {13'(slope), 12'(offset)};
      count_host_writes++;
      host_next[bank]++;
    end
    if (host_next[bank] == WORDS) host_busy[bank] = 1'b0;
  endtask

  // Read data of the cycle before
  task automatic check_host_read(input bit bank);
    logic [24:0] expected;
    if (!read_pending[bank]) return;
    read_pending[bank] = 1'b0;
    expected = {13'(slope_model[bank][read_addr[bank]]), 12'(offset_model[bank][read_addr[bank]])};
    if (host_rdata[bank] !== expected) begin
      errors++;
      $error("TB bank %0d word %0d reads %h, expected %h", bank, read_addr[bank], host_rdata[bank],
             expected);
    end
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge, and the transfers of the next rising
  // edge are then decided from the settled signals.
  task automatic step(input bit reset_now);
    item_t item;
    bit take;
    bit accept;
    logic [1:0] expected_en;

    @(negedge clk);
    cycle++;
    check_host_read(0);
    check_host_read(1);
    if (scramble_off) scramble_on = 1'b0;
    if (scramble_arm) scramble_on = 1'b1;
    scramble_arm = 1'b0;
    scramble_off = 1'b0;
    if (scramble_on) begin
      scramble_value = 25'($urandom);
      count_scrambled++;
    end

    rst_n = !reset_now;
    if (full_rate) begin
      out_ready = 1'b1;
    end else if (stall_left > 0) begin
      out_ready = 1'b0;
      stall_left--;
    end else begin
      out_ready = ($urandom_range(99) < ready_percent);
      if ($urandom_range(999) < stall_per_mille) stall_left = $urandom_range(60, 10);
    end
    if (!hold_word) begin
      in_valid = !draining && (full_rate || after_reset || ($urandom_range(99) < valid_percent));
      new_word();
    end
    after_reset = reset_now;
    if (reset_now) begin
      host_en = 2'($urandom);
      host_we = 2'($urandom);
      read_pending = '{default: 1'b0};
    end else begin
      drive_host(0);
      drive_host(1);
    end
    #10;

    if (reset_now) begin
      scramble_on = 1'b0;
      count_dropped += queue.size();
      queue.delete();
      outstanding = '{default: 0};
      hold_word   = 1'b0;
      read_last   = 1'b0;
      if (ram_en !== 2'b00) begin
        errors++;
        $error("TB RAM selected in reset: %b", ram_en);
      end
      return;
    end

    if (in_ready !== out_ready) begin
      errors++;
      $error("TB input ready %b differs from the output ready %b", in_ready, out_ready);
    end

    // Output word
    take = out_valid && out_ready;
    if (take) begin
      last_take_cycle = cycle;
      if (queue.size() == 0) begin
        errors++;
        $error("TB output word %h with none expected", out_word);
      end else begin
        item = queue.pop_front();
        count_checked++;
        if (out_word !== item.expected) begin
          errors++;
          $error("TB word %h gave %h, expected %h (corrected %b, bank %0d)", item.word, out_word,
                 item.expected, item.corrected, item.bank);
        end
        if (advance_count - item.advance_index != LATENCY) begin
          errors++;
          $error("TB word %h left after %0d advances, expected %0d", item.word,
                 advance_count - item.advance_index, LATENCY);
        end
        if (item.corrected) outstanding[item.bank]--;
      end
    end

    // Input word
    accept = in_valid && in_ready;
    hold_word = in_valid && !in_ready;
    expected_en = host_en | (clearing ? 2'b11 : 2'b00);
    if (accept) begin
      item.word = in_word;
      item.bank = in_bank;
      item.corrected = is_corrected(in_word, in_walk);
      item.advance_index = advance_count;
      item.expected = item.corrected ? correct_word(in_word, in_bank) : in_word;
      if (item.corrected) begin
        if (clearing) begin
          errors++;
          $error("TB stimulus sent a walk hit during the clearing pass");
        end
        count_corrected++;
        outstanding[in_bank]++;
        expected_en[in_bank] = 1'b1;
      end
      queue.push_back(item);
      count_sent++;
    end
    if (in_ready) advance_count++;

    // RAM selects
    if (ram_en !== expected_en) begin
      errors++;
      $error("TB RAM selects %b, expected %b", ram_en, expected_en);
    end
    if (clearing) clear_cycles++;
    if (scramble_on && out_ready) scramble_off = 1'b1;
    if (read_last && !out_ready) begin
      count_held++;
      scramble_arm  = MACRO_BANKS;
      scramble_bank = read_bank;
    end
    read_last = accept && item.corrected;
    read_bank = in_bank;

    if (cycle - last_take_cycle > 2000 && queue.size() != 0) begin
      $error("TB watchdog: no word left for 2000 cycles with %0d in flight", queue.size());
      errors++;
      $finish;
    end
    if (cycle > max_cycles) begin
      $error("TB watchdog: over %0d cycles", max_cycles);
      errors++;
      $finish;
    end
  endtask

  function automatic void require(input int count, input string name);
    if (count == 0) begin
      errors++;
      $error("TB case never reached: %s", name);
    end
  endfunction

  // SEQUENCES
  // After reset the clearing pass must take one cycle a word, and both banks
  // must then read zero. Walk hits wait for the pass.
  task automatic reset_and_clear(input int reset_cycles);
    walk_on = 1'b0;
    repeat (reset_cycles) step(1'b1);
    for (int bank = 0; bank < 2; bank++) begin
      for (int address = 0; address < WORDS; address++) begin
        offset_model[bank][address] = 0;
        slope_model[bank][address]  = 0;
      end
    end
    last_take_cycle = cycle;
    clear_cycles = 0;
    step(1'b0);
    if (!clearing) begin
      errors++;
      $error("TB clearing pass not running in the first cycle after reset");
    end
    while (clearing) step(1'b0);
    if (clear_cycles != WORDS) begin
      errors++;
      $error("TB clearing pass took %0d cycles, expected %0d", clear_cycles, WORDS);
    end
    for (int bank = 0; bank < 2; bank++) begin
      host_busy[bank] = 1'b1;
      readback[bank]  = 1'b1;
      host_next[bank] = 0;
    end
    while (host_busy[0] || host_busy[1]) step(1'b0);
    readback = '{default: 1'b0};
    walk_on  = 1'b1;
  endtask

  // Traffic for some cycles, with an optional reset in its middle
  task automatic traffic(input int length, input bit with_reset);
    int reset_at;
    reset_at = with_reset ? $urandom_range(length - 1) : length;
    for (int i = 0; i < length; i++) begin
      if (i == reset_at) reset_and_clear($urandom_range(6, 1));
      step(1'b0);
    end
  endtask

  // The host writes the free bank during traffic, the hits then move to it,
  // and the old bank is free once its last hit has left.
  task automatic switch_bank(input bit with_reset, input bit reach_all);
    bit free;
    free = !hit_bank;
    new_control(free, reach_all);
    walk_ctrl[free] = '{base: 21'(base_model[free]), shift: 5'(shift_model[free])};
    host_busy[free] = 1'b1;
    host_next[free] = 0;
    while (host_busy[free]) step(1'b0);
    hit_bank = free;
    while (outstanding[!free] != 0) step(1'b0);
    traffic(cycles_per_phase, with_reset);
  endtask

  initial begin
    bit expect_held;
    void'($value$plusargs("CYCLES=%d", cycles_per_phase));
    void'($value$plusargs("PHASES=%d", phases));
    void'($value$plusargs("VALID=%d", valid_percent));
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("HOST=%d", host_percent));
    void'($value$plusargs("STALLS=%d", stall_per_mille));
    void'($value$plusargs("RESETS=%d", resets));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    full_rate = $test$plusargs("FULL_RATE");
    expect_held = !full_rate && ready_percent < 100;

    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_word = '0;
    in_walk = 1'b0;
    in_bank = 1'b0;
    out_ready = 1'b0;
    host_en = '0;
    host_we = '0;
    host_addr = '0;
    host_wdata = '0;
    hit_bank = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      new_control(bank, bank == 0);
      walk_ctrl[bank] = '{base: 21'(base_model[bank]), shift: 5'(shift_model[bank])};
    end

    reset_and_clear(8);
    traffic(cycles_per_phase / 4, 1'b0);
    for (int phase = 0; phase < phases; phase++) begin
      switch_bank(phase < resets, phase % 2 == 1);
    end

    // Drain
    draining = 1'b1;
    full_rate = 1'b0;
    ready_percent = 100;
    stall_per_mille = 0;
    while (queue.size() != 0) step(1'b0);
    repeat (LATENCY + 2) step(1'b0);

    $display("RESULT walk %0d channels: %0d cycles, %0d words sent, %0d checked, %0d corrected",
             NUM_CHANNELS, cycle, count_sent, count_checked, count_corrected);
    $display("RESULT walk %0d channels: %0d words dropped at %0d resets", NUM_CHANNELS,
             count_dropped, resets);
    $display("RESULT walk %0d channels: below %0d, beyond %0d, clamp low %0d, high %0d",
             NUM_CHANNELS, count_below, count_beyond, count_clamp_low, count_clamp_high);
    $display("RESULT walk %0d channels: borrow %0d, before %0d, slopes -%0d +%0d, held reads %0d",
             NUM_CHANNELS, count_borrow, count_before, count_negative, count_positive, count_held);
    $display("RESULT walk %0d channels: host writes %0d, reads %0d, bank output overwritten %0d",
             NUM_CHANNELS, count_host_writes, count_host_reads, count_scrambled);

    if (count_checked + count_dropped != count_sent) begin
      errors++;
      $error("TB %0d words sent, %0d checked, %0d dropped at a reset", count_sent, count_checked,
             count_dropped);
    end
    require(count_below, "width below the base");
    require(count_beyond, "width past the last segment");
    require(count_clamp_low, "correction clamped at 0");
    require(count_clamp_high, "correction clamped at 4095");
    require(count_borrow, "borrow from the coarse field");
    require(count_before, "borrow at coarse 0");
    require(count_negative, "negative slope");
    require(count_positive, "positive slope");
    require(count_host_reads, "host read");
    if (expect_held && MACRO_BANKS) require(count_scrambled, "bank output overwritten in a stall");
    for (int s = 0; s < SEGMENTS; s++) begin
      if (count_edge[s] == 0) begin
        errors++;
        $error("TB no width on the start of segment %0d", s);
      end
    end
    if (expect_held && count_held == 0) begin
      errors++;
      $error("TB no stall met a table read");
    end
    done = 1'b1;
  end

endmodule
