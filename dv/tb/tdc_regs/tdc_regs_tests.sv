// Register tests on eight channels, one test a run selected by +TEST. The
// module drives the environment "env" of the top that holds it (tb_tdc_trig),
// and runs when bench_selected picks BENCH.
module tdc_regs_tests #(
    parameter string BENCH = "regs",
    parameter string DEFAULT_BENCH = "regs"
);

  import tw_env_pkg::*;
  import tw_reg_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam int NUM_TAPS = 384;
  localparam int FRAME_CYCLES = 4096;
  localparam int FRAME_DEADLINE = 1024;
  localparam int TRAILER_LATENCY = 64;
  localparam int LINE_SPAN = 268;  // taps per period of the driven lines, equal to TDL_SPAN at reset
  localparam logic [31:0] PARAMS_VALUE = {8'd1, 6'd0, 10'(NUM_TAPS), 8'(NUM_CHANNELS)};
  localparam logic [31:0] CHANNEL_MASK = 32'((64'd1 << NUM_CHANNELS) - 1);

  localparam int EDGE_LEAD = 0;
  localparam int EDGE_TRAIL = 1;
  localparam int EDGE_TOT = 2;

  // BLOCK UNDER TEST
  // The snapshots come from the patterns below, not from the line model
  bit active = bench_selected(BENCH, DEFAULT_BENCH);  // the run picked this bench

  // TEST STATUS
  string test_name;
  int errors;
  int checks;

  // TIME BASE
  // tick counts every rising edge, the environment's count follows the
  // block's coarse count.
  longint tick;
  logic rst_sampled = 1'b0;  // i_rst_n at the last rising edge
  int reset_edges;

  always @(posedge env.clk iff active) begin
    tick <= tick + 1;
    rst_sampled <= env.rst_n;
    if (!env.rst_n) reset_edges <= reset_edges + 1;
  end

  function automatic void fail(string text);
    errors++;
    $error("%s (count %0d)", text, env.count);
  endfunction

  function automatic void check_equal(string what, logic [63:0] observed, logic [63:0] expected);
    checks++;
    if (observed !== expected)
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, observed, expected));
  endfunction

  function automatic longint frame_start(longint frame);
    return frame * FRAME_CYCLES;
  endfunction

  // Waits for exactly the target count, which must still lie ahead
  task automatic wait_count(longint target);
    if (env.count > target) begin
      $fatal(1, "test sequence late: count %0d beyond %0d", env.count, target);
    end
    while (env.count != target) @(negedge env.clk);
  endtask

  // DELAY-LINE PATTERNS
  // Every edge lies far enough along the line that its image one period
  // later is beyond the last tap, so each edge shows in one snapshot only.
  typedef struct {
    longint tick;
    int code;
    bit level;
  } line_edge_t;

  line_edge_t line_edges[NUM_CHANNELS][$];
  bit line_level[NUM_CHANNELS];
  bit scheduled_level[NUM_CHANNELS];
  logic [NUM_TAPS-1:0] snap_early[NUM_CHANNELS];  // edges of tick - 2
  logic [NUM_TAPS-1:0] snap_late[NUM_CHANNELS];  // edges of tick - 3

  initial begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      snap_early[channel] = '0;
      snap_late[channel]  = '0;
    end
  end

  always @(negedge env.clk iff active) begin
    logic [NUM_TAPS-1:0] next;
    line_edge_t line_edge;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      next = {NUM_TAPS{line_level[channel]}};
      while (line_edges[channel].size() > 0 && line_edges[channel][0].tick <= tick - 2) begin
        line_edge = line_edges[channel].pop_front();
        if (line_edge.tick < tick - 2)
          fail($sformatf("edge of channel %0d scheduled late", channel));
        for (int tap = 0; tap < line_edge.code; tap++) next[tap] = line_edge.level;
        line_level[channel] = line_edge.level;
      end
      env.tdl_activity[channel] = (next[0] != snap_early[channel][0]) || (next != {NUM_TAPS{next[0]}});
      snap_late[channel] = snap_early[channel];
      snap_early[channel] = next;
      env.tdl_snapshot[channel*NUM_TAPS+:NUM_TAPS] = snap_late[channel];
    end
  end

  // Schedules an edge in a cycle of the current count; call at a falling edge
  function automatic void add_edge(int channel, longint cycle, int code, bit level);
    line_edge_t line_edge;
    line_edge.tick  = tick - env.count + cycle;
    line_edge.code  = code;
    line_edge.level = level;
    if (line_edge.tick <= tick)
      $fatal(1, "edge for cycle %0d scheduled at count %0d", cycle, env.count);
    if (code < 1 || code >= NUM_TAPS || code % 16 == 0 || code + LINE_SPAN < NUM_TAPS) begin
      $fatal(1, "edge code %0d outside the clean pattern set", code);
    end
    if (level == scheduled_level[channel]) $fatal(1, "edge does not change the level");
    if (line_edges[channel].size() > 0) begin
      line_edge_t last = line_edges[channel][$];
      if (last.tick > line_edge.tick || (last.tick == line_edge.tick && last.code <= code)) begin
        $fatal(1, "edges of channel %0d scheduled out of order", channel);
      end
    end
    scheduled_level[channel] = level;
    line_edges[channel].push_back(line_edge);
  endfunction

  // EXPECTED HITS
  typedef struct {
    int epoch;
    longint frame;
    logic [63:0] word;
    bit found;
  } expected_hit_t;

  // Cycles whose snapshot is unresolvable: hits there only need the ENC_ERR flag
  typedef struct {
    int epoch;
    int channel;
    longint cycle;
  } error_cycle_t;

  expected_hit_t expected_hits[$];
  error_cycle_t  error_cycles [$];

  function automatic logic [63:0] hit_word(int channel, int edge_type, longint cycle, int fine,
                                           int width);
    return {
      2'b10,
      6'(channel),
      2'(edge_type),
      1'b1,
      1'b0,
      1'b0,
      3'b000,
      12'(cycle % FRAME_CYCLES),
      12'(fine),
      24'(width)
    };
  endfunction

  function automatic void expect_hit(int channel, int edge_type, longint cycle, int fine,
                                     int width);
    expected_hit_t hit;
    hit.epoch = env.stream.epoch;
    hit.frame = cycle / FRAME_CYCLES;
    hit.word  = hit_word(channel, edge_type, cycle, fine, width);
    hit.found = 1'b0;
    expected_hits.push_back(hit);
  endfunction

  // edge_mode 0 LEAD, 1 LEAD_TRAIL
  function automatic void add_rise(int channel, longint cycle, int code, int edge_mode);
    add_edge(channel, cycle, code, 1'b1);
    expect_hit(channel, EDGE_LEAD, cycle, code, 0);
  endfunction

  function automatic void add_fall(int channel, longint cycle, int code, int edge_mode);
    add_edge(channel, cycle, code, 1'b0);
    if (edge_mode == 1) expect_hit(channel, EDGE_TRAIL, cycle, code, 0);
  endfunction

  // A pulse narrower than a segment, unresolvable by the encoder
  function automatic void add_narrow_pulse(int channel, longint cycle);
    error_cycle_t error_cycle;
    add_edge(channel, cycle, 205, 1'b1);
    add_edge(channel, cycle, 198, 1'b0);
    error_cycle.epoch   = env.stream.epoch;
    error_cycle.channel = channel;
    error_cycle.cycle   = cycle;
    error_cycles.push_back(error_cycle);
  endfunction

  function automatic bit error_cycle_hit(int epoch, longint frame, logic [63:0] word);
    foreach (error_cycles[i]) begin
      if (error_cycles[i].epoch == epoch && error_cycles[i].channel == int'(word[61:56]) &&
          error_cycles[i].cycle / FRAME_CYCLES == frame &&
          error_cycles[i].cycle % FRAME_CYCLES == longint'(word[47:36]) && word[52]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Compares the hits of the current epoch up to last_frame. Returns the
  // number of expected hits that were not received.
  function automatic int score_hits(longint last_frame);
    int missing = 0;
    longint received_last = -1;
    logic [63:0] word;
    bit matched;
    longint previous_cycle[string];

    env.stream.poll();
    foreach (env.stream.frames[f]) begin
      if (env.stream.frames[f].epoch != env.stream.epoch || env.stream.frames[f].is_event) continue;
      received_last = longint'(env.stream.frames[f].number);
      previous_cycle.delete();
      foreach (env.stream.frames[f].hits[h]) begin
        string key;
        word = env.stream.frames[f].hits[h];
        matched = 1'b0;
        foreach (expected_hits[i]) begin
          if (!expected_hits[i].found && expected_hits[i].epoch == env.stream.epoch &&
              expected_hits[i].frame == longint'(env.stream.frames[f].number) && expected_hits[i].word == word) begin
            expected_hits[i].found = 1'b1;
            matched = 1'b1;
            break;
          end
        end
        if (!matched)
          matched = error_cycle_hit(env.stream.epoch, longint'(env.stream.frames[f].number), word);
        checks++;
        if (!matched) begin
          fail($sformatf("unexpected hit %016h in frame %0d", word, env.stream.frames[f].number));
        end

        // Time order per channel and edge type
        key = $sformatf("%0d.%0d", word[61:56], word[55:54]);
        if (previous_cycle.exists(key) && previous_cycle[key] > longint'(word[47:36])) begin
          fail($sformatf(
               "hit %016h of frame %0d leaves after a later hit of its channel",
               word,
               env.stream.frames[f].number
               ));
        end
        previous_cycle[key] = longint'(word[47:36]);
      end
    end

    if (received_last < last_frame) begin
      fail($sformatf("frames up to %0d received, %0d due", received_last, last_frame));
    end
    foreach (expected_hits[i]) begin
      if (expected_hits[i].epoch != env.stream.epoch || expected_hits[i].frame > last_frame)
        continue;
      checks++;
      if (!expected_hits[i].found) missing++;
    end
    return missing;
  endfunction

  function automatic int lost_in_epoch();
    int lost = 0;
    foreach (env.stream.frames[f]) begin
      if (env.stream.frames[f].epoch == env.stream.epoch) lost += env.stream.frames[f].lost_count;
    end
    return lost;
  endfunction

  function automatic void report_missing();
    foreach (expected_hits[i]) begin
      if (expected_hits[i].epoch == env.stream.epoch && !expected_hits[i].found) begin
        $display("  missing hit %016h of frame %0d", expected_hits[i].word, expected_hits[i].frame);
      end
    end
  endfunction

  // REGISTER MODEL
  // Read-write registers as written, and the A configuration path to the ports.
  logic [31:0] mirror[logic [11:0]];

  typedef struct {
    longint boundary;
    logic [63:0] enable;
    bit half;
  } apply_t;

  apply_t applies[$];
  logic [63:0] active_enable;
  bit active_half;

  localparam int NUM_PAIRS = 32;
  localparam logic [11:0] BASE_ADDRS[11] = '{
      ADDR_CH_EN_LO,
      ADDR_CH_EN_HI,
      ADDR_MODE,
      ADDR_TOT_MAX,
      ADDR_TDL_SPAN,
      ADDR_TRIG_LAT,
      ADDR_TRIG_WIN,
      ADDR_CAL_CTRL,
      ADDR_CAL_TIMEOUT,
      ADDR_PWR_CTRL,
      ADDR_COINC_CTRL
  };
  logic [11:0] RW_ADDRS[$];  // the above, then every COINC_PAIR word

  function automatic void build_rw_addrs();
    RW_ADDRS.delete();
    foreach (BASE_ADDRS[i]) RW_ADDRS.push_back(BASE_ADDRS[i]);
    for (int pair = 0; pair < NUM_PAIRS; pair++) RW_ADDRS.push_back(pair_addr(pair));
  endfunction

  function automatic logic [11:0] pair_addr(int pair);
    return ADDR_COINC_PAIR + 12'(4 * pair);
  endfunction

  function automatic bit is_pair_addr(logic [11:0] addr);
    return addr >= ADDR_COINC_PAIR && addr < ADDR_COINC_PAIR + 12'(4 * NUM_PAIRS) && addr[1:0] == 2'd0;
  endfunction

  // One register at random, a COINC_PAIR word once in four
  function automatic logic [11:0] random_rw_addr();
    if ($urandom_range(3) == 0) return pair_addr($urandom_range(NUM_PAIRS - 1));
    return BASE_ADDRS[$urandom_range(10)];
  endfunction

  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    case (addr)
      ADDR_CH_EN_LO, ADDR_CH_EN_HI: return 32'hFFFF_FFFF;
      ADDR_MODE: return 32'h0000_3131;
      ADDR_TOT_MAX, ADDR_TDL_SPAN: return 32'h0000_01FF;
      ADDR_TRIG_LAT: return 32'h0000_1FFF;
      ADDR_TRIG_WIN: return 32'h0000_0FFF;
      ADDR_CAL_CTRL: return 32'h0000_1F03;
      ADDR_CAL_TIMEOUT: return 32'h0000_FFFF;
      ADDR_PWR_CTRL: return 32'h00FF_FF01;
      ADDR_IRQ_ENABLE: return 32'h0000_000F;
      ADDR_COINC_CTRL: return 32'h0FFF_0073;
      default: return is_pair_addr(addr) ? 32'h8000_3F3F : 32'h0;
    endcase
  endfunction

  // Enable bits of channels this build lacks are left out of every compare.
  function automatic logic [31:0] compare_mask(logic [11:0] addr);
    if (addr == ADDR_CH_EN_LO) return NUM_CHANNELS >= 32 ? 32'hFFFF_FFFF : CHANNEL_MASK;
    if (addr == ADDR_CH_EN_HI)
      return NUM_CHANNELS > 32 ? 32'((64'd1 << (NUM_CHANNELS - 32)) - 1) : 0;
    return 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] reset_value(logic [11:0] addr);
    case (addr)
      ADDR_TOT_MAX: return 32'd255;
      ADDR_TDL_SPAN: return 32'd268;
      ADDR_CAL_CTRL: return 32'h0000_1000;
      ADDR_CAL_TIMEOUT: return 32'd64;
      ADDR_PWR_CTRL: return 32'h0000_4000;
      ADDR_COINC_CTRL: return 32'h0004_0000;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] clamp_value(logic [11:0] addr, logic [31:0] value);
    logic [31:0] result = value;
    if (addr == ADDR_TDL_SPAN) begin
      if (value[8:0] < 9'd193) result[8:0] = 9'd193;
      if (value[8:0] > 9'd384) result[8:0] = 9'd384;
    end
    if (addr == ADDR_CAL_CTRL) begin
      if (value[12:8] < 5'd12) result[12:8] = 5'd12;
      if (value[12:8] > 5'd26) result[12:8] = 5'd26;
    end
    if (addr == ADDR_COINC_CTRL) begin
      if (value[1:0] == 2'd3) result[1:0] = 2'd0;
      if (value[27:16] < 12'd4) result[27:16] = 12'd4;
    end
    return result;
  endfunction

  function automatic void model_reset();
    foreach (RW_ADDRS[i]) mirror[RW_ADDRS[i]] = reset_value(RW_ADDRS[i]);
    mirror[ADDR_IRQ_ENABLE] = 32'h0;
    applies.delete();
    active_enable = '0;
    active_half   = 1'b0;
  endfunction

  // Records a write that the specification accepts, completed at the edge
  // that started cycle done_count.
  function automatic void note_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                     longint done_count);
    logic [31:0] byte_mask;
    logic [31:0] value;
    apply_t apply;
    if (mirror.exists(addr)) begin
      for (int i = 0; i < 4; i++) byte_mask[8*i+:8] = {8{strb[i]}};
      value = ((mirror[addr] & ~byte_mask) | (data & byte_mask)) & rw_mask(addr);
      mirror[addr] = clamp_value(addr, value);
    end
    if (addr == ADDR_APPLY && data[0]) begin
      apply.boundary = (done_count / FRAME_CYCLES + 1) * FRAME_CYCLES;
      apply.enable = {mirror[ADDR_CH_EN_HI], mirror[ADDR_CH_EN_LO]};
      apply.half = mirror[ADDR_MODE][8];
      if (applies.size() > 0 && applies[$].boundary == apply.boundary) applies[$] = apply;
      else applies.push_back(apply);
    end
  endfunction

  function automatic bit apply_pending();
    return applies.size() > 0;
  endfunction

  // PORT MONITORS
  int access_cycles;
  int accesses_timed;

  // A WALK_DATA read that succeeds waits one cycle more for the table RAM
  function automatic int read_waits(logic [11:0] addr, logic slverr);
    return (addr == ADDR_WALK_DATA && slverr === 1'b0) ? 2 : 1;
  endfunction

  // APB wait states and nothing accepted in reset
  always @(posedge env.clk iff active) begin
    if (reset_edges > 0) begin
      if (!env.rst_n) begin
        checks++;
        if (env.apb.pready !== 1'b0)
          fail($sformatf("o_pready is %b while reset is held", env.apb.pready));
        if (env.axis.tvalid !== 1'b0)
          fail($sformatf("o_axis_tvalid is %b while reset is held", env.axis.tvalid));
        access_cycles = 0;
      end else if (env.apb.psel === 1'b1 && env.apb.penable === 1'b1) begin
        if (!rst_sampled) begin
          // An access held across the end of reset is served as one set up
          // in the first cycle after reset, so its wait states count from the next
          checks++;
          if (env.apb.pready !== 1'b0)
            fail($sformatf("o_pready is %b in the first cycle after reset", env.apb.pready));
          access_cycles = 0;
        end else if (env.apb.pready === 1'b1) begin
          accesses_timed++;
          if (env.apb.pwrite && access_cycles != 0) begin
            fail($sformatf("write to 0x%03h took %0d wait states", env.apb.paddr, access_cycles));
          end
          if (!env.apb.pwrite && access_cycles != read_waits(env.apb.paddr, env.apb.pslverr)) begin
            fail($sformatf("read of 0x%03h took %0d wait states", env.apb.paddr, access_cycles));
          end
          access_cycles = 0;
        end else begin
          if (env.apb.pready !== 1'b0)
            fail($sformatf("o_pready is %b in an access", env.apb.pready));
          access_cycles++;
        end
      end else begin
        access_cycles = 0;
      end
    end
  end

  // Line enables and resolution follow the active configuration
  always @(negedge env.clk iff active) begin
    if (reset_edges > 0) begin
      if (!rst_sampled) begin
        model_reset();
        if (env.irq !== 1'b0) fail($sformatf("o_irq is %b in reset", env.irq));
      end else if (applies.size() > 0 && applies[0].boundary == env.count) begin
        active_enable = applies[0].enable;
        active_half   = applies[0].half;
        void'(applies.pop_front());
      end
      checks++;
      if (env.tdl_enable !== active_enable[NUM_CHANNELS-1:0]) begin
        fail($sformatf(
             "o_tdl_enable %b, active CH_EN %b", env.tdl_enable, active_enable[NUM_CHANNELS-1:0]));
      end
      if (env.tdl_half_res !== active_half)
        fail($sformatf("o_tdl_half_res %b, active res %b", env.tdl_half_res, active_half));
    end
  end

  // APB ACCESS
  longint last_done;  // count of the cycle started by the edge that completed the last access

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0,
                           logic [3:0] strb = 4'hF);
    logic slverr;
    env.bfm.write(addr, data, slverr, strb);
    last_done = env.count;
    checks++;
    if (slverr !== expect_error) begin
      fail($sformatf(
           "write 0x%08h to 0x%03h: pslverr %b, expected %b", data, addr, slverr, expect_error));
    end
    if (!expect_error) note_write(addr, data, strb, last_done);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic slverr;
    env.bfm.read(addr, data, slverr);
    last_done = env.count;
    checks++;
    if (slverr !== expect_error) begin
      fail($sformatf("read of 0x%03h: pslverr %b, expected %b", addr, slverr, expect_error));
    end
    if (!expect_error && $isunknown(data))
      fail($sformatf("read of 0x%03h returned %h", addr, data));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected_value,
                           logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    reg_read(addr, data);
    checks++;
    if ((data & mask) !== (expected_value & mask)) begin
      fail($sformatf(
           "register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
           addr,
           data,
           expected_value,
           mask
           ));
    end
  endtask

  // Value a read returns with no traffic, for the registers the reset tests read
  function automatic logic [31:0] expected_read(logic [11:0] addr);
    if (addr == ADDR_ID) return 32'h5457_4443;
    if (addr == ADDR_PARAMS) return PARAMS_VALUE;
    if (!mirror.exists(addr)) $fatal(1, "no expected value for 0x%03h", addr);
    return mirror[addr];
  endfunction

  task automatic check_mirror(logic [11:0] addr);
    check_reg(addr, mirror[addr], compare_mask(addr));
  endtask

  task automatic check_all_rw();
    foreach (RW_ADDRS[i]) check_mirror(RW_ADDRS[i]);
    check_mirror(ADDR_IRQ_ENABLE);
  endtask

  // One access driven by hand, for pprot and for accesses cut by reset
  task automatic raw_setup(logic [11:0] addr, bit is_write, logic [31:0] data, logic [2:0] prot);
    env.apb.psel = 1'b1;
    env.apb.penable = 1'b0;
    env.apb.pwrite = is_write;
    env.apb.paddr = addr;
    env.apb.pwdata = data;
    env.apb.pstrb = is_write ? 4'hF : 4'h0;
    env.apb.pprot = prot;
  endtask

  // One transfer driven by hand from a falling edge, returning on the falling
  // edge after its ready, so that a next call starts its setup back to back
  task automatic raw_transfer(bit is_write, logic [11:0] addr, logic [31:0] data,
                              output logic [31:0] rdata);
    raw_setup(addr, is_write, is_write ? data : 32'h0, 3'b000);
    @(negedge env.clk);
    env.apb.penable = 1'b1;
    do @(posedge env.clk); while (env.apb.pready !== 1'b1);
    rdata = env.apb.prdata;
    checks++;
    if (env.apb.pslverr !== 1'b0)
      fail($sformatf("back-to-back %s of 0x%03h refused", is_write ? "write" : "read", addr));
    @(negedge env.clk);
    if (is_write) note_write(addr, data, 4'hF, env.count);
  endtask

  task automatic raw_idle();
    env.apb.psel = 1'b0;
    env.apb.penable = 1'b0;
    env.apb.pwrite = 1'b0;
    env.apb.pstrb = 4'h0;
    env.apb.pprot = 3'b000;
  endtask

  // RESET
  task automatic start_reset();
    env.stream.poll();
    env.sink.active = 1'b0;
    env.rst_n = 1'b0;
  endtask

  task automatic end_reset();
    env.rst_n = 1'b1;
    env.sink.reset();
    env.sink.active = 1'b1;
    env.stream.reset();
  endtask

  // Holds reset for the given number of rising edges, from a falling edge
  task automatic reset_block(int cycles);
    start_reset();
    repeat (cycles) @(negedge env.clk);
    end_reset();
  endtask

  // One transfer across the end of a reset. With cut_cycles 0 reset is
  // already held and the setup cycle is its last cycle. Otherwise the setup
  // cycle is an ordinary one and reset is held for cut_cycles from the
  // access cycle on. The master holds the transfer until o_pready either way.
  task automatic transfer_across_reset(bit is_write, logic [11:0] addr, logic [31:0] data,
                                       int cut_cycles, output logic [31:0] rdata,
                                       output logic slverr);
    rdata = 32'h0;
    fork
      begin
        repeat (2) @(negedge env.clk);
        if (cut_cycles > 0) begin
          start_reset();
          repeat (cut_cycles) @(negedge env.clk);
        end
        end_reset();
      end
      if (is_write) env.bfm.write(addr, data, slverr);
      else env.bfm.read(addr, rdata, slverr);
    join
    last_done = env.count;
  endtask

  // Checks one such transfer as if set up in the first cycle after reset:
  // a write completes at the edge that starts count 2, a read one cycle later
  task automatic check_across_reset(bit is_write, logic [11:0] addr, logic [31:0] data,
                                    int cut_cycles, bit expect_error);
    logic [31:0] rdata;
    logic slverr;
    string what = $sformatf(
        "%s of 0x%03h %s",
        is_write ? "write" : "read",
        addr,
        cut_cycles > 0 ? $sformatf("cut by %0d reset cycles", cut_cycles) :
            "set up in the last reset cycle"
    );
    transfer_across_reset(is_write, addr, data, cut_cycles, rdata, slverr);
    check_equal({what, ": completion count"}, last_done, is_write ? 2 : 3);
    check_equal({what, ": pslverr"}, slverr, expect_error);
    if (is_write && !expect_error) note_write(addr, data, 4'hF, last_done);
    if (!is_write && !expect_error) begin
      check_equal({what, ": data"}, rdata & compare_mask(addr), expected_read(addr) & compare_mask(addr));
    end
  endtask

  // Waits until frame is closed and sent
  task automatic wait_frame_out(longint frame);
    wait_count(frame_start(frame + 1) + FRAME_DEADLINE + 64);
  endtask

  // CRC-32 of a header and hit words, bit by bit
  function automatic logic [31:0] crc32_words(logic [63:0] words[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        crc = (crc[0] ^ words[w][bit_index]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // The engine runs its clearing pass (state CLEAR) in the first NUM_TAPS
  // cycles after reset and is IDLE on channel 0 after it, as no channel is
  // enabled. A read close to the end of the pass may see either.
  task automatic check_cal_stat_after_reset();
    logic [31:0] data;
    longint issued;
    issued = env.count;
    reg_read(ADDR_CAL_STAT, data);
    checks++;
    if (issued + 4 < NUM_TAPS) begin
      if (data !== 32'h0000_0100) fail($sformatf("CAL_STAT 0x%08h in the clearing pass", data));
    end else if (issued > NUM_TAPS) begin
      if (data !== 32'h0) fail($sformatf("CAL_STAT 0x%08h after the clearing pass", data));
    end else if (data !== 32'h0 && data !== 32'h0000_0100) begin
      fail($sformatf("CAL_STAT 0x%08h at the end of the clearing pass", data));
    end
    if (issued <= NUM_TAPS) begin
      wait_count(NUM_TAPS + 2);
      check_reg(ADDR_CAL_STAT, 32'h0);
    end
  endtask

  // TESTS

  task automatic test_reset_values();
    logic [31:0] data;
    for (int pass = 0; pass < 2; pass++) begin
      check_reg(ADDR_ID, 32'h5457_4443);
      check_reg(ADDR_PARAMS, PARAMS_VALUE);
      check_cal_stat_after_reset();
      check_all_rw();
      check_reg(ADDR_APPLY, 32'h0);
      check_reg(ADDR_FRAME_LO, 32'h0);
      check_reg(ADDR_FRAME_HI, 32'h0);
      check_reg(ADDR_ENC_ERR, 32'h0);
      check_reg(ADDR_TRIG_COUNT, 32'h0);
      check_reg(ADDR_TRIG_LOST, 32'h0);
      check_reg(ADDR_COINC_COUNT, 32'h0);
      check_reg(ADDR_IRQ_STATUS, 32'h0);
      for (int channel = 0; channel < 64; channel++) begin
        if (channel < NUM_CHANNELS) check_reg(ADDR_STAT_LOST + 12'(4 * channel), 32'h0);
        else reg_read(ADDR_STAT_LOST + 12'(4 * channel), data, 1'b1);
      end
      check_equal("o_irq", env.irq, 0);
      if (pass == 1) break;

      // Move every register away from its reset value, then reset mid-frame
      reg_write(ADDR_CH_EN_LO, 32'h0000_00A5);
      reg_write(ADDR_CH_EN_HI, 32'h0000_0001);
      reg_write(ADDR_MODE, 32'h0000_0111);
      reg_write(ADDR_TOT_MAX, 32'd17);
      reg_write(ADDR_TDL_SPAN, 32'd300);
      reg_write(ADDR_TRIG_LAT, 32'd5750);
      reg_write(ADDR_TRIG_WIN, 32'd575);
      reg_write(ADDR_CAL_CTRL, 32'h0000_0E01);
      reg_write(ADDR_CAL_TIMEOUT, 32'd3);
      reg_write(ADDR_PWR_CTRL, 32'h0000_2001);
      reg_write(ADDR_IRQ_ENABLE, 32'h0000_000F);
      reg_write(ADDR_COINC_CTRL, 32'h0123_0052);
      for (int pair = 0; pair < NUM_PAIRS; pair++) reg_write(pair_addr(pair), $urandom());
      reg_write(ADDR_APPLY, 32'h1);
      check_all_rw();
      check_reg(ADDR_APPLY, 32'h1);
      wait_count(frame_start(1) + 200);
      reg_write(ADDR_CH_EN_LO, 32'h0000_0003);
      reg_write(ADDR_APPLY, 32'h1);
      wait_count(frame_start(1) + 300);
      reset_block(5);
      @(negedge env.clk);
    end

    // The applied enables must not come back after the reset
    wait_count(frame_start(1) + 10);
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic [11:0] addr;
    logic [ 3:0] strb;
    logic [11:0] unmapped[$];

    // Read-write registers with byte strobes
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(10) == 0) addr = ADDR_IRQ_ENABLE;
      else addr = random_rw_addr();
      data = $urandom();
      strb = 4'($urandom_range(15));
      if (addr == ADDR_MODE && strb[0] && data[5:4] == 2'd3) data[5:4] = 2'd2;
      if (addr == ADDR_CAL_CTRL && strb[0] && data[1:0] == 2'd3) data[1:0] = 2'd1;
      // TDL_SPAN spans two bytes and is clamped: its bytes are written together
      if (addr == ADDR_TDL_SPAN) strb[1] = strb[0];
      // and so is COINC_CTRL.holdoff
      if (addr == ADDR_COINC_CTRL) strb[3] = strb[2];
      reg_write(addr, data, 1'b0, strb);
      if ($urandom_range(2) == 0) check_mirror(random_rw_addr());
      if ($urandom_range(3) == 0) check_mirror(addr);
    end
    check_all_rw();
    check_reg(ADDR_APPLY, 32'h0);

    // Unused bits read as 0
    foreach (RW_ADDRS[i]) reg_write(RW_ADDRS[i], 32'hFFFF_FFFF & ~32'h0000_0020 & ~32'h0000_0002);
    reg_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    check_all_rw();
    reg_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // i_pprot is ignored
    for (int prot = 1; prot < 8; prot++) begin
      logic [31:0] value = 32'($urandom_range(32'h1FFF));
      @(negedge env.clk);
      raw_setup(ADDR_TRIG_LAT, 1'b1, value, 3'(prot));
      @(negedge env.clk);
      env.apb.penable = 1'b1;
      @(posedge env.clk);
      checks++;
      if (env.apb.pready !== 1'b1 || env.apb.pslverr !== 1'b0)
        fail($sformatf("write with pprot %0d refused", prot));
      @(negedge env.clk);
      raw_idle();
      note_write(ADDR_TRIG_LAT, value, 4'hF, env.count);
      check_mirror(ADDR_TRIG_LAT);
    end

    // Transfers back to back, with no idle cycle between them: a read finds
    // the write just before it done, and so does a second write's merge
    for (int i = 0; i < 24; i++) begin
      logic [11:0] first = random_rw_addr();
      logic [11:0] second = random_rw_addr();
      logic [31:0] values[3];
      logic [11:0] targets[3] = '{first, second, first};
      foreach (values[k]) begin
        values[k] = $urandom();
        if (targets[k] == ADDR_MODE && values[k][5:4] == 2'd3) values[k][5:4] = 2'd2;
        if (targets[k] == ADDR_CAL_CTRL && values[k][1:0] == 2'd3) values[k][1:0] = 2'd1;
      end
      @(negedge env.clk);
      raw_transfer(1'b1, first, values[0], data);
      raw_transfer(1'b0, first, 32'h0, data);
      check_equal($sformatf("read of 0x%03h right after its write", first),
                  data & compare_mask(first), mirror[first] & compare_mask(first));
      raw_transfer(1'b1, second, values[1], data);
      raw_transfer(1'b1, first, values[2], data);
      raw_transfer(1'b0, second, 32'h0, data);
      check_equal($sformatf("read of 0x%03h two transfers after its write", second),
                  data & compare_mask(second), mirror[second] & compare_mask(second));
      raw_transfer(1'b0, first, 32'h0, data);
      check_equal($sformatf("read of 0x%03h after a write back to back", first),
                  data & compare_mask(first), mirror[first] & compare_mask(first));
      // A clearing write, then the read of the counter
      raw_transfer(1'b1, ADDR_ENC_ERR, $urandom(), data);
      raw_transfer(1'b0, ADDR_ENC_ERR, 32'h0, data);
      check_equal("ENC_ERR read right after its clearing write", data, 0);
      raw_idle();
    end
    check_all_rw();

    // Read-only registers refuse writes and keep their value
    foreach (RW_ADDRS[i]) reg_write(RW_ADDRS[i], $urandom() & ~32'h0000_0020 & ~32'h0000_0002);
    reg_write(ADDR_ID, 32'h0, 1'b1);
    reg_write(ADDR_PARAMS, 32'h0, 1'b1);
    reg_write(ADDR_FRAME_LO, 32'h1234, 1'b1);
    reg_write(ADDR_FRAME_HI, 32'h12, 1'b1);
    reg_write(ADDR_CAL_STAT, 32'hFFFF_FFFF, 1'b1);
    reg_write(ADDR_GATED_LO, 32'hFFFF_FFFF, 1'b1);
    reg_write(ADDR_GATED_HI, 32'hFFFF_FFFF, 1'b1);
    reg_write(ADDR_TRIG_COUNT, 32'hFFFF_FFFF, 1'b1);
    reg_write(ADDR_COINC_COUNT + 12'd1, 32'hFFFF_FFFF, 1'b1);
    check_reg(ADDR_ID, 32'h5457_4443);
    check_reg(ADDR_PARAMS, PARAMS_VALUE);
    check_reg(ADDR_FRAME_HI, 32'h0);
    check_reg(ADDR_TRIG_COUNT, 32'h0);
    check_all_rw();

    // Counters and status take writes without an error
    reg_write(ADDR_ENC_ERR, 32'hFFFF_FFFF);
    reg_write(ADDR_TRIG_LOST, 32'hFFFF_FFFF);
    reg_write(ADDR_COINC_COUNT, 32'hFFFF_FFFF);
    check_reg(ADDR_COINC_COUNT, 32'h0);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      reg_write(ADDR_STAT_LOST + 12'(4 * channel), 32'hFFFF_FFFF);
    end
    reg_write(ADDR_IRQ_STATUS, 32'h0000_000F);
    reg_write(ADDR_APPLY, 32'h0000_0000);
    check_reg(ADDR_APPLY, 32'h0);
    reg_write(ADDR_APPLY, 32'hFFFF_FFFE);
    check_reg(ADDR_APPLY, 32'h0);

    // Unmapped addresses
    unmapped = '{
        12'h008,
        12'h00C,
        12'h028,
        12'h02C,
        12'h07C,
        12'h08C,
        12'h0A4,
        12'h0FC,
        12'h1FC,
        12'h280,
        12'h284,
        12'h800,
        12'hFFC
    };
    for (int i = 0; i < 12; i++) unmapped.push_back(12'h0A4 + 12'(4 * $urandom_range(22)));
    for (int i = 0; i < 12; i++) unmapped.push_back(12'h280 + 12'(4 * $urandom_range(863)));
    for (int channel = NUM_CHANNELS; channel < 64; channel++) begin
      unmapped.push_back(ADDR_STAT_LOST + 12'(4 * channel));
    end
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, 1'b1);
      reg_write(unmapped[i], $urandom(), 1'b1);
    end

    // Unaligned addresses, with data that would change the register
    foreach (RW_ADDRS[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        reg_read(RW_ADDRS[i] + 12'(offset), data, 1'b1);
        reg_write(RW_ADDRS[i] + 12'(offset), ~mirror[RW_ADDRS[i]], 1'b1);
      end
    end
    for (int offset = 1; offset < 4; offset++) begin
      reg_write(ADDR_APPLY + 12'(offset), 32'hFFFF_FFFF, 1'b1);
      reg_write(ADDR_IRQ_ENABLE + 12'(offset), 32'hFFFF_FFFF, 1'b1);
      reg_write(ADDR_ID + 12'(offset), 32'h0, 1'b1);
      reg_write(ADDR_ENC_ERR + 12'(offset), 32'h0, 1'b1);
      reg_write(ADDR_STAT_LOST + 12'(offset), 32'h0, 1'b1);
      reg_read(ADDR_ID + 12'(offset), data, 1'b1);
      reg_read(ADDR_STAT_LOST + 12'(offset), data, 1'b1);
    end
    check_all_rw();
    check_reg(ADDR_APPLY, 32'h0);
    check_reg(ADDR_ID, 32'h5457_4443);

    // The refused APPLY writes must not reach the ports at the next boundary
    wait_count(frame_start(env.count / FRAME_CYCLES + 1) + 20);
    check_equal("APB accesses timed", accesses_timed > 500, 1);
  endtask

  task automatic test_clamp();
    int span_values[$] = '{0, 1, 100, 192, 193, 194, 268, 300, 383, 384, 385, 400, 511};
    int span_high_bits[$] = '{0, 32'h200, 32'hFFFF_FE00};
    logic [31:0] value;
    foreach (span_values[i]) begin
      foreach (span_high_bits[j]) begin
        value = 32'(span_values[i]) | 32'(span_high_bits[j]);
        reg_write(ADDR_TDL_SPAN, value);
        check_mirror(ADDR_TDL_SPAN);
        check_equal("clamped TDL_SPAN model", mirror[ADDR_TDL_SPAN],
                    span_values[i] < 193 ? 193 : span_values[i] > 384 ? 384 : span_values[i]);
      end
    end
    for (int hits_log2 = 0; hits_log2 < 32; hits_log2++) begin
      value = {19'($urandom()), 5'(hits_log2), 6'($urandom()), 2'($urandom_range(2))};
      reg_write(ADDR_CAL_CTRL, value);
      check_mirror(ADDR_CAL_CTRL);
      check_equal("clamped hits_log2 model", mirror[ADDR_CAL_CTRL][12:8],
                  hits_log2 < 12 ? 12 : hits_log2 > 26 ? 26 : hits_log2);
      // hits_log2 alone through its byte strobe
      value = {16'($urandom()), 3'($urandom()), 5'(31 - hits_log2), 8'($urandom())};
      reg_write(ADDR_CAL_CTRL, value, 1'b0, 4'b0010);
      check_mirror(ADDR_CAL_CTRL);
    end

    // COINC_CTRL: hold-off clamped to at least 4, source 3 stored as 0
    for (int holdoff = 0; holdoff < 4096; holdoff += (holdoff < 8 || holdoff > 4088) ? 1 : 509) begin
      for (int source = 0; source < 4; source++) begin
        value = {4'($urandom()), 12'(holdoff), 9'($urandom()), 3'($urandom()), 2'($urandom()), 2'(source)};
        reg_write(ADDR_COINC_CTRL, value);
        check_mirror(ADDR_COINC_CTRL);
        check_equal("clamped holdoff model", mirror[ADDR_COINC_CTRL][27:16], holdoff < 4 ? 4 : holdoff);
        check_equal("source model", mirror[ADDR_COINC_CTRL][1:0], source == 3 ? 0 : source);
      end
    end

    // COINC_PAIR channel fields as written, also beyond the build
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      value = {1'($urandom()), 17'($urandom()), 6'(63 - pair), 2'($urandom()), 6'(pair + 32)};
      reg_write(pair_addr(pair), value);
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) check_mirror(pair_addr(pair));
  endtask

  task automatic test_apply();
    logic [31:0] data;

    // Plain APPLY in mid-frame
    wait_count(100);
    reg_write(ADDR_CH_EN_LO, 32'h0000_000F);
    reg_write(ADDR_MODE, 32'h0000_0100);
    check_mirror(ADDR_CH_EN_LO);
    check_reg(ADDR_APPLY, 32'h0);
    reg_write(ADDR_APPLY, 32'h1);
    check_reg(ADDR_APPLY, 32'h1);
    wait_count(frame_start(1) - 20);
    check_reg(ADDR_APPLY, 32'h1);
    wait_count(frame_start(1) + 10);
    check_reg(ADDR_APPLY, 32'h0);

    // A shadow written after APPLY waits for the next APPLY
    reg_write(ADDR_CH_EN_LO, 32'h0000_00F0);
    reg_write(ADDR_APPLY, 32'h1);
    reg_write(ADDR_CH_EN_LO, 32'h0000_003C);
    reg_write(ADDR_MODE, 32'h0000_0000);
    check_mirror(ADDR_CH_EN_LO);
    wait_count(frame_start(2) + 10);
    check_reg(ADDR_APPLY, 32'h0);
    check_mirror(ADDR_CH_EN_LO);
    wait_count(frame_start(3) + 10);
    reg_write(ADDR_APPLY, 32'h1);

    // Two APPLY writes before one boundary
    wait_count(frame_start(4) + 100);
    reg_write(ADDR_CH_EN_LO, 32'h0000_0011);
    reg_write(ADDR_MODE, 32'h0000_0000);
    reg_write(ADDR_APPLY, 32'h1);
    reg_write(ADDR_CH_EN_LO, 32'h0000_0022);
    reg_write(ADDR_MODE, 32'h0000_0100);
    reg_write(ADDR_APPLY, 32'h1);
    check_reg(ADDR_APPLY, 32'h1);

    // APPLY completing at the boundary edge itself takes the boundary after
    wait_count(frame_start(5) + 100);
    reg_write(ADDR_CH_EN_LO, 32'h0000_0081);
    reg_write(ADDR_MODE, 32'h0000_0010);
    wait_count(frame_start(6) - 3);
    reg_write(ADDR_APPLY, 32'h1);
    check_equal("APPLY completion cycle", last_done, frame_start(6));
    wait_count(frame_start(6) + 20);
    check_reg(ADDR_APPLY, 32'h1);

    // APPLY completing one edge before the boundary takes that boundary
    wait_count(frame_start(7) + 100);
    reg_write(ADDR_CH_EN_LO, 32'h0000_005A);
    reg_write(ADDR_MODE, 32'h0000_0100);
    wait_count(frame_start(8) - 4);
    reg_write(ADDR_APPLY, 32'h1);
    check_equal("APPLY completion cycle", last_done, frame_start(8) - 1);

    // A shadow write completing at the boundary edge after an APPLY
    wait_count(frame_start(8) + 100);
    check_reg(ADDR_APPLY, 32'h0);
    reg_write(ADDR_CH_EN_LO, 32'h0000_00C3);
    reg_write(ADDR_MODE, 32'h0000_0000);
    reg_write(ADDR_APPLY, 32'h1);
    wait_count(frame_start(9) - 3);
    reg_write(ADDR_CH_EN_LO, 32'h0000_0018);
    check_equal("shadow write completion cycle", last_done, frame_start(9));
    wait_count(frame_start(9) + 10);
    check_reg(ADDR_APPLY, 32'h0);
    reg_read(ADDR_CH_EN_LO, data);
    check_equal("CH_EN_LO reads the written value", data & CHANNEL_MASK, 32'h18);
    wait_count(frame_start(10) + 10);
  endtask

  task automatic test_frame_number();
    logic [31:0] low;
    logic [31:0] high;
    longint issued_count;
    longint frame;
    int offsets[$] = '{5, 50, 1000, 2047, 4000, 4085};

    for (int pass = 0; pass < 2; pass++) begin
      for (int f = 0; f < (pass == 0 ? 4 : 2); f++) begin
        foreach (offsets[i]) begin
          wait_count(frame_start(f) + offsets[i]);
          issued_count = env.count;
          reg_read(ADDR_FRAME_LO, low);
          frame = issued_count / FRAME_CYCLES;
          checks++;
          if (last_done / FRAME_CYCLES == frame) begin
            if (low != 32'(frame)) fail($sformatf("FRAME_LO %0d in frame %0d", low, frame));
          end else if (low != 32'(frame) && low != 32'(frame + 1)) begin
            fail($sformatf("FRAME_LO %0d across boundary of frame %0d", low, frame + 1));
          end
          reg_read(ADDR_FRAME_HI, high);
          check_equal("FRAME_HI", high, 0);
        end
      end

      // The stream and the register agree on the frame number
      env.stream.poll();
      check_equal("frames sent before the register read", env.stream.frames.size() > 0, 1);
      if (env.stream.frames.size() > 0) begin
        check_equal("last frame sent", env.stream.frames[$].number, low - 1);
        check_equal("last frame sent after the reset", env.stream.frames[$].epoch,
                    env.stream.epoch);
      end
      if (pass == 1) break;

      wait_count(frame_start(4) + 700);
      reset_block(3);
      @(negedge env.clk);
    end
  endtask

  // HIT_LOST, ENC_ERR, STAT_LOST, IRQ_STATUS, IRQ_ENABLE and o_irq
  task automatic check_irq_follows(bit expected_level);
    // o_irq is registered: the level is due one cycle after the register write
    @(negedge env.clk);
    check_equal("o_irq after the interrupt register write", env.irq, expected_level);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    int missing;
    int lost;
    longint burst_start;
    longint coinc_frame;

    // Channels 0 and 1 in LEAD mode from frame 1
    reg_write(ADDR_CH_EN_LO, 32'h0000_0003);
    reg_write(ADDR_MODE, 32'h0000_0000);
    reg_write(ADDR_APPLY, 32'h1);

    // Unresolvable snapshots on channel 0, clean edges on channel 1
    wait_count(frame_start(1) + 100);
    add_narrow_pulse(0, frame_start(1) + 200);
    add_narrow_pulse(0, frame_start(1) + 260);
    add_narrow_pulse(0, frame_start(1) + 320);
    add_rise(1, frame_start(1) + 200, 220, 0);
    add_fall(1, frame_start(1) + 230, 140, 0);
    add_rise(1, frame_start(1) + 330, 155, 0);
    add_fall(1, frame_start(1) + 340, 141, 0);
    add_rise(0, frame_start(1) + 1000, 150, 0);
    wait_count(frame_start(1) + 500);
    check_reg(ADDR_ENC_ERR, 32'd3);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    check_equal("o_irq with nothing enabled", env.irq, 0);

    // Interrupt enable and write-one-to-clear
    reg_write(ADDR_IRQ_ENABLE, 32'h0000_0004);
    check_irq_follows(1'b1);
    reg_write(ADDR_IRQ_STATUS, 32'h0000_0000);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    reg_write(ADDR_IRQ_STATUS, 32'h0000_000B);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    check_equal("o_irq", env.irq, 1);
    reg_write(ADDR_IRQ_ENABLE, 32'h0000_000B);
    check_irq_follows(1'b0);
    reg_write(ADDR_IRQ_ENABLE, 32'h0000_0004);
    check_irq_follows(1'b1);
    reg_write(ADDR_IRQ_STATUS, 32'h0000_0004);
    check_irq_follows(1'b0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // Counter clear on write, refused unaligned write keeps it
    reg_write(ADDR_ENC_ERR + 12'd2, 32'h0, 1'b1);
    check_reg(ADDR_ENC_ERR, 32'd3);
    reg_write(ADDR_ENC_ERR, 32'h1234_5678);
    check_reg(ADDR_ENC_ERR, 32'd0);

    // Orphan falling edge in TOT mode: the rise was taken in LEAD mode
    wait_count(frame_start(1) + 1200);
    reg_write(ADDR_MODE, 32'h0000_0020);
    reg_write(ADDR_APPLY, 32'h1);
    wait_count(frame_start(2) + 100);
    add_edge(0, frame_start(2) + 300, 170, 1'b0);
    add_edge(1, frame_start(2) + 500, 238, 1'b1);
    add_edge(1, frame_start(2) + 503, 130, 1'b0);
    expect_hit(1, EDGE_TOT, frame_start(2) + 500, 238, (3 << 12) | 130);
    wait_count(frame_start(2) + 700);
    check_reg(ADDR_ENC_ERR, 32'd1);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    check_equal("o_irq on a new encoder error", env.irq, 1);
    reg_write(ADDR_IRQ_STATUS, 32'h0000_0004);
    check_irq_follows(1'b0);

    // Channel FIFO overrun: two edges a cycle on channel 1 in LEAD_TRAIL mode
    reg_write(ADDR_MODE, 32'h0000_0010);
    reg_write(ADDR_APPLY, 32'h1);
    reg_write(ADDR_IRQ_ENABLE, 32'h0000_0001);
    wait_count(frame_start(3) + 100);
    burst_start = frame_start(3) + 200;
    for (int i = 0; i < 24; i++) begin
      add_rise(1, burst_start + i, 250 - (i % 4), 1);
      add_fall(1, burst_start + i, 150 + (i % 4), 1);
    end
    wait_count(burst_start + 200);
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    check_equal("o_irq on lost hits", env.irq, 1);

    wait_frame_out(3);
    missing = score_hits(3);
    lost = lost_in_epoch();
    check_equal("hits lost in the burst", missing > 0, 1);
    check_equal("trailer lost counts against missing hits", lost, missing);
    if (lost != missing) report_missing();
    check_reg(ADDR_STAT_LOST + 12'd4, 32'(missing));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel != 1) check_reg(ADDR_STAT_LOST + 12'(4 * channel), 32'd0);
    end
    reg_write(ADDR_STAT_LOST + 12'd4, 32'h0);
    check_reg(ADDR_STAT_LOST + 12'd4, 32'd0);
    reg_write(ADDR_STAT_LOST + 12'(4 * NUM_CHANNELS), 32'h0, 1'b1);
    reg_write(ADDR_IRQ_STATUS, 32'h0000_0001);
    check_irq_follows(1'b0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // Trigger counters clear on write without an error
    reg_write(ADDR_TRIG_LOST, 32'hFFFF_FFFF);
    check_reg(ADDR_TRIG_LOST, 32'h0);
    reg_write(ADDR_TRIG_COUNT, 32'h0, 1'b1);

    // Coincidences of pair (0, 1) in triggerless mode count in COINC_COUNT
    // and, as internal triggers, in TRIG_COUNT; a write clears COINC_COUNT
    reg_write(pair_addr(0), 32'h8000_0100);
    reg_write(ADDR_COINC_CTRL, 32'h0004_0011);
    coinc_frame = env.count / FRAME_CYCLES + 1;
    wait_count(frame_start(coinc_frame) + 100);
    for (int i = 0; i < 5; i++) begin
      longint cycle = frame_start(coinc_frame) + 200 + 50 * i;
      add_rise(0, cycle, 200, 1);
      add_rise(1, cycle + i % 2, 180 + i, 1);
      add_fall(0, cycle + 10, 130, 1);
      add_fall(1, cycle + 12, 140, 1);
    end
    add_rise(0, frame_start(coinc_frame) + 600, 200, 1);
    add_rise(1, frame_start(coinc_frame) + 602, 180, 1);
    add_fall(0, frame_start(coinc_frame) + 610, 130, 1);
    add_fall(1, frame_start(coinc_frame) + 612, 140, 1);

    // A leading edge flagged ENC_ERR, beside a narrow pulse, takes part
    add_narrow_pulse(0, frame_start(coinc_frame) + 700);
    add_edge(0, frame_start(coinc_frame) + 700, 120, 1'b1);
    add_rise(1, frame_start(coinc_frame) + 700, 180, 1);
    add_fall(0, frame_start(coinc_frame) + 710, 130, 1);
    add_fall(1, frame_start(coinc_frame) + 712, 140, 1);
    wait_count(frame_start(coinc_frame) + 900);
    check_reg(ADDR_COINC_COUNT, 32'd6);
    check_reg(ADDR_TRIG_COUNT, 32'd6);
    reg_write(ADDR_COINC_COUNT + 12'd2, 32'h0, 1'b1);
    check_reg(ADDR_COINC_COUNT, 32'd6);
    reg_write(ADDR_COINC_COUNT, 32'h0);
    check_reg(ADDR_COINC_COUNT, 32'd0);
    check_reg(ADDR_TRIG_COUNT, 32'd6);
    $display("counters: %0d hits lost in the burst", missing);
  endtask

  task automatic test_reset();
    logic [31:0] data;
    logic slverr;
    int missing;

    // Traffic on channels 0 to 3 from frame 1
    reg_write(ADDR_CH_EN_LO, 32'h0000_000F);
    reg_write(ADDR_APPLY, 32'h1);
    wait_count(frame_start(1) - 200);
    for (int i = 0; i < 28; i++) begin
      for (int channel = 0; channel < 4; channel++) begin
        add_rise(channel, frame_start(1) + 20 + 30 * i + channel, 200 + channel, 0);
        add_fall(channel, frame_start(1) + 35 + 30 * i + channel, 130 + channel, 0);
      end
    end

    // Stall the stream so that words wait at the output
    wait_count(frame_start(1) - 30);
    env.sink.stall(100_000);
    wait_count(frame_start(1) + 900);
    reg_write(ADDR_CH_EN_LO, 32'h0000_00FF);
    reg_write(ADDR_APPLY, 32'h1);
    check_equal("tvalid pending before reset", env.axis.tvalid, 1);

    // Reset in the wait state of a read
    @(negedge env.clk);
    raw_setup(ADDR_ID, 1'b0, 32'h0, 3'b000);
    @(negedge env.clk);
    env.apb.penable = 1'b1;
    @(negedge env.clk);
    start_reset();
    repeat (10) @(negedge env.clk);

    // First access in the first cycle after reset
    raw_idle();
    fork
      begin
        @(negedge env.clk);
        end_reset();
      end
      env.bfm.write(ADDR_TOT_MAX, 32'd77, slverr);
    join
    last_done = env.count;
    check_equal("first write after reset completion cycle", last_done, 2);
    check_equal("first write after reset pslverr", slverr, 0);
    note_write(ADDR_TOT_MAX, 32'd77, 4'hF, last_done);
    env.sink.stall(0);
    check_all_rw();
    check_reg(ADDR_APPLY, 32'h0);
    check_reg(ADDR_ENC_ERR, 32'h0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
    check_reg(ADDR_FRAME_LO, 32'h0);

    // New traffic after the reset, frames from 0
    reg_write(ADDR_CH_EN_LO, 32'h0000_000C);
    reg_write(ADDR_APPLY, 32'h1);
    wait_count(frame_start(1) + 10);
    for (int i = 0; i < 10; i++) begin
      add_rise(2, frame_start(1) + 100 + 40 * i, 180, 0);
      add_fall(2, frame_start(1) + 120 + 40 * i, 125, 0);
      add_rise(3, frame_start(1) + 101 + 40 * i, 230, 0);
      add_fall(3, frame_start(1) + 110 + 40 * i, 121, 0);
    end
    wait_frame_out(1);
    missing = score_hits(1);
    check_equal("hits missing after the first reset", missing, 0);
    check_equal("lost after the first reset", lost_in_epoch(), 0);

    // Reset of one cycle in the setup phase, words pending, a read first after it
    for (int i = 0; i < 10; i++) begin
      add_rise(2, frame_start(3) + 100 + 10 * i, 180, 0);
      add_fall(2, frame_start(3) + 105 + 10 * i, 125, 0);
    end
    wait_count(frame_start(3) + 50);
    env.sink.ready_percent = 40;
    wait_count(frame_start(4) + 5);
    env.sink.stall(100);
    wait_count(frame_start(4) + 60);
    raw_setup(ADDR_MODE, 1'b1, 32'h0000_0101, 3'b000);
    start_reset();
    fork
      begin
        @(negedge env.clk);
        end_reset();
      end
      env.bfm.read(ADDR_TOT_MAX, data, slverr);
    join
    last_done = env.count;
    check_equal("first read after reset completion cycle", last_done, 3);
    check_equal("first read after reset pslverr", slverr, 0);
    check_equal("first read after reset data", data, 255);
    env.sink.stall(0);
    check_all_rw();
    wait_count(frame_start(2) + 100);
    missing = score_hits(1);
    check_equal("lost after the second reset", lost_in_epoch(), 0);

    // Reset in the access phase of a write
    @(negedge env.clk);
    raw_setup(ADDR_CH_EN_LO, 1'b1, 32'h0000_00FF, 3'b000);
    @(negedge env.clk);
    env.apb.penable = 1'b1;
    start_reset();
    repeat (2) @(negedge env.clk);
    raw_idle();
    end_reset();
    @(negedge env.clk);
    check_all_rw();
    wait_count(frame_start(1) + 100);
    check_equal("frames after the third reset", score_hits(0), 0);
  endtask

  // Accesses set up in the last cycle of a reset and held into the first
  // cycle after it. Each round moves a few registers away from their reset
  // values first, so a read must return the value after the reset.
  task automatic test_reset_edge_write();
    logic [11:0] write_addrs[3] = '{ADDR_TRIG_LAT, ADDR_PWR_CTRL, ADDR_IRQ_ENABLE};
    logic [31:0] write_values[3] = '{32'd1234, 32'h0012_3401, 32'h0000_0004};

    for (int round = 0; round < 7; round++) begin
      reg_write(ADDR_TOT_MAX, 32'd99);
      reg_write(ADDR_TRIG_LAT, 32'd777);
      reg_write(ADDR_IRQ_ENABLE, 32'h0000_000A);
      @(negedge env.clk);
      start_reset();
      repeat ($urandom_range(5, 1)) @(negedge env.clk);
      case (round)
        0, 1, 2: check_across_reset(1'b1, write_addrs[round], write_values[round], 0, 1'b0);
        3: check_across_reset(1'b0, ADDR_TOT_MAX, 32'h0, 0, 1'b0);
        4: check_across_reset(1'b0, ADDR_ID, 32'h0, 0, 1'b0);
        5: check_across_reset(1'b1, 12'h028, 32'hFFFF_FFFF, 0, 1'b1);
        6: check_across_reset(1'b0, 12'h028, 32'h0, 0, 1'b1);
      endcase
      check_all_rw();
    end

    // Refused writes change nothing
    for (int round = 0; round < 2; round++) begin
      @(negedge env.clk);
      start_reset();
      repeat ($urandom_range(5, 1)) @(negedge env.clk);
      if (round == 0) check_across_reset(1'b1, ADDR_ID, 32'h0, 0, 1'b1);
      else check_across_reset(1'b1, ADDR_TRIG_LAT + 12'd1, 32'h0000_0FFF, 0, 1'b1);
      check_reg(ADDR_ID, 32'h5457_4443);
      check_all_rw();
    end

    // The enable written across the reset raises o_irq for an encoder error
    @(negedge env.clk);
    start_reset();
    repeat ($urandom_range(5, 1)) @(negedge env.clk);
    check_across_reset(1'b1, ADDR_IRQ_ENABLE, 32'h0000_0004, 0, 1'b0);
    check_mirror(ADDR_IRQ_ENABLE);
    reg_write(ADDR_CH_EN_LO, 32'h0000_0001);
    reg_write(ADDR_APPLY, 32'h1);
    wait_count(frame_start(1) + 100);
    add_narrow_pulse(0, frame_start(1) + 200);
    wait_count(frame_start(1) + 300);
    check_reg(ADDR_ENC_ERR, 32'd1);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    check_equal("o_irq for the enable written across reset", env.irq, 1);
    wait_frame_out(1);
    check_equal("hits after the last reset", score_hits(1), 0);
  endtask

  // Transfers set up in an ordinary cycle whose access cycle a reset of one
  // to five cycles cuts, with the master holding them to their o_pready
  task automatic test_reset_cut_write();
    logic [31:0] value;
    for (int cut = 1; cut <= 5; cut++) begin
      for (int target = 0; target < 4; target++) begin
        reg_write(ADDR_TOT_MAX, 32'd99);
        reg_write(ADDR_IRQ_ENABLE, 32'h0000_000A);
        @(negedge env.clk);
        case (target)
          0: begin
            value = 32'($urandom_range(32'h1FFF, 1));
            check_across_reset(1'b1, ADDR_TRIG_LAT, value, cut, 1'b0);
            check_reg(ADDR_TRIG_LAT, value);
          end
          1: begin
            value = 32'($urandom_range(15, 1));
            check_across_reset(1'b1, ADDR_IRQ_ENABLE, value, cut, 1'b0);
            check_reg(ADDR_IRQ_ENABLE, value);
          end
          2: check_across_reset(1'b0, ADDR_TOT_MAX, 32'h0, cut, 1'b0);
          3: check_across_reset(1'b1, 12'h0FC, 32'hFFFF_FFFF, cut, 1'b1);
        endcase
        check_all_rw();
      end
    end
    wait_frame_out(0);
    check_equal("frames after the last reset", score_hits(0), 0);
  endtask

  task automatic test_stream_basic();
    longint offset;
    longint end_cycle;
    logic [63:0] header;
    logic [63:0] words[$];
    int from_frame;

    // Cycle numbers of the sink against the count
    @(negedge env.clk);
    offset = env.count - longint'(env.sink.cycle);

    // Ready all the time, then at random, then a stall over three frames
    wait_count(frame_start(3) + 200);
    env.sink.ready_percent = 30;
    wait_count(frame_start(6) + 200);
    env.sink.ready_percent = 100;
    env.sink.stall(3 * FRAME_CYCLES + 500);
    wait_count(frame_start(10) + 1000);
    env.sink.ready_percent = 70;
    wait_count(frame_start(12) + 200);
    env.stream.poll();

    check_equal("frames received", env.stream.frames.size() >= 12, 1);
    foreach (env.stream.frames[f]) begin
      tw_frame frame = env.stream.frames[f];
      check_equal("frame number", frame.number, f);
      check_equal("frame type", frame.is_event, 0);
      check_equal("hit count", frame.hit_count, 0);
      check_equal("lost count", frame.lost_count, 0);
      check_equal("LOST_SAT", frame.lost_sat, 0);
      header = {2'b01, 1'b0, 1'b0, 20'h0, 40'(frame.number)};
      words  = '{header};
      check_equal("trailer CRC", frame.crc, crc32_words(words));
      if (frame.number < 3) begin
        end_cycle = longint'(frame.trailer_cycle) + offset - 1 - frame_start(frame.number + 1);
        checks++;
        if (end_cycle >= TRAILER_LATENCY) begin
          fail($sformatf(
               "trailer of frame %0d left %0d cycles after its end", frame.number, end_cycle));
        end
      end
    end
  endtask

  // TIME-WALK REGISTERS
  localparam int WALK_CLEAR_CYCLES = NUM_CHANNELS * 32;
  localparam logic [31:0] WALK_CTRL_RESET = 32'h0C00_0000;  // base 0, shift 12
  localparam logic [31:0] WALK_DATA_MASK = 32'h1FFF_0FFF;

  function automatic logic [31:0] walk_addr_word(int bank, int channel, int segment);
    return (32'(bank) << 16) | (32'(channel) << 5) | 32'(segment);
  endfunction

  function automatic logic [31:0] walk_ctrl_expected(logic [31:0] value);
    int shift = int'(value[28:24]);
    if (shift < 8) shift = 8;
    if (shift > 20) shift = 20;
    return (32'(shift) << 24) | (value & 32'h001F_FFFF);
  endfunction

  task automatic test_walk_regs();
    logic [31:0] data;
    logic [31:0] table_words[NUM_CHANNELS * 32];
    logic [31:0] value;
    longint boundary;
    longint freed;

    // Clearing pass: both banks busy, every table access and WALK_CTRL write refused
    check_equal("clearing pass still running", env.count < WALK_CLEAR_CYCLES - 40, 1);
    check_reg(ADDR_WALK_STAT, 32'h7);
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, 2, 3));
    reg_write(ADDR_WALK_DATA, 32'h0001_0001, 1'b1);
    reg_read(ADDR_WALK_DATA, data, 1'b1);
    reg_write(ADDR_WALK_CTRL0, 32'h0800_0010, 1'b1);
    reg_write(ADDR_WALK_CTRL1, 32'h0800_0010, 1'b1);
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 2, 3));
    check_reg(ADDR_WALK_CTRL0, WALK_CTRL_RESET);
    check_reg(ADDR_WALK_CTRL1, WALK_CTRL_RESET);
    check_reg(ADDR_WALK_STAT, 32'h7);
    wait_count(WALK_CLEAR_CYCLES + 2);

    // After the pass bank 0 is in force and bank 1 is free
    check_reg(ADDR_WALK_STAT, 32'h1);
    reg_write(ADDR_WALK_STAT, 32'hFFFF_FFFF, 1'b1);
    reg_write(ADDR_WALK_CTRL0, 32'h0900_0100, 1'b1);
    check_reg(ADDR_WALK_CTRL0, WALK_CTRL_RESET);
    reg_write(ADDR_WALK_ADDR, walk_addr_word(0, 5, 7));
    reg_write(ADDR_WALK_DATA, 32'h0003_0004, 1'b1);
    reg_read(ADDR_WALK_DATA, data, 1'b1);
    check_reg(ADDR_WALK_ADDR, walk_addr_word(0, 5, 7));

    // WALK_CTRL1 stores its shift clamped, with byte strobes
    for (int shift = 0; shift < 32; shift++) begin
      value = (32'(shift) << 24) | ($urandom() & 32'hE0FF_FFFF);
      reg_write(ADDR_WALK_CTRL1, value);
      check_reg(ADDR_WALK_CTRL1, walk_ctrl_expected(value));
    end
    reg_write(ADDR_WALK_CTRL1, 32'h0A12_3456);
    reg_write(ADDR_WALK_CTRL1, 32'h1FFF_FFFF, 1'b0, 4'b0001);
    check_reg(ADDR_WALK_CTRL1, 32'h0A12_34FF);
    reg_write(ADDR_WALK_CTRL1, 32'h0300_0000, 1'b0, 4'b1000);
    check_reg(ADDR_WALK_CTRL1, 32'h0812_34FF);

    // WALK_ADDR holds its fields only
    reg_write(ADDR_WALK_ADDR, 32'hFFFF_FFFF);
    check_reg(ADDR_WALK_ADDR, 32'h0001_07FF);

    // A channel outside the build has no words and the address stays
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, NUM_CHANNELS, 4));
    reg_write(ADDR_WALK_DATA, 32'h0000_0001, 1'b1);
    reg_read(ADDR_WALK_DATA, data, 1'b1);
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, NUM_CHANNELS, 4));

    // Bank 1 reads zero after the pass, then takes a full table through the
    // stepping address, which wraps at the last channel of the build
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));
    foreach (table_words[i]) begin
      reg_read(ADDR_WALK_DATA, data);
      check_equal($sformatf("bank 1 word %0d after the clearing pass", i), data, 0);
    end
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));
    foreach (table_words[i]) begin
      table_words[i] = $urandom();
      reg_write(ADDR_WALK_DATA, table_words[i], 1'b0, 4'($urandom_range(15)));
    end
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));
    foreach (table_words[i]) begin
      reg_read(ADDR_WALK_DATA, data);
      check_equal($sformatf("bank 1 word %0d", i), data, table_words[i] & WALK_DATA_MASK);
    end

    // Stepping from the last segment of a channel
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, 3, 31));
    reg_read(ADDR_WALK_DATA, data);
    check_equal("channel 3 segment 31", data, table_words[3 * 32 + 31] & WALK_DATA_MASK);
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 4, 0));
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, NUM_CHANNELS - 1, 31));
    reg_write(ADDR_WALK_DATA, 32'h0ABC_0123);
    table_words[NUM_CHANNELS * 32 - 1] = 32'h0ABC_0123;
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));

    // Switch to bank 1: both banks are busy until the header of the first
    // frame from the boundary has entered the time-walk unit
    reg_write(ADDR_MODE, 32'h0000_3000);
    reg_write(ADDR_APPLY, 32'h1);
    boundary = frame_start(env.count / FRAME_CYCLES + 1);
    check_reg(ADDR_WALK_STAT, 32'h1);
    wait_count(boundary);
    check_reg(ADDR_WALK_STAT, 32'h3);
    reg_write(ADDR_WALK_ADDR, walk_addr_word(0, 1, 1));
    reg_write(ADDR_WALK_DATA, 32'h0000_0007, 1'b1);
    freed = 0;
    for (int poll = 0; poll < 200 && freed == 0; poll++) begin
      reg_read(ADDR_WALK_STAT, data);
      if (data == 32'h2) freed = env.count;
      else check_equal("WALK_STAT while the old bank drains", data, 32'h3);
    end
    checks++;
    if (freed == 0 || freed > boundary + TRAILER_LATENCY + 64)
      fail($sformatf("bank 0 still busy at count %0d, boundary %0d", env.count, boundary));

    // Now bank 0 is free and bank 1 is busy
    reg_write(ADDR_WALK_DATA, 32'h1234_0567);
    reg_write(ADDR_WALK_ADDR, walk_addr_word(0, 1, 1));
    check_reg(ADDR_WALK_DATA, 32'h1234_0567 & WALK_DATA_MASK);
    reg_write(ADDR_WALK_CTRL0, 32'h1F00_0003);
    check_reg(ADDR_WALK_CTRL0, 32'h1400_0003);
    reg_write(ADDR_WALK_CTRL1, 32'h0900_0000, 1'b1);
    check_reg(ADDR_WALK_CTRL1, 32'h0812_34FF);
    reg_write(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));
    reg_read(ADDR_WALK_DATA, data, 1'b1);
    reg_write(ADDR_WALK_DATA, 32'h0000_0001, 1'b1);
    check_reg(ADDR_WALK_ADDR, walk_addr_word(1, 0, 0));
    check_reg(ADDR_MODE, 32'h0000_3000);
  endtask

  // MAIN
  initial begin
    wait (active);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    build_rw_addrs();
    env.max_cycles = 200_000;
    env.drive_line = 1'b0;
    env.build();
    env.sink.active = 1'b0;
    begin
      logic [63:0] words[$];
      // "12345678" as one word, bytes LSB first
      words = '{64'h3837_3635_3433_3231};
      if (crc32_words(words) != 32'h9AE0_DAAF) $fatal(1, "testbench CRC self-test failed");
    end
    model_reset();

    // Power-up reset, with a read held on the bus that must not complete
    env.rst_n = 1'b0;
    raw_setup(ADDR_ID, 1'b0, 32'h0, 3'b000);
    repeat (2) @(negedge env.clk);
    env.apb.penable = 1'b1;
    repeat (6) @(negedge env.clk);
    raw_idle();
    end_reset();
    @(negedge env.clk);

    case (test_name)
      "reset_values": test_reset_values();
      "access": test_access();
      "clamp": test_clamp();
      "apply": test_apply();
      "frame_number": test_frame_number();
      "counters": test_counters();
      "reset": test_reset();
      "reset_edge_write": test_reset_edge_write();
      "reset_cut_write": test_reset_cut_write();
      "stream_basic": test_stream_basic();
      "walk_regs": test_walk_regs();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Every frame so far must be well formed
    repeat (4) @(negedge env.clk);
    env.stream.poll();
    checks += env.stream.words_seen;
    if (env.stream.words_seen == 0) fail("no stream word seen");
    if (errors + env.errors + env.sink.errors + env.stream.errors > 0 || checks == 0) begin
      $fatal(1, "TB FAIL %s: %0d errors, %0d stream errors, %0d checks", test_name, errors,
             env.errors + env.sink.errors + env.stream.errors, checks);
    end
    $display("TB PASS %s: %0d checks, %0d frames, %0d APB accesses timed", test_name, checks,
             env.stream.frames.size(), accesses_timed);
    $finish;
  end

endmodule
