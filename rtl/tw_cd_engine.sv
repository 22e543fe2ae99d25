// Code-density calibration of one channel at a time into the spare table.
module tw_cd_engine
  import tw_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_GROUPS = 8,  // NUM_CHANNELS / 8, or 1 when fewer than 8 channels
    parameter int NUM_TAPS = 384  // bins built: codes 0 .. NUM_TAPS-1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    // active configuration
    input cal_mode_e i_cal_mode,
    input logic [HITS_LOG2_W-1:0] i_hits_log2,
    input logic [15:0] i_cal_timeout,  // units of 4,096 cycles, 0 never
    input logic [NUM_CHANNELS-1:0] i_ch_en,
    input res_e i_res,
    // lookup snoop, one port per group
    input logic [NUM_GROUPS-1:0] i_snoop_valid,
    input logic [NUM_GROUPS-1:0][CHAN_W-1:0] i_snoop_channel,
    input logic [NUM_GROUPS-1:0][CODE_W-1:0] i_snoop_code,
    input res_e [NUM_GROUPS-1:0] i_snoop_res,  // resolution the code was captured at
    // table store engine port
    output logic o_wr_en,
    output logic [TABLE_ADDR_W-1:0] o_wr_addr,
    output logic [TABLE_DATA_W-1:0] o_wr_data,  // entry 4w+i in bits [12i +: 12]
    output logic o_swap,
    output logic [CHAN_W-1:0] o_swap_channel,
    input logic i_spare_ready,
    output logic o_invalidate,
    // status
    output logic [CHAN_W-1:0] o_channel,
    output logic [1:0] o_state,
    output logic o_abandon,
    output logic o_table_swap
);

  localparam int BIN_W = $clog2(NUM_TAPS);
  localparam int WORDS = NUM_TAPS / TABLE_LANES;
  localparam int LANE_W = $clog2(TABLE_LANES);
  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int LOCAL_W = $clog2(GROUP_CHANNELS);
  localparam int REMAIN_W = HITS_LOG2_MAX;  // codes still to count after the next one
  localparam int SUM_W = HIST_W + 1;  // 2 C_k + h_k reaches 2^27
  localparam int LOW_W = 14;  // the running sum and 2 C_k + h_k are added in two halves
  localparam int HIGH_W = HIST_W - LOW_W;
  localparam int SHIFT_W = 4;
  localparam int TICK_W = 12;  // one timeout unit is 4,096 cycles
  localparam int UNITS_W = 16;
  localparam int SCALE_BITS = F_W - 1;  // F is (2 C_k + h_k + 2^(N - 12)) >> (N - 11)

  // STATE
  cal_state_e state_r;
  cal_state_e state_nxt;
  logic [CHAN_W-1:0] channel_r;
  logic [CHAN_W-1:0] channel_nxt;
  logic search_from_r;  // the next search includes channel_r itself
  logic [HITS_LOG2_W-1:0] hits_log2_r;
  logic [SHIFT_W-1:0] shift_r;
  res_e res_r;
  logic start;
  logic abandon;
  logic abandon_r;
  logic invalidate_r;
  logic continuous;
  logic res_change;
  logic channel_enabled;
  logic collect_abandon;
  logic build_abandon;
  logic [HITS_LOG2_W-1:0] hits_log2_clamped;

  // NEXT CHANNEL
  logic [NUM_CHANNELS_MAX-1:0] enabled_wide;
  logic [NUM_CHANNELS_MAX-1:0] enabled_after;
  logic [CHAN_W:0] first_after;
  logic [CHAN_W:0] first_any;
  logic next_found;
  logic [CHAN_W-1:0] next_channel;

  // COLLECTION
  logic [GROUP_W-1:0] snoop_group;
  logic take;
  logic [CODE_W-1:0] take_code;
  logic [REMAIN_W-1:0] remaining_r;
  logic [TICK_W-1:0] tick_r;
  logic [UNITS_W-1:0] units_r;
  logic timed_out;

  // INCREMENT PIPELINE
  logic inc1_valid_r;
  logic [BIN_W-1:0] inc1_bin_r;
  logic inc2_valid_r;
  logic [BIN_W-1:0] inc2_bin_r;
  logic inc3_valid_r;
  logic [BIN_W-1:0] inc3_bin_r;
  logic [HIST_W-1:0] inc3_base_r;
  logic [HIST_W-1:0] inc3_sum;
  logic last_valid_r;
  logic [BIN_W-1:0] last_bin_r;
  logic [HIST_W-1:0] last_sum_r;
  logic forward_inc3;
  logic forward_last;
  logic [HIST_W-1:0] inc2_base;
  logic increments_idle;

  // CLEARING PASS
  logic [BIN_W-1:0] clear_bin_r;
  logic clear_last;

  // BUILD PASS
  logic advance;
  logic build_wait_r;
  logic reading_r;
  logic [BIN_W-1:0] read_bin_r;
  logic pass1_valid_r;
  logic [BIN_W-1:0] pass1_bin_r;
  logic pass2_valid_r;
  logic [BIN_W-1:0] pass2_bin_r;
  logic [HIST_W-1:0] pass2_count_r;
  logic [LOW_W-1:0] below_low_r;  // low half of C_k in stage 2
  logic [LOW_W-1:0] round_start;  // 2^(N - 13), 0 at N = 12
  logic round_bit;  // 2^(N - 12) at N = 12
  logic [LOW_W:0] below_low_sum;
  logic [LOW_W:0] pass2_sum_low;
  logic pass3_valid_r;
  logic [BIN_W-1:0] pass3_bin_r;
  logic [HIGH_W-1:0] below_high_r;  // high half of C_k in stage 3
  logic below_carry_r;
  logic [HIGH_W-1:0] pass3_count_high_r;
  logic pass3_below_bit_r;  // bit LOW_W - 1 of C_k, shifted into the high half of 2 C_k
  logic [LOW_W:0] pass3_sum_low_r;
  logic pass4_valid_r;
  logic [BIN_W-1:0] pass4_bin_r;
  logic [SUM_W-1:0] pass4_sum_r;
  logic [SUM_W-1:0] pass4_scaled;
  logic [F_W-1:0] pass4_entry;
  logic pass5_valid_r;
  logic [BIN_W-1:0] pass5_bin_r;
  logic [F_W-1:0] pass5_entry_r;
  logic [TABLE_LANES-2:0][F_W-1:0] lanes_r;
  logic word_valid_r;
  logic [TABLE_ADDR_W-1:0] word_addr_r;
  logic [TABLE_DATA_W-1:0] word_data_r;
  logic swap_pending_r;

  // HISTOGRAM PORTS
  logic ram_we;
  logic [BIN_W-1:0] ram_waddr;
  logic [HIST_W-1:0] ram_wdata;
  logic ram_re;
  logic [BIN_W-1:0] ram_raddr;
  logic [HIST_W-1:0] ram_rdata;

  // CONFIGURATION CHANGES
  assign continuous = (i_cal_mode == CAL_CONTINUOUS);
  assign res_change = (i_res != res_r);
  assign channel_enabled = enabled_wide[channel_r];
  assign collect_abandon = !continuous || res_change || !channel_enabled || timed_out;
  assign build_abandon = !continuous || res_change;

  // A register held at the input value through reset, so that a resolution
  // held during reset is not taken for a change.
  always_ff @(posedge i_clk) begin
    res_r <= i_res;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      invalidate_r <= 1'b0;
    end else begin
      invalidate_r <= res_change;
    end
  end

  assign o_invalidate = invalidate_r;

  // NEXT CHANNEL
  // First enabled channel after channel_r, wrapping round to channel_r
  // itself. Right after reset the search starts at channel_r (channel 0).
  function automatic logic [CHAN_W:0] first_set(input logic [NUM_CHANNELS_MAX-1:0] bits);
    logic [NUM_CHANNELS_MAX-1:0] found;
    logic [NUM_CHANNELS_MAX-1:0][CHAN_W-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < CHAN_W; level++) begin
      for (int node = 0; node < (NUM_CHANNELS_MAX >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | CHAN_W'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  always_comb begin
    enabled_wide = NUM_CHANNELS_MAX'(i_ch_en);
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      enabled_after[c] = enabled_wide[c] &&
          ((CHAN_W'(c) > channel_r) || (search_from_r && (CHAN_W'(c) == channel_r)));
    end
  end

  assign first_after = first_set(enabled_after);
  assign first_any = first_set(enabled_wide);
  assign next_found = first_any[CHAN_W];
  assign next_channel = first_after[CHAN_W] ? first_after[CHAN_W-1:0] : first_any[CHAN_W-1:0];

  // SNOOP
  if (NUM_GROUPS > 1) begin : g_snoop_group
    assign snoop_group = GROUP_W'(channel_r >> LOCAL_W);
  end else begin : g_snoop_one_group
    assign snoop_group = '0;
  end

  // A code captured before a resolution change can still wait in its FIFO
  // after the clearing pass, so only codes of the collection's resolution
  // are taken.
  assign take = (state_r == CAL_COLLECT) && i_snoop_valid[snoop_group] &&
      (i_snoop_res[snoop_group] == res_r) &&
      (i_snoop_channel[snoop_group] == channel_r);
  assign take_code = i_snoop_code[snoop_group];

  // STATE MACHINE
  assign clear_last = (clear_bin_r == BIN_W'(NUM_TAPS - 1));

  always_comb begin
    state_nxt = state_r;
    start = 1'b0;
    abandon = 1'b0;
    case (state_r)
      CAL_IDLE: begin
        start = continuous && next_found;
      end
      CAL_CLEAR: begin
        if (clear_last) begin
          start = continuous && next_found;
          state_nxt = CAL_IDLE;
        end
      end
      CAL_COLLECT: begin
        if (collect_abandon) begin
          abandon = 1'b1;
        end else if (take && (remaining_r == '0)) begin
          state_nxt = CAL_BUILD;
        end
      end
      CAL_BUILD: begin
        if (build_abandon) begin
          abandon = 1'b1;
        end else if (o_swap) begin
          start = next_found;
          state_nxt = CAL_IDLE;
        end
      end
      default: state_nxt = CAL_CLEAR;
    endcase

    channel_nxt = channel_r;
    if (start) begin
      state_nxt   = CAL_COLLECT;
      channel_nxt = next_channel;
    end
    if (abandon) begin
      state_nxt = CAL_CLEAR;
    end
  end

  // RAM contents are unknown after reset, so the engine starts with the
  // clearing pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CAL_CLEAR;
      channel_r <= '0;
      search_from_r <= 1'b1;
      abandon_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      channel_r <= channel_nxt;
      abandon_r <= abandon;
      if (start) begin
        search_from_r <= 1'b0;
      end
    end
  end

  // COLLECTION
  always_comb begin
    hits_log2_clamped = i_hits_log2;
    if (i_hits_log2 < HITS_LOG2_W'(HITS_LOG2_MIN)) begin
      hits_log2_clamped = HITS_LOG2_W'(HITS_LOG2_MIN);
    end else if (i_hits_log2 > HITS_LOG2_W'(HITS_LOG2_MAX)) begin
      hits_log2_clamped = HITS_LOG2_W'(HITS_LOG2_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_log2_r <= HITS_LOG2_W'(HITS_LOG2_MIN);
      shift_r <= SHIFT_W'(HITS_LOG2_MIN - SCALE_BITS);
      remaining_r <= '0;
    end else if (start) begin
      hits_log2_r <= hits_log2_clamped;
      shift_r <= SHIFT_W'(hits_log2_clamped - HITS_LOG2_W'(SCALE_BITS));
      remaining_r <= ~(REMAIN_W'('1) << hits_log2_clamped);
    end else if (take) begin
      remaining_r <= remaining_r - REMAIN_W'(1);
    end
  end

  // TIMEOUT
  // units_r counts whole 4,096-cycle units spent in COLLECT, so the
  // collection is abandoned in its COLLECT cycle number CAL_TIMEOUT x 4,096.
  assign timed_out = (i_cal_timeout != '0) && (units_r >= i_cal_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r  <= '0;
      units_r <= '0;
    end else if (start) begin
      tick_r  <= '0;
      units_r <= '0;
    end else if (state_r == CAL_COLLECT) begin
      tick_r <= tick_r + TICK_W'(1);
      if ((tick_r == '1) && (units_r != '1)) begin
        units_r <= units_r + UNITS_W'(1);
      end
    end
  end

  // INCREMENT PIPELINE
  // Stage 1 reads the bin, stage 2 takes the RAM data or a newer value still
  // on its way in, stage 3 writes the bin plus one. A bin written in the
  // cycle of a read returns stale or unknown data, so stage 2 takes the
  // value from stage 3 or from the write of the cycle before.
  //
  // The stages are clocked only while a code is taken or in flight, so a
  // collection that receives no code clocks none of them.
  logic increment_clk;

  tw_clock_gate u_increment_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (take || !increments_idle || last_valid_r),
      .o_clk      (increment_clk)
  );

  always_ff @(posedge increment_clk) begin
    if (!i_rst_n) begin
      inc1_valid_r <= 1'b0;
      inc2_valid_r <= 1'b0;
      inc3_valid_r <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      inc1_valid_r <= take && !abandon;
      inc2_valid_r <= inc1_valid_r && !abandon;
      inc3_valid_r <= inc2_valid_r && !abandon;
      last_valid_r <= inc3_valid_r;
    end
  end

  always_ff @(posedge increment_clk) begin
    if (take) begin
      inc1_bin_r <= BIN_W'(take_code);
    end
    if (inc1_valid_r) begin
      inc2_bin_r <= inc1_bin_r;
    end
    if (inc2_valid_r) begin
      inc3_bin_r  <= inc2_bin_r;
      inc3_base_r <= inc2_base;
    end
    if (inc3_valid_r) begin
      last_bin_r <= inc3_bin_r;
      last_sum_r <= inc3_sum;
    end
  end

  assign inc3_sum = inc3_base_r + HIST_W'(1);
  assign forward_inc3 = inc3_valid_r && (inc3_bin_r == inc2_bin_r);
  assign forward_last = last_valid_r && (last_bin_r == inc2_bin_r);

  always_comb begin
    if (forward_inc3) begin
      inc2_base = inc3_sum;
    end else if (forward_last) begin
      inc2_base = last_sum_r;
    end else begin
      inc2_base = ram_rdata;
    end
  end

  assign increments_idle = !inc1_valid_r && !inc2_valid_r && !inc3_valid_r;

  // CLEARING PASS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_bin_r <= '0;
    end else if (state_r == CAL_CLEAR) begin
      clear_bin_r <= clear_last ? '0 : clear_bin_r + BIN_W'(1);
    end
  end

  // BUILD PASS
  // The pass waits for the increments to land and for the spare, then reads
  // one bin a cycle. Every stage holds while the spare is not ready, and the
  // RAM keeps its read data because no read is issued meanwhile.
  assign advance = i_spare_ready;

  // Every register of the pass holds its idle value outside BUILD, so the
  // pass is clocked only in BUILD and in the cycle that enters it.
  logic build_clk;

  tw_clock_gate u_build_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   ((state_r == CAL_BUILD) || (state_nxt == CAL_BUILD)),
      .o_clk      (build_clk)
  );

  always_ff @(posedge build_clk) begin
    if (!i_rst_n) begin
      build_wait_r <= 1'b0;
      reading_r <= 1'b0;
      read_bin_r <= '0;
    end else if (abandon) begin
      build_wait_r <= 1'b0;
      reading_r <= 1'b0;
      read_bin_r <= '0;
    end else if ((state_r == CAL_COLLECT) && (state_nxt == CAL_BUILD)) begin
      build_wait_r <= 1'b1;
    end else if (build_wait_r) begin
      if (increments_idle && advance) begin
        build_wait_r <= 1'b0;
        reading_r <= 1'b1;
      end
    end else if (reading_r && advance) begin
      read_bin_r <= (read_bin_r == BIN_W'(NUM_TAPS - 1)) ? '0 : read_bin_r + BIN_W'(1);
      if (read_bin_r == BIN_W'(NUM_TAPS - 1)) begin
        reading_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge build_clk) begin
    if (!i_rst_n) begin
      pass1_valid_r  <= 1'b0;
      pass2_valid_r  <= 1'b0;
      pass3_valid_r  <= 1'b0;
      pass4_valid_r  <= 1'b0;
      pass5_valid_r  <= 1'b0;
      word_valid_r   <= 1'b0;
      swap_pending_r <= 1'b0;
    end else if (abandon) begin
      pass1_valid_r  <= 1'b0;
      pass2_valid_r  <= 1'b0;
      pass3_valid_r  <= 1'b0;
      pass4_valid_r  <= 1'b0;
      pass5_valid_r  <= 1'b0;
      word_valid_r   <= 1'b0;
      swap_pending_r <= 1'b0;
    end else begin
      if (advance) begin
        pass1_valid_r <= reading_r;
        pass2_valid_r <= pass1_valid_r;
        pass3_valid_r <= pass2_valid_r;
        pass4_valid_r <= pass3_valid_r;
        pass5_valid_r <= pass4_valid_r;
        word_valid_r  <= pass5_valid_r && (pass5_bin_r[LANE_W-1:0] == LANE_W'(TABLE_LANES - 1));
      end
      if (word_valid_r && advance && (word_addr_r == TABLE_ADDR_W'(WORDS - 1))) begin
        swap_pending_r <= 1'b1;
      end else if (o_swap) begin
        swap_pending_r <= 1'b0;
      end
    end
  end

  // RUNNING SUM
  // C_k and 2 C_k + h_k are added in two halves, the high half one stage
  // after the low half with the carries registered between, because a
  // 27-bit carry chain fills most of the period. Both restart while the
  // pass waits.
  //
  // The rounding term 2^(N - 12) costs no adder: the running sum starts at
  // half of it, and at N = 12 it is the bit that doubling leaves empty.
  assign round_start = LOW_W'(((LOW_W + 2)'(1) << shift_r) >> 2);
  assign round_bit = (shift_r == SHIFT_W'(1));
  assign below_low_sum = {1'b0, below_low_r} + {1'b0, pass2_count_r[LOW_W-1:0]};
  assign pass2_sum_low = {below_low_r[LOW_W-2:0], round_bit} + {1'b0, pass2_count_r[LOW_W-1:0]};

  always_ff @(posedge build_clk) begin
    if (build_wait_r) begin
      below_low_r  <= round_start;
      below_high_r <= '0;
    end else if (advance) begin
      if (pass2_valid_r) begin
        below_low_r <= below_low_sum[LOW_W-1:0];
      end
      if (pass3_valid_r) begin
        below_high_r <= below_high_r + pass3_count_high_r + HIGH_W'(below_carry_r);
      end
    end
  end

  always_ff @(posedge build_clk) begin
    if (advance) begin
      if (reading_r) begin
        pass1_bin_r <= read_bin_r;
      end
      if (pass1_valid_r) begin
        pass2_bin_r   <= pass1_bin_r;
        pass2_count_r <= ram_rdata;
      end
      if (pass2_valid_r) begin
        pass3_bin_r <= pass2_bin_r;
        below_carry_r <= below_low_sum[LOW_W];
        pass3_count_high_r <= pass2_count_r[HIST_W-1:LOW_W];
        pass3_below_bit_r <= below_low_r[LOW_W-1];
        pass3_sum_low_r <= pass2_sum_low;
      end
      if (pass3_valid_r) begin
        pass4_bin_r <= pass3_bin_r;
        pass4_sum_r[LOW_W-1:0] <= pass3_sum_low_r[LOW_W-1:0];
        pass4_sum_r[SUM_W-1:LOW_W] <= {below_high_r, pass3_below_bit_r} +
            (SUM_W - LOW_W)'(pass3_count_high_r) + (SUM_W - LOW_W)'(pass3_sum_low_r[LOW_W]);
      end
      if (pass4_valid_r) begin
        pass5_bin_r   <= pass4_bin_r;
        pass5_entry_r <= pass4_entry;
      end
      if (pass5_valid_r) begin
        if (pass5_bin_r[LANE_W-1:0] == LANE_W'(TABLE_LANES - 1)) begin
          word_addr_r <= TABLE_ADDR_W'(pass5_bin_r >> LANE_W);
          word_data_r <= {pass5_entry_r, lanes_r};
        end
        for (int lane = 0; lane < TABLE_LANES - 1; lane++) begin
          if (pass5_bin_r[LANE_W-1:0] == LANE_W'(lane)) begin
            lanes_r[lane] <= pass5_entry_r;
          end
        end
      end
    end
  end

  // Scale and clamp. The sum is at most 2^(N+1) + 2^(N-12), which scales
  // to 4,096.
  always_comb begin
    pass4_scaled = pass4_sum_r >> shift_r;
    if (pass4_scaled[SUM_W-1:F_W] != '0) begin
      pass4_entry = F_W'(F_MAX);
    end else if (pass4_scaled[F_W-1:0] < F_W'(F_MIN)) begin
      pass4_entry = F_W'(F_MIN);
    end else begin
      pass4_entry = pass4_scaled[F_W-1:0];
    end
  end

  // TABLE STORE PORT
  assign o_wr_en = word_valid_r && i_spare_ready;
  assign o_wr_addr = word_addr_r;
  assign o_wr_data = word_data_r;
  assign o_swap = (state_r == CAL_BUILD) && swap_pending_r && i_spare_ready && !build_abandon;
  assign o_swap_channel = channel_r;

  // HISTOGRAM
  // The increment, the bin cleared behind the build read and the clearing
  // pass never write in one cycle: each belongs to its own state.
  always_comb begin
    ram_we = 1'b0;
    ram_waddr = clear_bin_r;
    ram_wdata = '0;
    if (inc3_valid_r) begin
      ram_we = 1'b1;
      ram_waddr = inc3_bin_r;
      ram_wdata = inc3_sum;
    end else if (pass1_valid_r) begin
      ram_we = advance;
      ram_waddr = pass1_bin_r;
    end else if (state_r == CAL_CLEAR) begin
      ram_we = 1'b1;
    end

    ram_re = 1'b0;
    ram_raddr = read_bin_r;
    if (inc1_valid_r) begin
      ram_re = 1'b1;
      ram_raddr = inc1_bin_r;
    end else if (reading_r) begin
      ram_re = advance;
    end
  end

  // The RAM's row gates take the free clock, as in the other RAMs, so its
  // clock passes one gate level.
  tw_ram_1r1w #(
      .DEPTH(NUM_TAPS),
      .WIDTH(HIST_W)
  ) u_histogram (
      .i_clk      (i_clk),
      .i_clk_write(i_clk),
      .i_we       (ram_we),
      .i_waddr    (ram_waddr),
      .i_wdata    (ram_wdata),
      .i_re       (ram_re),
      .i_raddr    (ram_raddr),
      .o_rdata    (ram_rdata)
  );

  // STATUS
  assign o_channel = channel_r;
  assign o_state = state_r;
  assign o_abandon = abandon_r;
  assign o_table_swap = o_swap;

  // ASSERTION HELPERS
  logic [TABLE_ADDR_W:0] words_written_r;
  logic [F_W-1:0] previous_entry_r;
  logic word_monotonic;
  logic [HITS_LOG2_MAX:0] counted_r;
  logic hazard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != CAL_BUILD)) begin
      words_written_r  <= '0;
      previous_entry_r <= F_W'(F_MIN);
    end else if (o_wr_en) begin
      words_written_r  <= words_written_r + 1'b1;
      previous_entry_r <= o_wr_data[(TABLE_LANES-1)*F_W+:F_W];
    end
  end

  always_comb begin
    word_monotonic = (o_wr_data[F_W-1:0] >= previous_entry_r);
    for (int lane = 1; lane < TABLE_LANES; lane++) begin
      if (o_wr_data[lane*F_W+:F_W] < o_wr_data[(lane-1)*F_W+:F_W]) begin
        word_monotonic = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      counted_r <= '0;
    end else if (take) begin
      counted_r <= counted_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hazard_r <= 1'b0;
    end else begin
      hazard_r <= ram_re && ram_we && (ram_raddr == ram_waddr) && !abandon;
    end
  end

  // ASSERTIONS
  read_write_hazard_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hazard_r |-> inc2_valid_r && (forward_inc3
      || forward_last))
  else $error("cd engine: bin read while written and not forwarded");

  hazard_only_on_increments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_re && ram_we && (ram_raddr == ram_waddr) |-> inc1_valid_r && inc3_valid_r)
  else $error("cd engine: pass read of a bin written in the same cycle");

  build_reads_after_increments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r |-> increments_idle)
  else $error("cd engine: build pass reads while an increment is in flight");

  clear_without_increments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CAL_CLEAR) |-> increments_idle
      && !reading_r && !pass1_valid_r)
  else $error("cd engine: clearing pass meets another histogram access");

  write_only_to_ready_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> i_spare_ready &&
      (state_r == CAL_BUILD))
  else $error("cd engine: table write while the spare is not the engine's");

  words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_en |-> (o_wr_addr == TABLE_ADDR_W'(words_written_r)))
  else $error("cd engine: table word %0d written out of order", o_wr_addr);

  table_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> word_monotonic)
  else $error("cd engine: table word %0d not monotonic in raw code", o_wr_addr);

  entries_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> (o_wr_data[F_W-1:0] >= F_W'(
      F_MIN)))
  else $error("cd engine: table entry below the minimum");

  swap_after_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap |-> i_spare_ready && !o_wr_en &&
      (words_written_r == (TABLE_ADDR_W + 1)'(WORDS)))
  else $error("cd engine: swap before the last table write");

  swap_after_full_collection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swap |-> (counted_r == (HITS_LOG2_MAX + 1)'(1) << hits_log2_r))
  else $error("cd engine: swap of a table not built from 2^N codes");

  count_within_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted_r <= ((HITS_LOG2_MAX + 1)'(1) << hits_log2_r))
  else $error("cd engine: more codes counted than the collection size");

  bin_on_histogram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (int'(take_code) < NUM_TAPS))
  else $error("cd engine: code %0d beyond the histogram", take_code);

  collect_channel_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CAL_COLLECT) |-> (int'(channel_r) < NUM_CHANNELS))
  else $error("cd engine: collecting a channel the build does not have");

  build_pass_quiet_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != CAL_BUILD) |-> !build_wait_r &&
      !reading_r && (read_bin_r == '0) && !pass1_valid_r && !pass2_valid_r && !pass3_valid_r &&
      !pass4_valid_r && !pass5_valid_r && !word_valid_r && !swap_pending_r)
  else $error("cd engine: build pass state outside BUILD");

  abandon_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abandon |-> (state_r == CAL_CLEAR) &&
      (clear_bin_r == '0))
  else $error("cd engine: abandon without a clearing pass");

endmodule
