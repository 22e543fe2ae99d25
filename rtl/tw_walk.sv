// Time-walk correction of TOT hits between the frame merger and the formatter.
module tw_walk #(
    parameter  int NUM_CHANNELS = 64,
    localparam int ADDR_W       = $clog2(NUM_CHANNELS * tw_pkg::WALK_SEGMENTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_word_valid,
    input logic [tw_pkg::WORD_W-1:0] i_word,
    input logic i_word_walk,
    input logic i_word_bank,
    output logic o_word_ready,
    output logic o_word_valid,
    output logic [tw_pkg::WORD_W-1:0] o_word,
    input logic i_word_ready,
    input tw_pkg::walk_ctrl_t [tw_pkg::WALK_BANKS-1:0] i_walk_ctrl,
    input logic [tw_pkg::WALK_BANKS-1:0] i_host_en,
    input logic [tw_pkg::WALK_BANKS-1:0] i_host_we,
    input logic [tw_pkg::WALK_BANKS-1:0][ADDR_W-1:0] i_host_addr,
    input tw_pkg::walk_seg_t [tw_pkg::WALK_BANKS-1:0] i_host_wdata,
    output tw_pkg::walk_seg_t [tw_pkg::WALK_BANKS-1:0] o_host_rdata,
    output logic o_clearing
);

  import tw_pkg::*;

  localparam int WORDS = NUM_CHANNELS * WALK_SEGMENTS;
  localparam int CHAN_ADDR_W = ADDR_W - WALK_SEGMENT_W;
  localparam int SEG_W = $bits(walk_seg_t);
  localparam int SCALED_W = WIDTH_W;
  localparam int AMOUNT_W = 4;  // shift - WALK_SHIFT_MIN, 0 to 12
  localparam int LOW_W = WIDTH_W / 2;  // lower half of the base subtraction
  localparam int HIGH_W = WIDTH_W - LOW_W;
  localparam int TERM_W = WALK_SLOPE_W + WALK_RESIDUAL_W;
  localparam int HALF_W = WALK_RESIDUAL_W / 2;  // residual bits of one partial product
  localparam int PART_W = WALK_SLOPE_W + HALF_W;
  localparam int SUM_W = TERM_W + 2;
  localparam int CORR_W = SUM_W - WALK_RESIDUAL_W;
  localparam logic [WALK_RESIDUAL_W-1:0] ROUND_HALF = WALK_RESIDUAL_W'(2 ** (WALK_RESIDUAL_W - 1));

  // PIPELINE CONTROL
  // Every stage moves on the formatter's ready, valid or not, so the unit
  // stalls as a whole and its input ready is the formatter's registered ready.
  logic advance;
  logic accept;

  assign o_word_ready = i_rst_n && i_word_ready;
  assign advance = o_word_ready;
  assign accept = advance && i_word_valid;

  // STAGE 1: SEGMENT AND RESIDUAL
  // verilator lint_off UNUSEDSIGNAL
  hit_word_t in_hit;  // the fields that select the hit and its segment
  // verilator lint_on UNUSEDSIGNAL
  logic in_correct;
  logic [WALK_BANKS-1:0] bank_beyond;
  logic [WALK_BANKS-1:0][WALK_RESIDUAL_W-1:0] bank_residual;
  logic [WALK_BANKS-1:0][ADDR_W-1:0] hit_addr;
  logic in_beyond;
  logic [WALK_RESIDUAL_W-1:0] in_residual;
  logic [WALK_BANKS-1:0] hit_read;

  assign in_hit = i_word;
  assign in_correct = (in_hit.tag == TAG_HIT) && (in_hit.edge_type == EDGE_TOT) && i_word_walk
      && !in_hit.flags.raw && !in_hit.flags.tot_ovf;

  // Each bank forms its own address from its own WALK_CTRL, so the bank bit
  // only selects the enable and stays off the path into the macro.
  // Below the base d is zero, so segment 0 with a zero residual. Past the last
  // segment the residual is not used.
  // The width minus the base is a carry select: the upper half is formed for
  // both borrows from the lower half, because a single ripple subtraction
  // ahead of the shift and the macro's address missed the clock.
  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      logic below;
      logic [WIDTH_W-1:0] difference;
      logic [LOW_W:0] low;
      logic [HIGH_W:0] high_plain;
      logic [HIGH_W:0] high_borrow;
      logic [AMOUNT_W-1:0] amount;
      logic [SCALED_W-1:0] scaled;
      logic [WALK_SEGMENT_W-1:0] segment;

      low = {1'b0, in_hit.width[LOW_W-1:0]} - {1'b0, i_walk_ctrl[bank].base[LOW_W-1:0]};
      high_plain = {1'b0, in_hit.width[WIDTH_W-1:LOW_W]}
          - {1'b0, i_walk_ctrl[bank].base[WIDTH_W-1:LOW_W]};
      high_borrow = {1'b0, in_hit.width[WIDTH_W-1:LOW_W]}
          + {1'b0, ~i_walk_ctrl[bank].base[WIDTH_W-1:LOW_W]};
      if (low[LOW_W])
        {below, difference} = {!high_borrow[HIGH_W], high_borrow[HIGH_W-1:0], low[LOW_W-1:0]};
      else {below, difference} = {high_plain, low[LOW_W-1:0]};
      amount = AMOUNT_W'(i_walk_ctrl[bank].shift - WALK_SHIFT_W'(WALK_SHIFT_MIN));
      scaled = difference >> amount;
      bank_beyond[bank] = !below && (|scaled[SCALED_W-1:WALK_SEGMENT_W+WALK_RESIDUAL_W]);
      if (below) segment = '0;
      else if (bank_beyond[bank]) segment = '1;
      else segment = scaled[WALK_RESIDUAL_W+:WALK_SEGMENT_W];
      bank_residual[bank] = below ? '0 : scaled[WALK_RESIDUAL_W-1:0];
      hit_addr[bank] = {in_hit.channel[CHAN_ADDR_W-1:0], segment};
    end
  end

  assign in_beyond   = bank_beyond[i_word_bank];
  assign in_residual = bank_residual[i_word_bank];

  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      hit_read[bank] = accept && in_correct && (i_word_bank == 1'(bank));
    end
  end

  logic s1_valid_r;
  logic [WORD_W-1:0] s1_word_r;
  logic s1_correct_r;
  logic s1_bank_r;
  logic s1_beyond_r;
  logic [WALK_RESIDUAL_W-1:0] s1_residual_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else if (advance) s1_valid_r <= i_word_valid;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_word_r <= i_word;
      s1_correct_r <= in_correct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && in_correct) begin
      s1_bank_r <= i_word_bank;
      s1_beyond_r <= in_beyond;
      s1_residual_r <= in_residual;
    end
  end

  // TABLE BANKS
  logic clearing_r;
  logic [ADDR_W-1:0] clear_addr_r;
  logic clear_write;
  logic [WALK_BANKS-1:0] host_access;
  logic [WALK_BANKS-1:0] ram_en;
  logic [WALK_BANKS-1:0] ram_we;
  logic [WALK_BANKS-1:0][ADDR_W-1:0] ram_addr;
  walk_seg_t [WALK_BANKS-1:0] ram_wdata;
  walk_seg_t [WALK_BANKS-1:0] ram_rdata;

  assign clear_write = clearing_r && i_rst_n;
  assign host_access = i_rst_n ? i_host_en : '0;

  // A hit's read takes the port before the clearing pass and the host, which
  // never meet it (see the assertions).
  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      ram_en[bank] = hit_read[bank] || clear_write || host_access[bank];
      ram_we[bank] = !hit_read[bank] && (clear_write || i_host_we[bank]);
      if (hit_read[bank]) ram_addr[bank] = hit_addr[bank];
      else if (clear_write) ram_addr[bank] = clear_addr_r;
      else ram_addr[bank] = i_host_addr[bank];
      ram_wdata[bank] = clear_write ? '0 : i_host_wdata[bank];
    end
  end

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_bank
    tw_ram_1rw #(
        .DEPTH(WORDS),
        .WIDTH(SEG_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[bank]),
        .i_we   (ram_we[bank]),
        .i_addr (ram_addr[bank]),
        .i_wdata(ram_wdata[bank]),
        .o_rdata(ram_rdata[bank])
    );
  end

  assign o_host_rdata = ram_rdata;

  // CLEARING PASS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      clearing_r   <= (clear_addr_r != ADDR_W'(WORDS - 1));
      clear_addr_r <= clear_addr_r + 1'b1;
    end
  end

  assign o_clearing = clearing_r;

  // STAGE 2: TABLE WORD
  // The bank's output holds stage 1's word only in the cycle after the read.
  // A stall in that cycle moves it into the hold register, so no word waits
  // on the macro keeping its output.
  logic read_fresh_r;
  logic read_held_r;
  walk_seg_t read_hold_r;
  walk_seg_t s1_seg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_fresh_r <= 1'b0;
      read_held_r  <= 1'b0;
    end else begin
      read_fresh_r <= |hit_read;
      if (advance) read_held_r <= 1'b0;
      else if (read_fresh_r) read_held_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fresh_r && !advance) read_hold_r <= ram_rdata[s1_bank_r];
  end

  assign s1_seg = read_held_r ? read_hold_r : ram_rdata[s1_bank_r];

  logic s2_valid_r;
  logic [WORD_W-1:0] s2_word_r;
  logic s2_correct_r;
  logic s2_beyond_r;
  logic [WALK_RESIDUAL_W-1:0] s2_residual_r;
  walk_seg_t s2_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else if (advance) s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid_r) begin
      s2_word_r <= s1_word_r;
      s2_correct_r <= s1_correct_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid_r && s1_correct_r) begin
      s2_beyond_r <= s1_beyond_r;
      s2_residual_r <= s1_residual_r;
      s2_seg_r <= s1_seg;
    end
  end

  // STAGE 3: PARTIAL PRODUCTS
  // The 13 x 9 multiply takes two stages, one 13 x 4 product for each half
  // of the residual here and their sum in stage 4. Past the last segment the
  // term is m x 256, which r cannot reach as a 9-bit signed operand, so it is
  // selected rather than multiplied (m x 16 in the upper product).
  logic signed [WALK_SLOPE_W-1:0] s2_slope;
  logic signed [HALF_W:0] s2_residual_low;
  logic signed [HALF_W:0] s2_residual_high;
  logic signed [PART_W-1:0] s2_product_low;
  logic signed [PART_W-1:0] s2_product_high;
  logic [PART_W-1:0] s2_part_low;
  logic [PART_W-1:0] s2_part_high;

  assign s2_slope = s2_seg_r.slope;
  assign s2_residual_low = {1'b0, s2_residual_r[HALF_W-1:0]};
  assign s2_residual_high = {1'b0, s2_residual_r[WALK_RESIDUAL_W-1:HALF_W]};
  assign s2_product_low = s2_slope * s2_residual_low;
  assign s2_product_high = s2_slope * s2_residual_high;
  assign s2_part_low = s2_beyond_r ? '0 : s2_product_low;
  assign s2_part_high = s2_beyond_r ? {s2_seg_r.slope, {HALF_W{1'b0}}} : s2_product_high;

  logic s3_valid_r;
  logic [WORD_W-1:0] s3_word_r;
  logic s3_correct_r;
  logic signed [PART_W-1:0] s3_part_low_r;
  logic signed [PART_W-1:0] s3_part_high_r;
  logic [WALK_OFFSET_W-1:0] s3_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else if (advance) s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s2_valid_r) begin
      s3_word_r <= s2_word_r;
      s3_correct_r <= s2_correct_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s2_valid_r && s2_correct_r) begin
      s3_part_low_r <= s2_part_low;
      s3_part_high_r <= s2_part_high;
      s3_offset_r <= s2_seg_r.offset;
    end
  end

  // STAGE 4: SLOPE TIMES RESIDUAL
  logic signed [TERM_W-1:0] s3_low;
  logic signed [TERM_W-1:0] s3_high;
  logic signed [TERM_W-1:0] s3_term;

  assign s3_low  = TERM_W'(s3_part_low_r);
  assign s3_high = TERM_W'(s3_part_high_r);
  assign s3_term = s3_low + (s3_high <<< HALF_W);

  logic s4_valid_r;
  logic [WORD_W-1:0] s4_word_r;
  logic s4_correct_r;
  logic signed [TERM_W-1:0] s4_term_r;
  logic [WALK_OFFSET_W-1:0] s4_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else if (advance) s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s3_valid_r) begin
      s4_word_r <= s3_word_r;
      s4_correct_r <= s3_correct_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s3_valid_r && s3_correct_r) begin
      s4_term_r   <= s3_term;
      s4_offset_r <= s3_offset_r;
    end
  end

  // STAGE 5: OFFSET, ROUNDING AND CLAMP
  // The offset and the rounding half share one operand, o x 256 + 128, so
  // one add forms o + ((m r + 128) >> 8).
  // verilator lint_off UNUSEDSIGNAL
  hit_word_t s4_hit;  // only its coarse field is read
  logic signed [SUM_W-1:0] s4_sum;  // the fraction below one LSB is dropped
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SUM_W-1:0] s4_term;
  logic signed [SUM_W-1:0] s4_offset;
  logic [CORR_W-1:0] s4_unclamped;
  logic [FINE_W-1:0] s4_correction;

  assign s4_hit = s4_word_r;
  assign s4_offset = SUM_W'({s4_offset_r, ROUND_HALF});
  assign s4_term = SUM_W'(s4_term_r);
  assign s4_sum = s4_term + s4_offset;
  assign s4_unclamped = s4_sum[SUM_W-1:WALK_RESIDUAL_W];

  always_comb begin
    if (s4_unclamped[CORR_W-1]) s4_correction = '0;
    else if (|s4_unclamped[CORR_W-2:FINE_W]) s4_correction = '1;
    else s4_correction = s4_unclamped[FINE_W-1:0];
  end

  logic s5_valid_r;
  logic [WORD_W-1:0] s5_word_r;
  logic s5_correct_r;
  logic [FINE_W-1:0] s5_correction_r;
  logic [CYCLE_W-1:0] s5_coarse_back_r;  // coarse minus one
  logic s5_coarse_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s5_valid_r <= 1'b0;
    else if (advance) s5_valid_r <= s4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s4_valid_r) begin
      s5_word_r <= s4_word_r;
      s5_correct_r <= s4_correct_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s4_valid_r && s4_correct_r) begin
      s5_correction_r  <= s4_correction;
      s5_coarse_back_r <= s4_hit.coarse - 1'b1;
      s5_coarse_zero_r <= (s4_hit.coarse == '0);
    end
  end

  // STAGE 6: CORRECTED TIME AND FLAGS
  hit_word_t s5_hit;
  hit_word_t s5_corrected;
  logic s5_borrow;
  logic [FINE_W-1:0] s5_fine;

  assign s5_hit = s5_word_r;
  assign {s5_borrow, s5_fine} = {1'b0, s5_hit.fine} - {1'b0, s5_correction_r};

  always_comb begin
    s5_corrected = s5_hit;
    s5_corrected.fine = s5_fine;
    s5_corrected.coarse = s5_borrow ? s5_coarse_back_r : s5_hit.coarse;
    s5_corrected.walk = 1'b1;
    s5_corrected.before_start = s5_borrow && s5_coarse_zero_r;
  end

  logic s6_valid_r;
  logic [WORD_W-1:0] s6_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s6_valid_r <= 1'b0;
    else if (advance) s6_valid_r <= s5_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s5_valid_r) begin
      s6_word_r <= s5_correct_r ? s5_corrected : s5_word_r;
    end
  end

  assign o_word_valid = s6_valid_r;
  assign o_word = s6_word_r;

  // ASSERTIONS
  // Words beside the pipeline, for the pass-through check
  logic [WALK_LATENCY-1:0][WORD_W-1:0] shadow_word_r;
  logic [WALK_LATENCY-1:0] shadow_plain_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      shadow_word_r  <= {shadow_word_r[WALK_LATENCY-2:0], i_word};
      shadow_plain_r <= {shadow_plain_r[WALK_LATENCY-2:0], !in_correct};
    end
  end

  output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));

  input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !o_word_ready |=> i_word_valid && $stable(
      {i_word, i_word_walk, i_word_bank}
  ));

  ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_word_ready);

  valid_low_after_reset :
  assert property (@(posedge i_clk) $past(!i_rst_n) |-> !o_word_valid);

  // verilator lint_off UNUSEDSIGNAL
  hit_word_t out_hit;
  hit_word_t shadow_hit;
  // verilator lint_on UNUSEDSIGNAL
  logic [WALK_SHIFT_W-1:0] in_shift;

  assign out_hit = o_word;
  assign in_shift = i_walk_ctrl[i_word_bank].shift;
  assign shadow_hit = shadow_word_r[WALK_LATENCY-1];

  plain_word_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && shadow_plain_r[WALK_LATENCY-1] |-> o_word == shadow_word_r[WALK_LATENCY-1]);

  corrected_word_keeps_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !shadow_plain_r[WALK_LATENCY-1] |->
      out_hit.tag == shadow_hit.tag && out_hit.channel == shadow_hit.channel
      && out_hit.edge_type == shadow_hit.edge_type && out_hit.flags == shadow_hit.flags
      && out_hit.walk && !out_hit.zero && out_hit.width == shadow_hit.width);

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_bank_assertions
    no_hit_read_during_host_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit_read[bank] && i_host_en[bank]));

    no_access_during_clearing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clearing_r |-> !hit_read[bank] && !i_host_en[bank]);
  end

  shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && in_correct |->
      in_shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN) && in_shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX));

  channel_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && in_correct |-> int'(in_hit.channel) < NUM_CHANNELS);

  clearing_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clearing_r |=> !clearing_r || clear_addr_r == $past(
      clear_addr_r
  ) + 1'b1);

  clearing_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clearing_r && clear_addr_r == ADDR_W'(WORDS - 1) |=> !clearing_r);

  table_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && s1_valid_r && s1_correct_r |-> !$isunknown(
      s1_seg
  ));

  hold_only_for_waiting_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_held_r || read_fresh_r |-> s1_valid_r && s1_correct_r);

endmodule
