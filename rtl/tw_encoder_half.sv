// Counts, merge offsets and transition positions of one tap parity of the line.
module tw_encoder_half #(
    parameter int NUM_TAPS   = 384,
    parameter int BLOCK_SEGS = 8,
    parameter int BUBBLE_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_TAPS/2-1:0] i_taps,  // every other tap, from tap 0 or tap 1
    // stage 1
    input logic i_count_enable,
    input logic i_cfg_change,
    output logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] o_count_load,
    output logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0][$clog2(tw_pkg::SEG_TAPS/2+1)-1:0] o_count,
    output logic [$clog2(tw_pkg::SEG_TAPS/4+1)-1:0] o_start,  // ones in the lower half of segment 0
    // stage 2
    input logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] i_left_level,
    input logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] i_single,
    input logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] i_pair,
    input logic i_load_offsets,
    // stage 3
    input logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] i_first_hot,
    input logic [NUM_TAPS/tw_pkg::SEG_TAPS-1:0] i_second_hot,
    input logic i_load_blocks,
    // stage 4
    input logic [(NUM_TAPS/tw_pkg::SEG_TAPS+BLOCK_SEGS-1)/BLOCK_SEGS-1:0] i_take_first,
    input logic [(NUM_TAPS/tw_pkg::SEG_TAPS+BLOCK_SEGS-1)/BLOCK_SEGS-1:0] i_take_second,
    input logic [(NUM_TAPS/tw_pkg::SEG_TAPS+BLOCK_SEGS-1)/BLOCK_SEGS-1:0] i_take_next,
    output logic [1:0][tw_pkg::CODE_W-2:0] o_position  // taps of this parity below each transition
);

  import tw_pkg::*;

  localparam int NUM_SEGS = NUM_TAPS / SEG_TAPS;
  localparam int LAST_SEG = NUM_SEGS - 1;
  localparam int NUM_BLOCKS = (NUM_SEGS + BLOCK_SEGS - 1) / BLOCK_SEGS;
  localparam int PARITY_TAPS = SEG_TAPS / 2;
  localparam int QUARTER_TAPS = SEG_TAPS / 4;
  localparam int PARITY_W = $clog2(PARITY_TAPS + 1);
  localparam int QUARTER_W = $clog2(QUARTER_TAPS + 1);
  localparam int OFFSET_W = $clog2(PARITY_TAPS + BUBBLE_MAX + 1);
  localparam int HALF_CODE_W = CODE_W - 1;

  function automatic logic [QUARTER_W-1:0] count_quarter(input logic [QUARTER_TAPS-1:0] taps);
    logic [QUARTER_W-1:0] count;
    count = '0;
    for (int t = 0; t < QUARTER_TAPS; t++) begin
      count = count + QUARTER_W'(taps[t]);
    end
    return count;
  endfunction

  // STAGE 1: SEGMENT COUNTS
  logic [NUM_SEGS-1:0][PARITY_W-1:0] count_nxt;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] count_r;
  logic [QUARTER_W-1:0] start_nxt;
  logic [QUARTER_W-1:0] start_r;
  logic [NUM_SEGS-1:0] count_load;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_count
    logic [QUARTER_W-1:0] low_count;
    logic [QUARTER_W-1:0] high_count;
    logic moved;

    assign low_count = count_quarter(i_taps[s*PARITY_TAPS+:QUARTER_TAPS]);
    assign high_count = count_quarter(i_taps[s*PARITY_TAPS+QUARTER_TAPS+:QUARTER_TAPS]);
    assign count_nxt[s] = PARITY_W'(low_count) + PARITY_W'(high_count);

    // A bank loads only when its count moves, so a held line clocks nothing.
    // The configuration term fills it at the first snapshot after reset,
    // after a disabled one, and after a change of resolution.
    if (s == 0) begin : g_start
      assign start_nxt = low_count;
      assign moved = (count_nxt[s] != count_r[s]) || (start_nxt != start_r);

      always_ff @(posedge i_clk) begin
        if (count_load[s]) start_r <= start_nxt;
      end
    end else begin : g_inner
      assign moved = count_nxt[s] != count_r[s];
    end

    assign count_load[s] = i_count_enable && (i_cfg_change || moved);

    always_ff @(posedge i_clk) begin
      if (count_load[s]) count_r[s] <= count_nxt[s];
    end
  end

  assign o_count_load = count_load;
  assign o_count = count_r;
  assign o_start = start_r;

  // STAGE 2: MERGE OFFSETS
  logic [NUM_SEGS-1:0][PARITY_W-1:0] newer;  // taps at the tap-0 side level
  logic [NUM_SEGS-1:0][OFFSET_W-1:0] offset_nxt;
  logic [NUM_SEGS-1:0][OFFSET_W-1:0] offset_r;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_offset
    logic [PARITY_W-1:0] spill;  // newer-level taps in the next segment

    assign newer[s] = i_left_level[s] ? count_r[s] : PARITY_W'(PARITY_TAPS) - count_r[s];

    if (s == LAST_SEG) begin : g_no_spill
      assign spill = '0;
    end else begin : g_spill
      assign spill = i_left_level[s] ? count_r[s+1] : PARITY_W'(PARITY_TAPS) - count_r[s+1];
    end

    always_comb begin
      offset_nxt[s] = '0;
      if (i_single[s]) offset_nxt[s] = OFFSET_W'(newer[s]);
      if (i_pair[s]) offset_nxt[s] = OFFSET_W'(newer[s]) + OFFSET_W'(spill);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_offsets) offset_r <= offset_nxt;
  end

  // STAGE 3: POSITIONS OF EACH BLOCK
  logic [NUM_BLOCKS-1:0][1:0][HALF_CODE_W-1:0] block_nxt;
  logic [NUM_BLOCKS-1:0][1:0][HALF_CODE_W-1:0] block_r;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
    localparam int FIRST_SEG = b * BLOCK_SEGS;
    localparam int SEGS = (NUM_SEGS - FIRST_SEG < BLOCK_SEGS) ? NUM_SEGS - FIRST_SEG : BLOCK_SEGS;

    logic [SEGS-1:0][HALF_CODE_W-1:0] candidate;

    for (genvar i = 0; i < SEGS; i++) begin : g_candidate
      assign candidate[i] = HALF_CODE_W'((FIRST_SEG + i) * PARITY_TAPS)
          + HALF_CODE_W'(offset_r[FIRST_SEG+i]);
    end

    always_comb begin
      block_nxt[b] = '0;
      for (int i = 0; i < SEGS; i++) begin
        block_nxt[b][0] |= candidate[i] & {HALF_CODE_W{i_first_hot[FIRST_SEG+i]}};
        block_nxt[b][1] |= candidate[i] & {HALF_CODE_W{i_second_hot[FIRST_SEG+i]}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_blocks) block_r <= block_nxt;
  end

  // STAGE 4: POSITIONS OF THE LINE
  always_comb begin
    o_position = '0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      o_position[0] |= block_r[b][0] & {HALF_CODE_W{i_take_first[b]}};
      o_position[1] |= (block_r[b][1] & {HALF_CODE_W{i_take_second[b]}})
          | (block_r[b][0] & {HALF_CODE_W{i_take_next[b]}});
    end
  end

  // ASSERTIONS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_counts_held :
  assert property (!i_count_enable |=> $stable(count_r) && $stable(start_r));

  a_offsets_held :
  assert property (!i_load_offsets |=> $stable(offset_r));

  a_blocks_held :
  assert property (!i_load_blocks |=> $stable(block_r));

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_assert
    a_offset_range :
    assert property (i_load_offsets |-> offset_nxt[s] <= OFFSET_W'(PARITY_TAPS + BUBBLE_MAX));

    a_pair_alone :
    assert property (i_load_offsets |-> !(i_single[s] && i_pair[s]));
  end

endmodule
