// Proof wrapper of the code-density engine's table writes.
module tw_formal_order (
    input logic i_clk,
    input logic i_rst_n,
    input tw_pkg::cal_mode_e i_cal_mode,
    input logic [tw_pkg::HITS_LOG2_W-1:0] i_hits_log2,
    input logic [15:0] i_cal_timeout,
    input logic [1:0] i_ch_en,
    input tw_pkg::res_e i_res,
    input logic i_snoop_valid,
    input logic [tw_pkg::CHAN_W-1:0] i_snoop_channel,
    input logic [tw_pkg::CODE_W-1:0] i_snoop_code,
    input tw_pkg::res_e i_snoop_res,
    input logic i_spare_ready
);

  import tw_pkg::*;

  localparam int NUM_TAPS = 16;
  localparam int LOW_W = 14;
  localparam int GHOST_W = HIST_W + 2;  // wide enough that no ghost sum wraps

  typedef logic [F_W-1:0] entry_t;
  typedef logic [GHOST_W-1:0] ghost_t;

  // RESET
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // DESIGN
  logic wr_en;
  logic [TABLE_ADDR_W-1:0] wr_addr;
  logic [TABLE_DATA_W-1:0] wr_data;
  logic swap;
  logic [1:0] state;

  tw_cd_engine #(
      .NUM_CHANNELS(2),
      .NUM_GROUPS  (1),
      .NUM_TAPS    (NUM_TAPS)
  ) u_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (1'b0),
      .i_cal_mode     (i_cal_mode),
      .i_hits_log2    (i_hits_log2),
      .i_cal_timeout  (i_cal_timeout),
      .i_ch_en        (i_ch_en),
      .i_res          (i_res),
      .i_snoop_valid  (i_snoop_valid),
      .i_snoop_channel(i_snoop_channel),
      .i_snoop_code   (i_snoop_code),
      .i_snoop_res    (i_snoop_res),
      .o_wr_en        (wr_en),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .o_swap         (swap),
      .o_swap_channel (),
      .i_spare_ready  (i_spare_ready),
      .o_invalidate   (),
      .o_channel      (),
      .o_state        (state),
      .o_abandon      (),
      .o_table_swap   ()
  );

  // ENGINE REGISTERS
  logic [HITS_LOG2_W-1:0] hits_log2;
  logic [3:0] shift;
  logic build_wait;
  logic reading;
  logic [3:0] read_bin;
  logic [5:1] stage_valid;
  logic [5:1][3:0] stage_bin;
  logic [HIST_W-1:0] pass2_count;
  logic [LOW_W-1:0] below_low;
  logic [HIST_W-LOW_W-1:0] below_high;
  logic below_carry;
  logic [HIST_W-LOW_W-1:0] pass3_count_high;
  logic pass3_below_bit;
  logic [LOW_W:0] pass3_sum_low;
  logic [HIST_W:0] pass3_sum;
  logic [HIST_W:0] pass4_sum;
  entry_t pass4_entry;
  entry_t pass5_entry;
  logic [2:0][F_W-1:0] lanes;
  logic word_valid;
  logic [TABLE_DATA_W-1:0] word_data;
  logic [TABLE_ADDR_W-1:0] word_addr;
  logic swap_pending;
  logic [HIST_W-1:0] histogram_data;
  logic advance;
  logic abandon;
  logic build_next;

  assign hits_log2 = u_engine.hits_log2_r;
  assign shift = u_engine.shift_r;
  assign build_wait = u_engine.build_wait_r;
  assign reading = u_engine.reading_r;
  assign read_bin = u_engine.read_bin_r;
  assign stage_valid = {
    u_engine.pass5_valid_r,
    u_engine.pass4_valid_r,
    u_engine.pass3_valid_r,
    u_engine.pass2_valid_r,
    u_engine.pass1_valid_r
  };
  assign stage_bin = {
    u_engine.pass5_bin_r,
    u_engine.pass4_bin_r,
    u_engine.pass3_bin_r,
    u_engine.pass2_bin_r,
    u_engine.pass1_bin_r
  };
  assign pass2_count = u_engine.pass2_count_r;
  assign below_low = u_engine.below_low_r;
  assign below_high = u_engine.below_high_r;
  assign below_carry = u_engine.below_carry_r;
  assign pass3_count_high = u_engine.pass3_count_high_r;
  assign pass3_below_bit = u_engine.pass3_below_bit_r;
  assign pass3_sum_low = u_engine.pass3_sum_low_r;
  assign pass4_sum = u_engine.pass4_sum_r;
  assign pass4_entry = u_engine.pass4_entry;
  assign pass5_entry = u_engine.pass5_entry_r;
  assign lanes = u_engine.lanes_r;
  assign word_valid = u_engine.word_valid_r;
  assign word_data = u_engine.word_data_r;
  assign word_addr = u_engine.word_addr_r;
  assign swap_pending = u_engine.swap_pending_r;
  assign histogram_data = u_engine.ram_rdata;
  assign advance = u_engine.advance;
  assign abandon = u_engine.abandon;
  assign build_next = (u_engine.state_nxt == CAL_BUILD);

  // Rounding term 2^(N - 12): half of it starts the running sum, and at
  // N = 12 the whole of it is the low bit of the doubled sum.
  ghost_t round_half;
  logic   round_bit;

  assign round_half = (ghost_t'(1) << shift) >> 2;
  assign round_bit = (shift == 4'd1);

  // The sum that stage 3 hands to stage 4, as the engine adds it.
  assign pass3_sum[LOW_W-1:0] = pass3_sum_low[LOW_W-1:0];
  assign pass3_sum[HIST_W:LOW_W] = {below_high, pass3_below_bit} +
      (HIST_W + 1 - LOW_W)'(pass3_count_high) + (HIST_W + 1 - LOW_W)'(pass3_sum_low[LOW_W]);

  // BUILD PASS
  // A pass runs from the cycle after the engine starts waiting for its
  // increments until the engine leaves BUILD.
  logic pass_r;

  always_ff @(posedge i_clk) begin
    pass_r <= i_rst_n && build_next && (pass_r || build_wait);
  end

  // GHOST RUNNING SUM
  // Full-width copies of what the engine adds in halves. below_r follows
  // below_low_r, and the stage 3 pair is the C_k and h_k that stage 3 holds.
  ghost_t below_r;
  ghost_t stage3_below_r;
  ghost_t stage3_count_r;
  ghost_t taken;
  ghost_t collected;
  logic [LOW_W:0] stage3_low_sum;

  always_ff @(posedge i_clk) begin
    if (build_wait) begin
      below_r <= round_half;
    end else if (advance && stage_valid[2]) begin
      below_r <= below_r + ghost_t'(pass2_count);
    end

    if (advance && stage_valid[2]) begin
      stage3_below_r <= below_r;
      stage3_count_r <= ghost_t'(pass2_count);
    end
  end

  assign stage3_low_sum = (LOW_W + 1)'(stage3_below_r[LOW_W-1:0]) +
      (LOW_W + 1)'(stage3_count_r[LOW_W-1:0]);
  assign taken = below_r + (stage_valid[2] ? ghost_t'(pass2_count) : '0);
  assign collected = ghost_t'(1) << hits_log2;

  // HISTOGRAM
  // The proof script cuts the RAM's read data free, so any histogram can be
  // read. Its counts must not add up to more than the collection.
  always_comb begin
    if (!start_r && pass_r && advance && stage_valid[1]) begin
      assume (taken + ghost_t'(histogram_data) <= collected + round_half);
    end
  end

  // WRITTEN WORDS
  logic   lanes_rise;
  logic   written_r;
  entry_t last_written_r;

  always_comb begin
    lanes_rise = 1'b1;
    for (int lane = 1; lane < TABLE_LANES; lane++) begin
      if (wr_data[lane*F_W+:F_W] < wr_data[(lane-1)*F_W+:F_W]) lanes_rise = 1'b0;
    end
  end

  // A pass is one stay in BUILD, as o_state shows it.
  always_ff @(posedge i_clk) begin
    written_r <= i_rst_n && (state == CAL_BUILD) && (written_r || wr_en);
    if (wr_en) begin
      last_written_r <= wr_data[(TABLE_LANES-1)*F_W+:F_W];
    end
  end

  // FORMED WORDS
  logic seen_r;  // an entry has reached stage 5 in this pass
  logic formed_r;  // a word has been formed in this pass
  logic [1:0] pass5_lane;
  logic word_rises;
  entry_t word_first;
  entry_t word_last;

  assign pass5_lane = stage_bin[5][1:0];
  assign word_first = word_data[F_W-1:0];
  assign word_last  = word_data[(TABLE_LANES-1)*F_W+:F_W];

  always_ff @(posedge i_clk) begin
    if (build_wait) begin
      seen_r   <= 1'b0;
      formed_r <= 1'b0;
    end else if (advance) begin
      if (stage_valid[4]) seen_r <= 1'b1;
      if (stage_valid[5] && (pass5_lane == 2'd3)) formed_r <= 1'b1;
    end
  end

  always_comb begin
    word_rises = 1'b1;
    for (int lane = 1; lane < TABLE_LANES; lane++) begin
      if (word_data[lane*F_W+:F_W] < word_data[(lane-1)*F_W+:F_W]) word_rises = 1'b0;
    end
  end

  // PROPERTIES
  a_word_rises :
  assert property (@(posedge i_clk) start_r || !wr_en || lanes_rise);

  a_pass_rises :
  assert property (@(posedge i_clk) start_r || !(wr_en && written_r) ||
      wr_data[F_W-1:0] >= last_written_r);

  // INVARIANTS
  // Configuration of the pass
  a_hits_in_range :
  assert property (@(posedge i_clk) start_r ||
      (hits_log2 >= HITS_LOG2_W'(HITS_LOG2_MIN) && hits_log2 <= HITS_LOG2_W'(HITS_LOG2_MAX)));

  a_shift_matches :
  assert property (@(posedge i_clk) start_r || (shift == 4'(hits_log2 - HITS_LOG2_W'(F_W - 1))));

  // Pipeline empty outside a pass
  a_empty_outside_pass :
  assert property (@(posedge i_clk) start_r || (state == CAL_BUILD && !build_wait) ||
      (!reading && stage_valid == '0 && !word_valid && !swap_pending));

  a_wait_in_build :
  assert property (@(posedge i_clk) start_r || !build_wait || state == CAL_BUILD);

  a_pass_in_build :
  assert property (@(posedge i_clk) start_r || !pass_r || state == CAL_BUILD);

  a_build_in_pass :
  assert property (@(posedge i_clk) start_r || state != CAL_BUILD || build_wait || pass_r);

  a_swap_after_pipeline :
  assert property (@(posedge i_clk) start_r || !swap_pending ||
      (!reading && stage_valid == '0 && !word_valid));

  a_word_ahead_of_stage5 :
  assert property (@(posedge i_clk) start_r || !word_valid ||
      (stage_valid[5] ? (stage_bin[5] == 4'({word_addr, 2'b11} + 1'b1) && word_addr < 7'd3) :
      (word_addr == 7'd3 && !reading && stage_valid == '0)));

  a_busy_only_in_pass :
  assert property (@(posedge i_clk) start_r || pass_r ||
      (!reading && stage_valid == '0 && !word_valid && !swap_pending));

  // Consecutive bins along the pipeline
  a_read_follows :
  assert property (@(posedge i_clk) start_r || !(reading && stage_valid[1]) ||
      read_bin == stage_bin[1] + 4'd1);

  a_read_first :
  assert property (@(posedge i_clk) start_r || (reading && stage_valid[1]) || read_bin == '0);

  a_nothing_seen_at_start :
  assert property (@(posedge i_clk) start_r || !(pass_r && reading && !stage_valid[1]) || !seen_r);

  for (genvar stage = 1; stage < 5; stage++) begin : g_follow
    a_stage_follows :
    assert property (@(posedge i_clk) start_r || !(stage_valid[stage] && stage_valid[stage+1]) ||
        stage_bin[stage] == stage_bin[stage+1] + 4'd1);

    a_stage_first :
    assert property (@(posedge i_clk) start_r || !(stage_valid[stage] && !stage_valid[stage+1]) ||
        (stage_bin[stage] == '0 && !(pass_r && seen_r)));
  end

  a_stage1_last :
  assert property (@(posedge i_clk) start_r || !(stage_valid[1] && !reading) ||
      stage_bin[1] == 4'(NUM_TAPS - 1));

  for (genvar stage = 2; stage <= 5; stage++) begin : g_last
    a_stage_last :
    assert property (@(posedge i_clk) start_r || !(stage_valid[stage] && !stage_valid[stage-1]) ||
        stage_bin[stage] == 4'(NUM_TAPS - 1));
  end

  for (genvar stage = 1; stage <= 5; stage++) begin : g_tail
    a_nothing_after_last :
    assert property (@(posedge i_clk) start_r ||
        !(stage_valid[stage] && stage_bin[stage] == 4'(NUM_TAPS - 1)) ||
        (!reading && (stage_valid & ((5'd1 << (stage - 1)) - 5'd1)) == '0));
  end

  a_seen_with_stage5 :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[5]) || seen_r);

  a_formed_after_seen :
  assert property (@(posedge i_clk) start_r || !(pass_r && formed_r) || seen_r);

  a_word_after_formed :
  assert property (@(posedge i_clk) start_r || !(pass_r && word_valid) || formed_r);

  a_nothing_written_while_waiting :
  assert property (@(posedge i_clk) start_r || !(build_wait && written_r));

  a_written_after_formed :
  assert property (@(posedge i_clk) start_r || !(pass_r && written_r) || formed_r);

  // Running sum halves against the ghost
  a_below_low :
  assert property (@(posedge i_clk) start_r || !pass_r || below_low == below_r[LOW_W-1:0]);

  a_below_high :
  assert property (@(posedge i_clk) start_r || !pass_r || stage_valid[3] ||
      below_high == below_r[HIST_W-1:LOW_W]);

  a_below_high_stage3 :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[3]) ||
      (below_high == stage3_below_r[HIST_W-1:LOW_W] &&
      pass3_below_bit == stage3_below_r[LOW_W-1] &&
      pass3_count_high == stage3_count_r[HIST_W-1:LOW_W] &&
      pass3_sum_low == {stage3_below_r[LOW_W-2:0], round_bit} + (LOW_W + 1)'(stage3_count_r[LOW_W-1:0]) &&
      below_carry == stage3_low_sum[LOW_W] &&
      stage3_below_r <= below_r && stage3_count_r <= below_r &&
      below_r == stage3_below_r + stage3_count_r &&
      ghost_t'(pass3_sum) == (stage3_below_r << 1) + ghost_t'(round_bit) + stage3_count_r));

  a_taken_within_collection :
  assert property (@(posedge i_clk) start_r || !pass_r ||
      (below_r >= round_half && below_r <= collected + round_half &&
      (!stage_valid[2] || ghost_t'(pass2_count) <= collected) && taken <= collected + round_half));

  // Running sum never decreases
  a_stage4_below_sum :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[4]) ||
      ghost_t'(pass4_sum) <= (below_r << 1) + ghost_t'(round_bit));

  a_stage4_below_stage3 :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[4] && stage_valid[3]) ||
      ghost_t'(pass4_sum) <= (stage3_below_r << 1) + ghost_t'(round_bit));

  a_stage4_not_below_stage5 :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[4] && seen_r) ||
      pass4_entry >= pass5_entry);

  // Lanes of the word being formed
  a_lanes_rise :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[5]) ||
      ((pass5_lane < 2'd1 || lanes[0] <= (pass5_lane == 2'd1 ? pass5_entry : lanes[1])) &&
      (pass5_lane < 2'd2 || lanes[1] <= (pass5_lane == 2'd2 ? pass5_entry : lanes[2])) &&
      (pass5_lane < 2'd3 || lanes[2] <= pass5_entry)));

  a_lanes_above_word :
  assert property (@(posedge i_clk) start_r || !(pass_r && stage_valid[5] && formed_r) ||
      (word_last <= pass5_entry && (pass5_lane == '0 || word_last <= lanes[0])));

  a_formed_word_rises :
  assert property (@(posedge i_clk) start_r || !(pass_r && formed_r) || word_rises);

  a_pending_word_above_written :
  assert property (@(posedge i_clk) start_r || !(pass_r && written_r && word_valid) ||
      word_first >= last_written_r);

  a_written_is_formed :
  assert property (@(posedge i_clk) start_r || !(pass_r && written_r && !word_valid) ||
      last_written_r == word_last);

endmodule
