// Segmented ones-counting encoder of one delay-line snapshot.
module tw_encoder #(
    parameter int NUM_TAPS = 384  // multiple of 16, from 16 to 384
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_TAPS-1:0] i_snapshot,  // straight from the macro's output register
    input tw_pkg::fe_cfg_t i_cfg,  // configuration of this snapshot
    output tw_pkg::enc_out_t o_enc,
    output tw_pkg::fe_cfg_t o_cfg  // i_cfg delayed to line up with o_enc
);

  import tw_pkg::*;

  localparam int NUM_SEGS = NUM_TAPS / SEG_TAPS;
  localparam int LAST_SEG = NUM_SEGS - 1;
  localparam int PARITY_TAPS = SEG_TAPS / 2;  // even or odd taps of a segment
  localparam int QUARTER_TAPS = SEG_TAPS / 4;  // even or odd taps of half a segment
  localparam int PARITY_W = $clog2(PARITY_TAPS + 1);
  localparam int QUARTER_W = $clog2(QUARTER_TAPS + 1);
  localparam int SEG_W = $clog2(SEG_TAPS + 1);
  localparam int BUBBLE_MAX = 3;  // widest bubble merged across a segment boundary
  localparam int OFFSET_W = $clog2(SEG_TAPS + 2 * BUBBLE_MAX + 2);

  if (NUM_TAPS % SEG_TAPS != 0 || NUM_TAPS < SEG_TAPS || NUM_TAPS > NUM_TAPS_MAX) begin : g_bad_size
    $error(
        "tw_encoder: NUM_TAPS must be a multiple of %0d from %0d to %0d",
        SEG_TAPS,
        SEG_TAPS,
        NUM_TAPS_MAX
    );
  end

  function automatic logic [QUARTER_W-1:0] count_quarter(input logic [QUARTER_TAPS-1:0] taps);
    logic [QUARTER_W-1:0] count;
    count = '0;
    for (int t = 0; t < QUARTER_TAPS; t++) begin
      count = count + QUARTER_W'(taps[t]);
    end
    return count;
  endfunction

  // CONFIGURATION PIPELINE
  // Each stage loads only when the configuration changes, so a static
  // configuration costs no clock power and o_cfg is still i_cfg delayed.
  fe_cfg_t cfg_r1;
  fe_cfg_t cfg_r2;
  fe_cfg_t cfg_r3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r1 <= '0;
      cfg_r2 <= '0;
      cfg_r3 <= '0;
    end else begin
      if (i_cfg != cfg_r1) cfg_r1 <= i_cfg;
      if (cfg_r1 != cfg_r2) cfg_r2 <= cfg_r1;
      if (cfg_r2 != cfg_r3) cfg_r3 <= cfg_r2;
    end
  end

  // STAGE 1: SEGMENT COUNTS
  logic [NUM_SEGS-1:0][PARITY_W-1:0] even_count_nxt;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] odd_count_nxt;
  logic [QUARTER_W-1:0] start_even_nxt;  // even ones in taps 0 to 7
  logic [QUARTER_W-1:0] start_odd_nxt;  // odd ones in taps 0 to 7
  logic load_even;
  logic load_odd;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_count
    logic [PARITY_TAPS-1:0] even_taps;
    logic [PARITY_TAPS-1:0] odd_taps;
    logic [  QUARTER_W-1:0] even_low;
    logic [  QUARTER_W-1:0] even_high;
    logic [  QUARTER_W-1:0] odd_low;
    logic [  QUARTER_W-1:0] odd_high;

    for (genvar t = 0; t < PARITY_TAPS; t++) begin : g_tap
      assign even_taps[t] = i_snapshot[s*SEG_TAPS+2*t];
      assign odd_taps[t]  = i_snapshot[s*SEG_TAPS+2*t+1];
    end

    assign even_low = count_quarter(even_taps[QUARTER_TAPS-1:0]);
    assign even_high = count_quarter(even_taps[PARITY_TAPS-1:QUARTER_TAPS]);
    assign odd_low = count_quarter(odd_taps[QUARTER_TAPS-1:0]);
    assign odd_high = count_quarter(odd_taps[PARITY_TAPS-1:QUARTER_TAPS]);
    assign even_count_nxt[s] = PARITY_W'(even_low) + PARITY_W'(even_high);
    assign odd_count_nxt[s] = PARITY_W'(odd_low) + PARITY_W'(odd_high);

    if (s == 0) begin : g_start
      assign start_even_nxt = even_low;
      assign start_odd_nxt  = odd_low;
    end
  end

  logic [NUM_SEGS-1:0][PARITY_W-1:0] even_count_r;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] odd_count_r;
  logic [QUARTER_W-1:0] start_even_r;
  logic [QUARTER_W-1:0] start_odd_r;
  logic cfg_change;
  logic even_moved;
  logic odd_moved;

  // A bank loads only when its counts move or the configuration changes, so
  // a held line clocks nothing. The configuration term also fills a bank at
  // the first enabled snapshot after reset or after half resolution, before
  // the comparison can trust what the bank holds.
  assign cfg_change = i_cfg != cfg_r1;
  assign even_moved = (even_count_nxt != even_count_r) || (start_even_nxt != start_even_r);
  assign odd_moved  = (odd_count_nxt != odd_count_r) || (start_odd_nxt != start_odd_r);
  assign load_even  = i_cfg.enable && (cfg_change || even_moved);
  assign load_odd   = i_cfg.enable && (i_cfg.res == RES_FULL) && (cfg_change || odd_moved);

  always_ff @(posedge i_clk) begin
    if (load_even) begin
      even_count_r <= even_count_nxt;
      start_even_r <= start_even_nxt;
    end
  end

  // The odd half holds in half resolution, which is where that mode saves
  // its power. Nothing below reads it while cfg_r1 is in half resolution.
  always_ff @(posedge i_clk) begin
    if (load_odd) begin
      odd_count_r <= odd_count_nxt;
      start_odd_r <= start_odd_nxt;
    end
  end

  // Every configuration change of an enabled channel also loads stage 1, so
  // this flag alone tells stage 2 that its inputs moved.
  logic counts_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) counts_new_r <= 1'b0;
    else counts_new_r <= load_even || load_odd;
  end

  // STAGE 2: CLASSIFY AND MERGE
  logic half_s2;
  logic [SEG_W-1:0] full_scale;  // counted taps of a segment
  logic [NUM_SEGS-1:0][SEG_W-1:0] ones_count;
  logic [NUM_SEGS-1:0][SEG_W-1:0] zeros_count;
  logic [NUM_SEGS-1:0] is_zero;
  logic [NUM_SEGS-1:0] is_one;
  logic [NUM_SEGS-1:0] is_partial;
  logic [SEG_W-1:0] start_ones;
  logic start_level;

  assign half_s2 = cfg_r1.res == RES_HALF;
  assign full_scale = half_s2 ? SEG_W'(PARITY_TAPS) : SEG_W'(SEG_TAPS);

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_class
    assign ones_count[s] = half_s2 ? SEG_W'(even_count_r[s])
                                   : SEG_W'(even_count_r[s]) + SEG_W'(odd_count_r[s]);
    assign zeros_count[s] = full_scale - ones_count[s];
    assign is_zero[s] = (even_count_r[s] == '0) && (half_s2 || odd_count_r[s] == '0);
    assign is_one[s] = (even_count_r[s] == PARITY_W'(PARITY_TAPS))
        && (half_s2 || odd_count_r[s] == PARITY_W'(PARITY_TAPS));
    assign is_partial[s] = !is_zero[s] && !is_one[s];
  end

  // Tap 0 holds the level that fills the lower half of segment 0 more than
  // the upper half. This holds for one transition with bubbles up to three
  // taps wide and needs no neighbour, so a pulse inside segment 0 can still
  // show up as an error against segment 1.
  assign start_ones = half_s2 ? SEG_W'(start_even_r) : SEG_W'(start_even_r) + SEG_W'(start_odd_r);
  assign start_level = is_one[0] || (is_partial[0] && ({start_ones, 1'b0} > {1'b0, ones_count[0]}));

  logic [NUM_SEGS-1:0] left_known;  // tap-0 side of the segment is a clean level
  logic [NUM_SEGS-1:0] left_level;
  logic [NUM_SEGS-1:0] single_event;
  logic [NUM_SEGS-1:0] pair_event;
  logic [NUM_SEGS-1:0] boundary_event;
  logic [NUM_SEGS-1:0] resolved;
  logic [NUM_SEGS-1:0][SEG_W-1:0] newer_count;  // taps at the tap-0 side level
  logic [NUM_SEGS-1:0][SEG_W-1:0] spill_count;  // newer-level taps in the next segment
  logic [NUM_SEGS-1:0][SEG_W:0] offset_count;
  logic [NUM_SEGS-1:0] event_nxt;
  logic [NUM_SEGS-1:0] rise_nxt;
  logic [NUM_SEGS-1:0][OFFSET_W-2:0] offset_high_nxt;  // offset without its lowest bit
  logic [NUM_SEGS-1:0] offset_low_nxt;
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

    assign newer_count[s] = left_level[s] ? ones_count[s] : zeros_count[s];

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

    if (s == LAST_SEG) begin : g_no_pair
      assign spill_count[s] = '0;
      assign pair_event[s]  = 1'b0;
    end else begin : g_pair
      logic pair_right_known;
      logic pair_right_level;
      logic pair_fill_ok;
      logic [SEG_W-1:0] older_count;  // taps at the far side level

      if (s + 1 == LAST_SEG) begin : g_pair_end
        assign pair_right_known = 1'b1;
        assign pair_right_level = !left_level[s];
      end else begin : g_pair_next
        assign pair_right_known = !is_partial[s+2];
        assign pair_right_level = is_one[s+2];
      end

      assign older_count = left_level[s] ? zeros_count[s] : ones_count[s];
      assign spill_count[s] = left_level[s] ? ones_count[s+1] : zeros_count[s+1];
      assign pair_fill_ok = (older_count <= SEG_W'(BUBBLE_MAX))
          && (spill_count[s] <= SEG_W'(BUBBLE_MAX));
      assign pair_event[s] = is_partial[s] && is_partial[s+1] && left_known[s] && pair_right_known
          && (pair_right_level != left_level[s]) && pair_fill_ok;
    end

    if (s == 0) begin : g_first_resolved
      assign resolved[s] = !is_partial[s] || single_event[s] || pair_event[s];
    end else begin : g_inner_resolved
      assign resolved[s] = !is_partial[s] || single_event[s] || pair_event[s] || pair_event[s-1];
    end

    always_comb begin
      offset_count[s] = '0;
      if (single_event[s]) offset_count[s] = {1'b0, newer_count[s]};
      if (pair_event[s]) offset_count[s] = {1'b0, newer_count[s]} + {1'b0, spill_count[s]};
    end

    assign event_nxt[s] = boundary_event[s] || single_event[s] || pair_event[s];
    assign rise_nxt[s] = left_level[s];
    // A half-resolution offset is even, so its lowest bit lives in the odd
    // bank and the shared bank holds the rest.
    assign offset_high_nxt[s] = half_s2 ? (OFFSET_W - 1)'(offset_count[s])
                                        : (OFFSET_W - 1)'(offset_count[s] >> 1);
    assign offset_low_nxt[s] = offset_count[s][0];
  end

  // A segment left unresolved reports no transition. With err set, found,
  // pos and rise list the transitions resolved elsewhere, still in order
  // from tap 0, and level is still the start level.
  assign err_nxt = !(&resolved);

  logic load_events;
  logic load_events_odd;
  logic [NUM_SEGS-1:0] event_r;
  logic [NUM_SEGS-1:0] rise_r;
  logic [NUM_SEGS-1:0][OFFSET_W-2:0] offset_high_r;
  logic [NUM_SEGS-1:0] offset_low_r;
  logic level_r;
  logic err_r;

  assign load_events = counts_new_r;
  assign load_events_odd = counts_new_r && (cfg_r1.res == RES_FULL);

  always_ff @(posedge i_clk) begin
    if (load_events) begin
      event_r       <= event_nxt;
      rise_r        <= rise_nxt;
      offset_high_r <= offset_high_nxt;
      level_r       <= start_level;
      err_r         <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_events_odd) begin
      offset_low_r <= offset_low_nxt;
    end
  end

  logic events_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) events_new_r <= 1'b0;
    else events_new_r <= load_events;
  end

  // STAGE 3: FIRST TWO TRANSITIONS
  // Positions are selected without their lowest bit, which comes from the
  // odd bank alone.
  typedef struct packed {
    logic level;
    logic [1:0] found;
    logic [1:0] rise;
    logic [1:0][CODE_W-2:0] pos_high;
    logic more;
    logic err;
  } enc_shared_t;

  logic [NUM_SEGS:0] seen_one;  // at least one event below the segment
  logic [NUM_SEGS:0] seen_two;  // at least two events below the segment
  logic [NUM_SEGS-1:0] first_hot;
  logic [NUM_SEGS-1:0] second_hot;
  logic [NUM_SEGS-1:0][CODE_W-2:0] candidate_high;
  enc_shared_t enc_nxt;
  logic [1:0] position_low_nxt;

  assign seen_one[0] = 1'b0;
  assign seen_two[0] = 1'b0;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_select
    assign seen_one[s+1] = seen_one[s] || event_r[s];
    assign seen_two[s+1] = seen_two[s] || (seen_one[s] && event_r[s]);
    assign first_hot[s] = event_r[s] && !seen_one[s];
    assign second_hot[s] = event_r[s] && seen_one[s] && !seen_two[s];
    assign candidate_high[s] = (CODE_W - 1)'(s * SEG_TAPS / 2) + (CODE_W - 1)'(offset_high_r[s]);
  end

  always_comb begin
    enc_nxt = '0;
    enc_nxt.level = level_r;
    enc_nxt.found = {seen_two[NUM_SEGS], seen_one[NUM_SEGS]};
    enc_nxt.more = |(event_r & seen_two[NUM_SEGS-1:0]);
    enc_nxt.err = err_r;
    for (int s = 0; s < NUM_SEGS; s++) begin
      enc_nxt.pos_high[0] |= candidate_high[s] & {(CODE_W - 1) {first_hot[s]}};
      enc_nxt.pos_high[1] |= candidate_high[s] & {(CODE_W - 1) {second_hot[s]}};
      enc_nxt.rise[0] = enc_nxt.rise[0] | (rise_r[s] & first_hot[s]);
      enc_nxt.rise[1] = enc_nxt.rise[1] | (rise_r[s] & second_hot[s]);
    end
  end

  assign position_low_nxt[0] = |(offset_low_r & first_hot);
  assign position_low_nxt[1] = |(offset_low_r & second_hot);

  logic load_enc;
  logic load_enc_odd;
  enc_shared_t enc_r;
  logic [1:0] position_low_r;

  assign load_enc = events_new_r;
  assign load_enc_odd = events_new_r && (cfg_r2.res == RES_FULL);

  always_ff @(posedge i_clk) begin
    if (load_enc) begin
      enc_r <= enc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_enc_odd) begin
      position_low_r <= position_low_nxt;
    end
  end

  // OUTPUTS
  // The last stage holds stale data while the channel is disabled, so the
  // output is forced to zero rather than the register reset. The odd bank
  // is stale in half resolution, where every position is even.
  logic [1:0] position_low;
  enc_out_t enc;

  assign position_low = (cfg_r3.res == RES_FULL) ? position_low_r : 2'b00;

  always_comb begin
    enc = '0;
    enc.level = enc_r.level;
    enc.found = enc_r.found;
    enc.rise = enc_r.rise;
    enc.more = enc_r.more;
    enc.err = enc_r.err;
    for (int i = 0; i < 2; i++) enc.pos[i] = {enc_r.pos_high[i], position_low[i]};
  end

  assign o_enc = cfg_r3.enable ? enc : '0;
  assign o_cfg = cfg_r3;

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

  a_odd_half_held :
  assert property (i_cfg.res == RES_HALF || !i_cfg.enable |=> $stable(
      odd_count_r
  ) && $stable(
      start_odd_r
  ));

  a_odd_offsets_held :
  assert property (cfg_r1.res == RES_HALF || !cfg_r1.enable |=> $stable(offset_low_r));

  a_odd_positions_held :
  assert property (cfg_r2.res == RES_HALF || !cfg_r2.enable |=> $stable(position_low_r));

  a_half_positions_even :
  assert property (o_cfg.res == RES_HALF |-> !o_enc.pos[0][0] && !o_enc.pos[1][0]);

  a_counts_held :
  assert property (!i_cfg.enable |=> $stable(even_count_r) && $stable(start_even_r));

  a_events_held :
  assert property (!cfg_r1.enable |=> $stable(
      event_r
  ) && $stable(
      offset_high_r
  ) && $stable(
      level_r
  ));

  a_output_held :
  assert property (!cfg_r2.enable |=> $stable(enc_r));

  a_events_load_enabled :
  assert property (load_events |-> cfg_r1.enable);

  a_select_load_enabled :
  assert property (load_enc |-> cfg_r2.enable);

  // Odd taps carry no information in half resolution, so only the even taps
  // have to hold for the pipeline to stay quiet.
  logic [NUM_TAPS/2-1:0] even_taps_all;
  logic [NUM_TAPS/2-1:0] odd_taps_all;

  for (genvar t = 0; t < NUM_TAPS / 2; t++) begin : g_taps_all
    assign even_taps_all[t] = i_snapshot[2*t];
    assign odd_taps_all[t]  = i_snapshot[2*t+1];
  end

  a_held_line_quiet :
  assert property (i_rst_n ##1 ($stable(
      i_cfg
  ) && $stable(
      even_taps_all
  ) && (i_cfg.res == RES_HALF || $stable(
      odd_taps_all
  ))) [* 3] |-> !load_even && !load_odd && !load_events && !load_enc);

endmodule
