// Checks the C register header against the register package.
module tb_reg_header;

  import tw_pkg::*;
  import tw_reg_pkg::*;

  import "DPI-C" function int tw_header_count();
  import "DPI-C" function string tw_header_name(input int index);
  import "DPI-C" function longint unsigned tw_header_value(input int index);
  import "DPI-C" function int unsigned tw_header_stat_lost(input int channel);
  import "DPI-C" function int unsigned tw_header_coinc_pair(input int pair);

  localparam int WATCHDOG_CYCLES = 1000;

  logic clk = 1'b0;
  int cycles = 0;
  longint unsigned expected[string];
  bit seen[string];
  int errors = 0;
  int checked = 0;

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic longint unsigned field_mask(input int lsb, input int width);
    return ((64'(1) << width) - 1) << lsb;
  endfunction

  function automatic void expect_value(input string name, input longint unsigned value);
    expected[name] = value;
  endfunction

  // Lowest set bit of a field mask
  function automatic int mask_shift(input logic [WORD_W-1:0] mask);
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  // A word field and its shift, found by setting the field alone in the
  // package's word struct
  function automatic void expect_word_field(input string name, input logic [WORD_W-1:0] mask);
    expect_value({name, "_SHIFT"}, mask_shift(mask));
    expect_value({name, "_MASK"}, mask);
  endfunction

  function automatic void fill_expected_words();
    cluster_word_t word;
    hit_word_t hit;

    hit = '0;
    hit.tag = tag_e'('1);
    expect_word_field("TW_WORD_TAG", hit);
    expect_value("TW_TAG_CLUSTER", TAG_CLUSTER);
    expect_value("TW_TAG_HEADER", TAG_HEADER);
    expect_value("TW_TAG_HIT", TAG_HIT);
    expect_value("TW_TAG_TRAILER", TAG_TRAILER);

    word = '0;
    word.first = '1;
    expect_word_field("TW_CLUSTER_FIRST", word);
    word = '0;
    word.size_less = '1;
    expect_word_field("TW_CLUSTER_SIZE_LESS", word);
    word = '0;
    word.offset = '1;
    expect_word_field("TW_CLUSTER_OFFSET", word);
    word = '0;
    word.flags.raw = 1'b1;
    expect_value("TW_CLUSTER_RAW", word);
    word = '0;
    word.flags.enc_err = 1'b1;
    expect_value("TW_CLUSTER_ENC_ERR", word);
    word = '0;
    word.flags.tot_ovf = 1'b1;
    expect_value("TW_CLUSTER_TOT_OVF", word);
    word = '0;
    word.coarse = '1;
    expect_word_field("TW_CLUSTER_COARSE", word);
    word = '0;
    word.fine = '1;
    expect_word_field("TW_CLUSTER_FINE", word);
    word = '0;
    word.mask = '1;
    expect_word_field("TW_CLUSTER_MEMBERS", word);
    word = '0;
    word.sum = '1;
    expect_word_field("TW_CLUSTER_SUM", word);
  endfunction

  // EXPECTED VALUES
  function automatic void fill_expected();
    expect_value("TW_ADDR_W", ADDR_W);
    expect_value("TW_DATA_W", DATA_W);
    expect_value("TW_ID_VALUE", ID_VALUE);
    expect_value("TW_VERSION", VERSION);

    expect_value("TW_ADDR_ID", ADDR_ID);
    expect_value("TW_ADDR_PARAMS", ADDR_PARAMS);
    expect_value("TW_ADDR_CH_EN_LO", ADDR_CH_EN_LO);
    expect_value("TW_ADDR_CH_EN_HI", ADDR_CH_EN_HI);
    expect_value("TW_ADDR_MODE", ADDR_MODE);
    expect_value("TW_ADDR_TOT_MAX", ADDR_TOT_MAX);
    expect_value("TW_ADDR_TDL_SPAN", ADDR_TDL_SPAN);
    expect_value("TW_ADDR_APPLY", ADDR_APPLY);
    expect_value("TW_ADDR_TRIG_LAT", ADDR_TRIG_LAT);
    expect_value("TW_ADDR_TRIG_WIN", ADDR_TRIG_WIN);
    expect_value("TW_ADDR_CAL_CTRL", ADDR_CAL_CTRL);
    expect_value("TW_ADDR_CAL_TIMEOUT", ADDR_CAL_TIMEOUT);
    expect_value("TW_ADDR_PWR_CTRL", ADDR_PWR_CTRL);
    expect_value("TW_ADDR_COINC_CTRL", ADDR_COINC_CTRL);
    expect_value("TW_ADDR_WALK_CTRL0", ADDR_WALK_CTRL0);
    expect_value("TW_ADDR_WALK_CTRL1", ADDR_WALK_CTRL1);
    expect_value("TW_ADDR_FRAME_LO", ADDR_FRAME_LO);
    expect_value("TW_ADDR_FRAME_HI", ADDR_FRAME_HI);
    expect_value("TW_ADDR_CAL_STAT", ADDR_CAL_STAT);
    expect_value("TW_ADDR_GATED_LO", ADDR_GATED_LO);
    expect_value("TW_ADDR_GATED_HI", ADDR_GATED_HI);
    expect_value("TW_ADDR_ENC_ERR", ADDR_ENC_ERR);
    expect_value("TW_ADDR_TRIG_COUNT", ADDR_TRIG_COUNT);
    expect_value("TW_ADDR_TRIG_LOST", ADDR_TRIG_LOST);
    expect_value("TW_ADDR_IRQ_STATUS", ADDR_IRQ_STATUS);
    expect_value("TW_ADDR_IRQ_ENABLE", ADDR_IRQ_ENABLE);
    expect_value("TW_ADDR_COINC_COUNT", ADDR_COINC_COUNT);
    expect_value("TW_ADDR_WALK_ADDR", ADDR_WALK_ADDR);
    expect_value("TW_ADDR_WALK_DATA", ADDR_WALK_DATA);
    expect_value("TW_ADDR_WALK_STAT", ADDR_WALK_STAT);
    expect_value("TW_ADDR_CLUSTER_CTRL", ADDR_CLUSTER_CTRL);
    expect_value("TW_ADDR_CLUSTER_BREAK_LO", ADDR_CLUSTER_BREAK_LO);
    expect_value("TW_ADDR_CLUSTER_BREAK_HI", ADDR_CLUSTER_BREAK_HI);
    expect_value("TW_ADDR_CLUSTER_COUNT", ADDR_CLUSTER_COUNT);
    expect_value("TW_ADDR_CLUSTER_MISSED", ADDR_CLUSTER_MISSED);
    expect_value("TW_ADDR_STAT_LOST", ADDR_STAT_LOST);
    expect_value("TW_STAT_LOST_WORDS", NUM_CHANNELS_MAX);
    expect_value("TW_ADDR_COINC_PAIR", ADDR_COINC_PAIR);
    expect_value("TW_COINC_PAIR_WORDS", NUM_PAIRS);

    expect_value("TW_PARAMS_CHANNELS_SHIFT", PARAMS_CHANNELS_LSB);
    expect_value("TW_PARAMS_CHANNELS_MASK", field_mask(PARAMS_CHANNELS_LSB, 8));
    expect_value("TW_PARAMS_TAPS_SHIFT", PARAMS_TAPS_LSB);
    expect_value("TW_PARAMS_TAPS_MASK", field_mask(PARAMS_TAPS_LSB, 10));
    expect_value("TW_PARAMS_VERSION_SHIFT", PARAMS_VERSION_LSB);
    expect_value("TW_PARAMS_VERSION_MASK", field_mask(PARAMS_VERSION_LSB, $bits(VERSION)));

    expect_value("TW_MODE_READOUT_SHIFT", MODE_READOUT_BIT);
    expect_value("TW_MODE_READOUT_MASK", field_mask(MODE_READOUT_BIT, $bits(readout_e)));
    expect_value("TW_MODE_EDGES_SHIFT", MODE_EDGES_LSB);
    expect_value("TW_MODE_EDGES_MASK", field_mask(MODE_EDGES_LSB, $bits(edge_mode_e)));
    expect_value("TW_MODE_RES_SHIFT", MODE_RES_BIT);
    expect_value("TW_MODE_RES_MASK", field_mask(MODE_RES_BIT, $bits(res_e)));
    expect_value("TW_MODE_WALK_SHIFT", MODE_WALK_BIT);
    expect_value("TW_MODE_WALK_MASK", field_mask(MODE_WALK_BIT, 1));
    expect_value("TW_MODE_WALK_BANK_SHIFT", MODE_WALK_BANK_BIT);
    expect_value("TW_MODE_WALK_BANK_MASK", field_mask(MODE_WALK_BANK_BIT, 1));
    expect_value("TW_READOUT_TRIGGERLESS", READOUT_TRIGGERLESS);
    expect_value("TW_READOUT_TRIGGERED", READOUT_TRIGGERED);
    expect_value("TW_EDGES_LEAD", EMODE_LEAD);
    expect_value("TW_EDGES_LEAD_TRAIL", EMODE_LEAD_TRAIL);
    expect_value("TW_EDGES_TOT", EMODE_TOT);
    expect_value("TW_RES_FULL", RES_FULL);
    expect_value("TW_RES_HALF", RES_HALF);

    expect_value("TW_TOT_MAX_MASK", field_mask(0, $bits(TOT_MAX_RESET)));
    expect_value("TW_TDL_SPAN_MASK", field_mask(0, $bits(TDL_SPAN_RESET)));
    expect_value("TW_TDL_SPAN_MIN", NUM_TAPS_MAX / 2 + 1);
    expect_value("TW_TDL_SPAN_MAX", NUM_TAPS_MAX);
    expect_value("TW_TRIG_LAT_MASK", field_mask(0, $bits(TRIG_LAT_RESET)));
    expect_value("TW_TRIG_WIN_MASK", field_mask(0, $bits(TRIG_WIN_RESET)));
    expect_value("TW_CAL_TIMEOUT_MASK", field_mask(0, $bits(CAL_TIMEOUT_RESET)));
    expect_value("TW_APPLY_PENDING_SHIFT", 0);
    expect_value("TW_APPLY_PENDING_MASK", field_mask(0, 1));

    expect_value("TW_CAL_MODE_SHIFT", CAL_MODE_LSB);
    expect_value("TW_CAL_MODE_MASK", field_mask(CAL_MODE_LSB, $bits(cal_mode_e)));
    expect_value("TW_CAL_HITS_LOG2_SHIFT", CAL_HITS_LOG2_LSB);
    expect_value("TW_CAL_HITS_LOG2_MASK", field_mask(CAL_HITS_LOG2_LSB, HITS_LOG2_W));
    expect_value("TW_CAL_HITS_LOG2_MIN", HITS_LOG2_MIN);
    expect_value("TW_CAL_HITS_LOG2_MAX", HITS_LOG2_MAX);
    expect_value("TW_CAL_CONTINUOUS", CAL_CONTINUOUS);
    expect_value("TW_CAL_FROZEN", CAL_FROZEN);
    expect_value("TW_CAL_BYPASS", CAL_BYPASS);

    expect_value("TW_PWR_IDLE_GATE_SHIFT", PWR_IDLE_GATE_BIT);
    expect_value("TW_PWR_IDLE_GATE_MASK", field_mask(PWR_IDLE_GATE_BIT, 1));
    expect_value("TW_PWR_IDLE_CYCLES_SHIFT", PWR_IDLE_CYCLES_LSB);
    expect_value("TW_PWR_IDLE_CYCLES_MASK", field_mask(PWR_IDLE_CYCLES_LSB, $bits(IDLE_CYCLES_RESET)
                 ));

    expect_value("TW_CAL_STAT_CHANNEL_SHIFT", CAL_STAT_CHANNEL_LSB);
    expect_value("TW_CAL_STAT_CHANNEL_MASK", field_mask(CAL_STAT_CHANNEL_LSB, CHAN_W));
    expect_value("TW_CAL_STAT_STATE_SHIFT", CAL_STAT_STATE_LSB);
    expect_value("TW_CAL_STAT_STATE_MASK", field_mask(CAL_STAT_STATE_LSB, 2));
    expect_value("TW_CAL_STAT_ABANDON_SHIFT", CAL_STAT_ABANDON_LSB);
    expect_value("TW_CAL_STAT_ABANDON_MASK", field_mask(CAL_STAT_ABANDON_LSB, 16));

    expect_value("TW_COINC_SOURCE_SHIFT", COINC_SOURCE_LSB);
    expect_value("TW_COINC_SOURCE_MASK", field_mask(COINC_SOURCE_LSB, $bits(source_e)));
    expect_value("TW_COINC_WINDOW_SHIFT", COINC_WINDOW_LSB);
    expect_value("TW_COINC_WINDOW_MASK", field_mask(COINC_WINDOW_LSB, WINDOW_W));
    expect_value("TW_COINC_HOLDOFF_SHIFT", COINC_HOLDOFF_LSB);
    expect_value("TW_COINC_HOLDOFF_MASK", field_mask(COINC_HOLDOFF_LSB, HOLDOFF_W));
    expect_value("TW_COINC_HOLDOFF_MIN", HOLDOFF_MIN);
    expect_value("TW_SOURCE_EXTERNAL", SOURCE_EXTERNAL);
    expect_value("TW_SOURCE_COINCIDENCE", SOURCE_COINCIDENCE);
    expect_value("TW_SOURCE_EITHER", SOURCE_EITHER);
    expect_value("TW_PAIR_A_SHIFT", PAIR_A_LSB);
    expect_value("TW_PAIR_A_MASK", field_mask(PAIR_A_LSB, CHAN_W));
    expect_value("TW_PAIR_B_SHIFT", PAIR_B_LSB);
    expect_value("TW_PAIR_B_MASK", field_mask(PAIR_B_LSB, CHAN_W));
    expect_value("TW_PAIR_ENABLE_MASK", field_mask(PAIR_ENABLE_BIT, 1));

    expect_value("TW_WALK_BASE_SHIFT", WALK_BASE_LSB);
    expect_value("TW_WALK_BASE_MASK", field_mask(WALK_BASE_LSB, WALK_BASE_W));
    expect_value("TW_WALK_SHIFT_SHIFT", WALK_SHIFT_LSB);
    expect_value("TW_WALK_SHIFT_MASK", field_mask(WALK_SHIFT_LSB, WALK_SHIFT_W));
    expect_value("TW_WALK_SHIFT_MIN", WALK_SHIFT_MIN);
    expect_value("TW_WALK_SHIFT_MAX", WALK_SHIFT_MAX);
    expect_value("TW_WALK_ADDR_SEGMENT_SHIFT", WALK_ADDR_SEGMENT_LSB);
    expect_value("TW_WALK_ADDR_SEGMENT_MASK", field_mask(WALK_ADDR_SEGMENT_LSB, WALK_SEGMENT_W));
    expect_value("TW_WALK_ADDR_CHANNEL_SHIFT", WALK_ADDR_CHANNEL_LSB);
    expect_value("TW_WALK_ADDR_CHANNEL_MASK", field_mask(WALK_ADDR_CHANNEL_LSB, CHAN_W));
    expect_value("TW_WALK_ADDR_BANK_SHIFT", WALK_ADDR_BANK_BIT);
    expect_value("TW_WALK_ADDR_BANK_MASK", field_mask(WALK_ADDR_BANK_BIT, 1));
    expect_value("TW_WALK_SEGMENTS", WALK_SEGMENTS);
    expect_value("TW_WALK_OFFSET_SHIFT", WALK_DATA_OFFSET_LSB);
    expect_value("TW_WALK_OFFSET_MASK", field_mask(WALK_DATA_OFFSET_LSB, WALK_OFFSET_W));
    expect_value("TW_WALK_SLOPE_SHIFT", WALK_DATA_SLOPE_LSB);
    expect_value("TW_WALK_SLOPE_MASK", field_mask(WALK_DATA_SLOPE_LSB, WALK_SLOPE_W));
    expect_value("TW_WALK_STAT_BUSY0", field_mask(WALK_STAT_BUSY_LSB, 1));
    expect_value("TW_WALK_STAT_BUSY1", field_mask(WALK_STAT_BUSY_LSB + 1, 1));
    expect_value("TW_WALK_STAT_CLEARING", field_mask(WALK_STAT_CLEARING_BIT, 1));

    expect_value("TW_CLUSTER_ENABLE_SHIFT", CLUSTER_ENABLE_BIT);
    expect_value("TW_CLUSTER_ENABLE_MASK", field_mask(CLUSTER_ENABLE_BIT, 1));
    expect_value("TW_CLUSTER_WINDOW_SHIFT", CLUSTER_WINDOW_LSB);
    expect_value("TW_CLUSTER_WINDOW_MASK", field_mask(CLUSTER_WINDOW_LSB, CLUSTER_WINDOW_W));

    expect_value("TW_IRQ_HIT_LOST", field_mask(IRQ_HIT_LOST, 1));
    expect_value("TW_IRQ_TRIG_LOST", field_mask(IRQ_TRIG_LOST, 1));
    expect_value("TW_IRQ_ENC_ERR", field_mask(IRQ_ENC_ERR, 1));
    expect_value("TW_IRQ_TABLE_SWAP", field_mask(IRQ_TABLE_SWAP, 1));
    expect_value("TW_IRQ_MASK", field_mask(0, IRQ_W));

    expect_value("TW_CH_EN_RESET", 0);
    expect_value("TW_MODE_RESET",
                 (32'(READOUT_TRIGGERLESS) << MODE_READOUT_BIT)
                 | (32'(EMODE_LEAD) << MODE_EDGES_LSB) | (32'(RES_FULL) << MODE_RES_BIT));
    expect_value("TW_TOT_MAX_RESET", TOT_MAX_RESET);
    expect_value("TW_TDL_SPAN_RESET", TDL_SPAN_RESET);
    expect_value("TW_TRIG_LAT_RESET", TRIG_LAT_RESET);
    expect_value("TW_TRIG_WIN_RESET", TRIG_WIN_RESET);
    expect_value("TW_CAL_HITS_LOG2_RESET", HITS_LOG2_RESET);
    expect_value(
        "TW_CAL_CTRL_RESET",
        (32'(CAL_CONTINUOUS) << CAL_MODE_LSB) | (32'(HITS_LOG2_RESET) << CAL_HITS_LOG2_LSB));
    expect_value("TW_CAL_TIMEOUT_RESET", CAL_TIMEOUT_RESET);
    expect_value("TW_PWR_IDLE_CYCLES_RESET", IDLE_CYCLES_RESET);
    expect_value("TW_PWR_CTRL_RESET", 32'(IDLE_CYCLES_RESET) << PWR_IDLE_CYCLES_LSB);
    expect_value("TW_IRQ_ENABLE_RESET", 0);
    expect_value("TW_COINC_HOLDOFF_RESET", HOLDOFF_RESET);
    expect_value("TW_COINC_CTRL_RESET", 32'(HOLDOFF_RESET) << COINC_HOLDOFF_LSB);
    expect_value("TW_WALK_SHIFT_RESET", WALK_SHIFT_RESET);
    expect_value("TW_WALK_CTRL_RESET", 32'(WALK_SHIFT_RESET) << WALK_SHIFT_LSB);
    expect_value("TW_CLUSTER_CTRL_RESET", 0);
    expect_value("TW_CLUSTER_BREAK_RESET", 0);

    fill_expected_words();
  endfunction

  // COMPARISON
  initial begin
    int count;
    string name;
    longint unsigned value;

    fill_expected();
    count = tw_header_count();

    for (int index = 0; index < count; index++) begin
      name  = tw_header_name(index);
      value = tw_header_value(index);
      if (!expected.exists(name)) begin
        $error("header defines %s, which the package check does not know", name);
        errors++;
      end else if (seen.exists(name)) begin
        $error("header entry %s listed twice", name);
        errors++;
      end else begin
        seen[name] = 1'b1;
        checked++;
        if (value != expected[name]) begin
          $error("%s is 0x%0x in the header, 0x%0x in the package", name, value, expected[name]);
          errors++;
        end
      end
    end

    foreach (expected[key]) begin
      if (!seen.exists(key)) begin
        $error("header lacks %s", key);
        errors++;
      end
    end

    for (int channel = 0; channel < NUM_CHANNELS_MAX; channel++) begin
      checked++;
      if (tw_header_stat_lost(channel) != 32'(ADDR_STAT_LOST) + 32'(4 * channel)) begin
        $error("TW_STAT_LOST(%0d) is 0x%03x", channel, tw_header_stat_lost(channel));
        errors++;
      end
    end

    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      checked++;
      if (tw_header_coinc_pair(pair) != 32'(ADDR_COINC_PAIR) + 32'(4 * pair)) begin
        $error("TW_COINC_PAIR(%0d) is 0x%03x", pair, tw_header_coinc_pair(pair));
        errors++;
      end
    end

    repeat (2) @(posedge clk);
    if (errors != 0 || checked == 0) begin
      $fatal(1, "%0d of %0d header checks failed", errors, checked);
    end
    $display("%0d header values checked", checked);
    $display("TB PASS");
    $finish;
  end

endmodule
