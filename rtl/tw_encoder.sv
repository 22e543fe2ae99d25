// Segmented ones-counting encoder of one delay-line snapshot, split into even and odd taps.
module tw_encoder #(
    parameter int NUM_TAPS = 384  // multiple of 16, from 16 to 384
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic [NUM_TAPS-1:0] i_snapshot,  // straight from the macro's output register
    input tw_pkg::fe_cfg_t i_cfg,  // configuration of this snapshot
    output tw_pkg::enc_out_t o_enc,
    output tw_pkg::fe_cfg_t o_cfg,  // i_cfg delayed to line up with o_enc
    output logic [tw_pkg::ENC_LATENCY-1:0] o_busy  // stage holds a transition or an error
);

  import tw_pkg::*;

  localparam int NUM_SEGS = NUM_TAPS / SEG_TAPS;
  localparam int LAST_SEG = NUM_SEGS - 1;
  localparam int HALF_TAPS = NUM_TAPS / 2;
  localparam int PARITY_TAPS = SEG_TAPS / 2;  // even or odd taps of a segment
  localparam int QUARTER_TAPS = SEG_TAPS / 4;  // even or odd taps of half a segment
  localparam int PARITY_W = $clog2(PARITY_TAPS + 1);
  localparam int QUARTER_W = $clog2(QUARTER_TAPS + 1);
  localparam int FILL_W = PARITY_W + 1;
  localparam int HALF_CODE_W = CODE_W - 1;
  localparam int BUBBLE_MAX = 3;  // widest bubble merged across a segment boundary
  localparam int HALF_COPY_SEGS = 4;  // segments served by one copy of the resolution flag
  localparam int NUM_HALF_COPIES = (NUM_SEGS + HALF_COPY_SEGS - 1) / HALF_COPY_SEGS;
  localparam int BLOCK_SEGS = 8;  // segments searched together in stage 3
  localparam int NUM_BLOCKS = (NUM_SEGS + BLOCK_SEGS - 1) / BLOCK_SEGS;

  if (NUM_TAPS % SEG_TAPS != 0 || NUM_TAPS < SEG_TAPS || NUM_TAPS > NUM_TAPS_MAX) begin : g_bad_size
    $error(
        "tw_encoder: NUM_TAPS must be a multiple of %0d from %0d to %0d",
        SEG_TAPS,
        SEG_TAPS,
        NUM_TAPS_MAX
    );
  end

  // CONFIGURATION PIPELINE
  fe_cfg_t [ENC_LATENCY-1:0] cfg_stage;
  fe_cfg_t cfg_r1;
  // verilator lint_off UNUSEDSIGNAL
  // The middle stages are read only for their enable and resolution.
  fe_cfg_t cfg_r2;
  fe_cfg_t cfg_r3;
  // verilator lint_on UNUSEDSIGNAL
  fe_cfg_t cfg_r4;
  logic cfg_change;
  logic cfg_clk;

  tw_cfg_delay #(
      .T    (fe_cfg_t),
      .DEPTH(ENC_LATENCY)
  ) u_cfg_delay (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_data     (i_cfg),
      .o_stages   (cfg_stage),
      .o_clk      (cfg_clk)
  );

  assign cfg_r1 = cfg_stage[0];
  assign cfg_r2 = cfg_stage[1];
  assign cfg_r3 = cfg_stage[2];
  assign cfg_r4 = cfg_stage[3];
  assign cfg_change = i_cfg != cfg_r1;

  // Stage 2 reads the resolution in every segment. Its copies are kept
  // apart, one for every few segments, because a single flag fanning out to
  // the whole line took a third of the period in buffers.
  (* keep *) logic [NUM_HALF_COPIES-1:0] half_copy_r;

  always_ff @(posedge cfg_clk) begin
    if (!i_rst_n) half_copy_r <= '0;
    else half_copy_r <= {NUM_HALF_COPIES{i_cfg.res == RES_HALF}};
  end

  // ODD HALF CLOCK
  // The odd taps are undefined in half resolution, so they are masked at the
  // input to keep the odd counters still, and the odd half's clock opens only
  // while some stage of it loads. The mask follows i_cfg itself rather than a
  // registered copy, so the first full-resolution snapshot after half
  // resolution is counted whole and the odd banks hold valid data from it on.
  logic odd_enable;
  logic load_offsets_odd;
  logic load_blocks_odd;
  logic odd_clock_open;
  logic odd_clk;

  assign odd_enable = i_cfg.enable && (i_cfg.res == RES_FULL);
  assign odd_clock_open = odd_enable || load_offsets_odd || load_blocks_odd;

  tw_clock_gate u_odd_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (odd_clock_open),
      .o_clk      (odd_clk)
  );

  // TAP HALVES
  logic [HALF_TAPS-1:0] even_taps;
  logic [HALF_TAPS-1:0] odd_taps;

  for (genvar t = 0; t < HALF_TAPS; t++) begin : g_tap
    assign even_taps[t] = i_snapshot[2*t];
    assign odd_taps[t]  = i_snapshot[2*t+1] & odd_enable;
  end

  logic [NUM_SEGS-1:0] even_load;
  logic [NUM_SEGS-1:0] odd_load;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] even_count;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] odd_count;
  logic [QUARTER_W-1:0] even_start;
  logic [QUARTER_W-1:0] odd_start;
  logic [NUM_SEGS-1:0] left_level;
  logic [NUM_SEGS-1:0] single_event;
  logic [NUM_SEGS-1:0] pair_event;
  logic load_offsets;
  logic [NUM_SEGS-1:0] first_hot;
  logic [NUM_SEGS-1:0] second_hot;
  logic load_blocks;
  logic [NUM_BLOCKS-1:0] take_first;  // block's first is the line's first
  logic [NUM_BLOCKS-1:0] take_second;  // block's second is the line's second
  logic [NUM_BLOCKS-1:0] take_next;  // block's first is the line's second
  logic [1:0][HALF_CODE_W-1:0] even_position;
  logic [1:0][HALF_CODE_W-1:0] odd_position;

  tw_encoder_half #(
      .NUM_TAPS  (NUM_TAPS),
      .BLOCK_SEGS(BLOCK_SEGS),
      .BUBBLE_MAX(BUBBLE_MAX)
  ) u_even (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_taps        (even_taps),
      .i_count_enable(i_cfg.enable),
      .i_cfg_change  (cfg_change),
      .o_count_load  (even_load),
      .o_count       (even_count),
      .o_start       (even_start),
      .i_left_level  (left_level),
      .i_single      (single_event),
      .i_pair        (pair_event),
      .i_load_offsets(load_offsets),
      .i_first_hot   (first_hot),
      .i_second_hot  (second_hot),
      .i_load_blocks (load_blocks),
      .i_take_first  (take_first),
      .i_take_second (take_second),
      .i_take_next   (take_next),
      .o_position    (even_position)
  );

  tw_encoder_half #(
      .NUM_TAPS  (NUM_TAPS),
      .BLOCK_SEGS(BLOCK_SEGS),
      .BUBBLE_MAX(BUBBLE_MAX)
  ) u_odd (
      .i_clk         (odd_clk),
      .i_rst_n       (i_rst_n),
      .i_taps        (odd_taps),
      .i_count_enable(odd_enable),
      .i_cfg_change  (cfg_change),
      .o_count_load  (odd_load),
      .o_count       (odd_count),
      .o_start       (odd_start),
      .i_left_level  (left_level),
      .i_single      (single_event),
      .i_pair        (pair_event),
      .i_load_offsets(load_offsets_odd),
      .i_first_hot   (first_hot),
      .i_second_hot  (second_hot),
      .i_load_blocks (load_blocks_odd),
      .i_take_first  (take_first),
      .i_take_second (take_second),
      .i_take_next   (take_next),
      .o_position    (odd_position)
  );

  // Every configuration change of an enabled channel also loads stage 1, so
  // this flag alone tells stage 2 that its inputs moved.
  logic counts_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) counts_new_r <= 1'b0;
    else counts_new_r <= |{even_load, odd_load};
  end

  // STAGE 2: CLASSIFY
  // Full resolution adds the halves' counts, which for a thermometer code
  // gives the count over the whole segment. Half resolution reads the even
  // half alone and the odd banks are stale.
  logic [NUM_SEGS-1:0] half_seg;
  logic [NUM_SEGS-1:0] is_zero;
  logic [NUM_SEGS-1:0] is_one;
  logic [NUM_SEGS-1:0] is_partial;
  // verilator lint_off UNUSEDSIGNAL
  // A line of one segment has no pair, so its fill flags are unread.
  logic [NUM_SEGS-1:0] few_ones;  // at most a bubble's worth of ones
  logic [NUM_SEGS-1:0] few_zeros;  // at most a bubble's worth of zeros
  // verilator lint_on UNUSEDSIGNAL
  logic [PARITY_W:0] first_ones;  // ones of segment 0
  logic [QUARTER_W:0] start_ones;  // ones in the lower half of segment 0
  logic start_level;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_class
    logic [FILL_W-1:0] ones_sum;

    assign half_seg[s] = half_copy_r[s/HALF_COPY_SEGS];
    assign is_zero[s] = (even_count[s] == '0) && (half_seg[s] || odd_count[s] == '0);
    assign is_one[s] = (even_count[s] == PARITY_W'(PARITY_TAPS))
        && (half_seg[s] || odd_count[s] == PARITY_W'(PARITY_TAPS));
    assign is_partial[s] = !is_zero[s] && !is_one[s];

    // The merge limits apply to the whole segment, so the fill flags are
    // taken from the sum of the halves, one for either tap-0 side level.
    assign ones_sum = half_seg[s] ? FILL_W'(even_count[s])
                                  : FILL_W'(even_count[s]) + FILL_W'(odd_count[s]);
    assign few_ones[s] = ones_sum <= FILL_W'(BUBBLE_MAX);
    assign few_zeros[s] = half_seg[s] ? (ones_sum >= FILL_W'(PARITY_TAPS - BUBBLE_MAX))
                                      : (ones_sum >= FILL_W'(SEG_TAPS - BUBBLE_MAX));
  end

  // Tap 0 holds the level that fills the lower half of segment 0 more than
  // the upper half. This holds for one transition with bubbles up to three
  // taps wide and needs no neighbour, so a pulse inside segment 0 can still
  // show up as an error against segment 1.
  assign first_ones = half_seg[0] ? (PARITY_W + 1)'(even_count[0])
                                  : (PARITY_W + 1)'(even_count[0]) + (PARITY_W + 1)'(odd_count[0]);
  assign start_ones = half_seg[0] ? (QUARTER_W + 1)'(even_start)
                                  : (QUARTER_W + 1)'(even_start) + (QUARTER_W + 1)'(odd_start);
  assign start_level = is_one[0]
      || (is_partial[0] && ({start_ones, 1'b0} > (QUARTER_W + 2)'(first_ones)));

  logic [NUM_SEGS-1:0] left_known;  // tap-0 side of the segment is a clean level
  logic [NUM_SEGS-1:0] boundary_event;
  logic [NUM_SEGS-1:0] resolved;
  logic [NUM_SEGS-1:0] event_nxt;
  logic err_nxt;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_event
    logic single_right_known;
    logic single_right_level;

    if (s == 0) begin : g_first
      assign left_known[s] = 1'b1;
      assign left_level[s] = start_level;
      assign boundary_event[s] = 1'b0;
    end else begin : g_inner
      assign left_known[s] = !is_partial[s-1];
      assign left_level[s] = is_one[s-1];
      assign boundary_event[s] = !is_partial[s] && !is_partial[s-1] && (is_one[s] != is_one[s-1]);
    end

    // Past the line end the level is taken as the other one, so the
    // transition nearest the end is always reported.
    if (s == LAST_SEG) begin : g_single_end
      assign single_right_known = 1'b1;
      assign single_right_level = !left_level[s];
    end else begin : g_single_next
      assign single_right_known = !is_partial[s+1];
      assign single_right_level = is_one[s+1];
    end

    assign single_event[s] = is_partial[s] && left_known[s] && single_right_known
        && (single_right_level != left_level[s]);

    // A pair is a bubble across the boundary to the next segment.
    if (s == LAST_SEG) begin : g_no_pair
      assign pair_event[s] = 1'b0;
    end else begin : g_pair
      logic pair_right_known;
      logic pair_right_level;
      logic pair_fill_ok;

      if (s + 1 == LAST_SEG) begin : g_pair_end
        assign pair_right_known = 1'b1;
        assign pair_right_level = !left_level[s];
      end else begin : g_pair_next
        assign pair_right_known = !is_partial[s+2];
        assign pair_right_level = is_one[s+2];
      end

      assign pair_fill_ok = left_level[s] ? (few_zeros[s] && few_ones[s+1])
                                          : (few_ones[s] && few_zeros[s+1]);
      assign pair_event[s] = is_partial[s] && is_partial[s+1] && left_known[s] && pair_right_known
          && (pair_right_level != left_level[s]) && pair_fill_ok;
    end

    if (s == 0) begin : g_first_resolved
      assign resolved[s] = !is_partial[s] || single_event[s] || pair_event[s];
    end else begin : g_inner_resolved
      assign resolved[s] = !is_partial[s] || single_event[s] || pair_event[s] || pair_event[s-1];
    end

    assign event_nxt[s] = boundary_event[s] || single_event[s] || pair_event[s];
  end

  // A segment left unresolved reports no transition. With err set, found,
  // pos and rise list the transitions resolved elsewhere, still in order
  // from tap 0, and level is still the start level.
  assign err_nxt = !(&resolved);

  logic [NUM_SEGS-1:0] event_r;
  logic [NUM_SEGS-1:0] rise_r;
  logic level_r;
  logic err_r;

  assign load_offsets = counts_new_r;
  assign load_offsets_odd = counts_new_r && (cfg_r1.res == RES_FULL);

  always_ff @(posedge i_clk) begin
    if (load_offsets) begin
      event_r <= event_nxt;
      rise_r  <= left_level;
      level_r <= start_level;
      err_r   <= err_nxt;
    end
  end

  logic events_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) events_new_r <= 1'b0;
    else events_new_r <= load_offsets;
  end

  // STAGE 3: FIRST TWO TRANSITIONS OF EACH BLOCK
  typedef struct packed {
    logic [1:0] found;
    logic more;
    logic [1:0] rise;
  } enc_block_t;

  enc_block_t [NUM_BLOCKS-1:0] block_nxt;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
    localparam int FIRST_SEG = b * BLOCK_SEGS;
    localparam int SEGS = (NUM_SEGS - FIRST_SEG < BLOCK_SEGS) ? NUM_SEGS - FIRST_SEG : BLOCK_SEGS;

    logic [SEGS:0] seen_one;  // at least one event below the segment
    logic [SEGS:0] seen_two;  // at least two events below the segment

    assign seen_one[0] = 1'b0;
    assign seen_two[0] = 1'b0;

    for (genvar i = 0; i < SEGS; i++) begin : g_select
      localparam int SEG = FIRST_SEG + i;

      assign seen_one[i+1]   = seen_one[i] || event_r[SEG];
      assign seen_two[i+1]   = seen_two[i] || (seen_one[i] && event_r[SEG]);
      assign first_hot[SEG]  = event_r[SEG] && !seen_one[i];
      assign second_hot[SEG] = event_r[SEG] && seen_one[i] && !seen_two[i];
    end

    assign block_nxt[b].found = {seen_two[SEGS], seen_one[SEGS]};
    assign block_nxt[b].more = |(event_r[FIRST_SEG+:SEGS] & seen_two[SEGS-1:0]);
    assign block_nxt[b].rise[0] = |(rise_r[FIRST_SEG+:SEGS] & first_hot[FIRST_SEG+:SEGS]);
    assign block_nxt[b].rise[1] = |(rise_r[FIRST_SEG+:SEGS] & second_hot[FIRST_SEG+:SEGS]);
  end

  enc_block_t [NUM_BLOCKS-1:0] block_r;
  logic block_level_r;
  logic block_err_r;

  assign load_blocks = events_new_r;
  assign load_blocks_odd = events_new_r && (cfg_r2.res == RES_FULL);

  always_ff @(posedge i_clk) begin
    if (load_blocks) begin
      block_r       <= block_nxt;
      block_level_r <= level_r;
      block_err_r   <= err_r;
    end
  end

  logic blocks_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) blocks_new_r <= 1'b0;
    else blocks_new_r <= load_blocks;
  end

  // STAGE 4: FIRST TWO TRANSITIONS OF THE LINE
  // The first transition comes from the lowest block that found one. The
  // second is that block's second or, failing that, the next block's first.
  logic [NUM_BLOCKS:0] block_seen_one;  // at least one transition in lower blocks
  logic [NUM_BLOCKS:0] block_seen_two;  // at least two transitions in lower blocks
  logic [NUM_BLOCKS-1:0] block_more;
  enc_out_t enc_nxt;

  assign block_seen_one[0] = 1'b0;
  assign block_seen_two[0] = 1'b0;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_merge
    assign block_seen_one[b+1] = block_seen_one[b] || block_r[b].found[0];
    assign block_seen_two[b+1] = block_seen_two[b] || block_r[b].found[1]
        || (block_seen_one[b] && block_r[b].found[0]);
    assign take_first[b] = block_r[b].found[0] && !block_seen_one[b];
    assign take_second[b] = block_r[b].found[1] && !block_seen_one[b];
    assign take_next[b] = block_r[b].found[0] && block_seen_one[b] && !block_seen_two[b];
    assign block_more[b] = block_r[b].more || (block_seen_two[b] && block_r[b].found[0])
        || (block_seen_one[b] && block_r[b].found[1]);
  end

  // A half-resolution position counts even taps only and is doubled. In
  // full resolution the odd half's taps below the transition are added.
  always_comb begin
    enc_nxt = '0;
    enc_nxt.level = block_level_r;
    enc_nxt.found = {block_seen_two[NUM_BLOCKS], block_seen_one[NUM_BLOCKS]};
    enc_nxt.more = |block_more;
    enc_nxt.err = block_err_r;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      enc_nxt.rise[0] |= block_r[b].rise[0] & take_first[b];
      enc_nxt.rise[1] |= (block_r[b].rise[1] & take_second[b]) | (block_r[b].rise[0] & take_next[b]);
    end
    for (int i = 0; i < 2; i++) begin
      if (cfg_r3.res == RES_HALF) begin
        enc_nxt.pos[i] = {even_position[i], 1'b0};
      end else begin
        enc_nxt.pos[i] = CODE_W'(even_position[i]) + CODE_W'(odd_position[i]);
      end
    end
  end

  enc_out_t enc_r;
  logic load_enc;

  assign load_enc = blocks_new_r;

  always_ff @(posedge i_clk) begin
    if (load_enc) enc_r <= enc_nxt;
  end

  // OUTPUTS
  // The last stage holds stale data while the channel is disabled, so the
  // output is forced to zero rather than the register reset.
  assign o_enc = cfg_r4.enable ? enc_r : '0;
  assign o_cfg = cfg_r4;

  assign o_busy[0] = cfg_r1.enable && ((event_nxt != '0) || err_nxt);
  assign o_busy[1] = cfg_r2.enable && ((event_r != '0) || err_r);
  assign o_busy[2] = cfg_r3.enable && (enc_nxt.found[0] || enc_nxt.err);
  assign o_busy[3] = o_enc.found[0] || o_enc.err;

  // ASSERTIONS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_disabled_quiet :
  assert property (!o_cfg.enable |-> o_enc == '0);

  a_found_in_order :
  assert property (o_enc.found[1] |-> o_enc.found[0] && (o_enc.pos[1] > o_enc.pos[0]));

  a_more_needs_two :
  assert property (o_enc.more |-> o_enc.found[1]);

  a_first_on_line :
  assert property (o_enc.found[0] |-> (o_enc.pos[0] != '0) && (o_enc.pos[0] < CODE_W'(NUM_TAPS)));

  a_second_on_line :
  assert property (o_enc.found[1] |-> o_enc.pos[1] < CODE_W'(NUM_TAPS));

  a_newest_at_start :
  assert property (o_enc.found[0] && !o_enc.err |-> o_enc.rise[0] == o_enc.level);

  a_alternating :
  assert property (o_enc.found[1] && !o_enc.err |-> o_enc.rise[1] != o_enc.rise[0]);

  a_cfg_delayed :
  assert property (i_rst_n [* ENC_LATENCY] |=> o_cfg == $past(i_cfg, ENC_LATENCY));

  a_half_copies :
  assert property (half_copy_r == {NUM_HALF_COPIES{cfg_r1.res == RES_HALF}});

  a_half_positions_even :
  assert property (o_cfg.res == RES_HALF |-> !o_enc.pos[0][0] && !o_enc.pos[1][0]);

  // The odd half is clocked only for a stage that holds a full-resolution
  // snapshot, and its taps are masked whenever its counts cannot load.
  a_odd_gate_closed :
  assert property (!(i_cfg.enable && i_cfg.res == RES_FULL) && !(cfg_r1.enable && cfg_r1.res == RES_FULL)
      && !(cfg_r2.enable && cfg_r2.res == RES_FULL) |-> !odd_clock_open);

  a_odd_taps_masked :
  assert property (!odd_enable |-> odd_taps == '0);

  a_odd_counts_held :
  assert property (!odd_clock_open |=> $stable(odd_count) && $stable(odd_start));

  a_odd_loads_full :
  assert property (odd_load != '0 |-> i_cfg.enable && i_cfg.res == RES_FULL);

  a_even_counts_held :
  assert property (!i_cfg.enable |=> $stable(even_count) && $stable(even_start));

  a_events_held :
  assert property (!cfg_r1.enable |=> $stable(event_r) && $stable(level_r));

  a_blocks_held :
  assert property (!cfg_r2.enable |=> $stable(
      block_r
  ) && $stable(
      block_level_r
  ) && $stable(
      block_err_r
  ));

  a_output_held :
  assert property (!cfg_r3.enable |=> $stable(enc_r));

  a_events_load_enabled :
  assert property (load_offsets |-> cfg_r1.enable);

  a_blocks_load_enabled :
  assert property (load_blocks |-> cfg_r2.enable);

  a_select_load_enabled :
  assert property (load_enc |-> cfg_r3.enable);

  // Odd taps carry no information in half resolution, so only the even taps
  // have to hold for the pipeline to stay quiet.
  a_held_line_quiet :
  assert property (i_rst_n ##1 ($stable(
      i_cfg
  ) && $stable(
      even_taps
  ) && (i_cfg.res == RES_HALF || $stable(
      i_snapshot
  ))) [* ENC_LATENCY] |-> even_load == '0 && odd_load == '0 && !load_offsets && !load_blocks &&
      !load_enc);

endmodule
