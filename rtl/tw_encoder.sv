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
  fe_cfg_t cfg_r4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r1 <= '0;
      cfg_r2 <= '0;
      cfg_r3 <= '0;
      cfg_r4 <= '0;
    end else begin
      if (i_cfg != cfg_r1) cfg_r1 <= i_cfg;
      if (cfg_r1 != cfg_r2) cfg_r2 <= cfg_r1;
      if (cfg_r2 != cfg_r3) cfg_r3 <= cfg_r2;
      if (cfg_r3 != cfg_r4) cfg_r4 <= cfg_r3;
    end
  end

  // Stage 2 reads the resolution in every segment. Its copies are kept
  // apart, one for every few segments, because a single flag fanning out to
  // the whole line took a third of the period in buffers.
  (* keep *) logic [NUM_HALF_COPIES-1:0] half_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) half_copy_r <= '0;
    else if (i_cfg != cfg_r1) half_copy_r <= {NUM_HALF_COPIES{i_cfg.res == RES_HALF}};
  end

  // STAGE 1: SEGMENT COUNTS
  logic [NUM_SEGS-1:0][PARITY_W-1:0] even_count_nxt;
  logic [NUM_SEGS-1:0][PARITY_W-1:0] odd_count_nxt;
  logic [QUARTER_W-1:0] start_even_nxt;  // even ones in taps 0 to 7
  logic [QUARTER_W-1:0] start_odd_nxt;  // odd ones in taps 0 to 7
  logic [NUM_SEGS-1:0] load_even;
  logic [NUM_SEGS-1:0] load_odd;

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

  // Each segment's bank loads only when its counts move or the
  // configuration changes, so a held line clocks nothing. The configuration
  // term also fills a bank at the first enabled snapshot after reset or
  // after half resolution, before the comparison can trust what the bank
  // holds. One enable per segment keeps the compare local, because a single
  // enable over the line did not meet the clock.
  assign cfg_change = i_cfg != cfg_r1;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_bank
    logic even_moved;
    logic odd_moved;

    if (s == 0) begin : g_start
      assign even_moved = (even_count_nxt[s] != even_count_r[s]) || (start_even_nxt != start_even_r);
      assign odd_moved  = (odd_count_nxt[s] != odd_count_r[s]) || (start_odd_nxt != start_odd_r);

      always_ff @(posedge i_clk) begin
        if (load_even[s]) start_even_r <= start_even_nxt;
      end

      always_ff @(posedge i_clk) begin
        if (load_odd[s]) start_odd_r <= start_odd_nxt;
      end
    end else begin : g_inner
      assign even_moved = even_count_nxt[s] != even_count_r[s];
      assign odd_moved  = odd_count_nxt[s] != odd_count_r[s];
    end

    assign load_even[s] = i_cfg.enable && (cfg_change || even_moved);
    assign load_odd[s] = i_cfg.enable && (i_cfg.res == RES_FULL) && (cfg_change || odd_moved);

    always_ff @(posedge i_clk) begin
      if (load_even[s]) even_count_r[s] <= even_count_nxt[s];
    end

    // The odd half holds in half resolution, which is where that mode saves
    // its power. Nothing below reads it while cfg_r1 is in half resolution.
    always_ff @(posedge i_clk) begin
      if (load_odd[s]) odd_count_r[s] <= odd_count_nxt[s];
    end
  end

  // Every configuration change of an enabled channel also loads stage 1, so
  // this flag alone tells stage 2 that its inputs moved.
  logic counts_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) counts_new_r <= 1'b0;
    else counts_new_r <= |{load_even, load_odd};
  end

  // STAGE 2: CLASSIFY AND MERGE
  logic [NUM_SEGS-1:0] half_seg;
  logic [NUM_SEGS-1:0][SEG_W-1:0] full_scale;  // counted taps of a segment
  logic [NUM_SEGS-1:0][SEG_W-1:0] ones_count;
  logic [NUM_SEGS-1:0][SEG_W-1:0] zeros_count;
  logic [NUM_SEGS-1:0] is_zero;
  logic [NUM_SEGS-1:0] is_one;
  logic [NUM_SEGS-1:0] is_partial;
  logic [SEG_W-1:0] start_ones;
  logic start_level;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_class
    assign half_seg[s] = half_copy_r[s/HALF_COPY_SEGS];
    assign full_scale[s] = half_seg[s] ? SEG_W'(PARITY_TAPS) : SEG_W'(SEG_TAPS);
    assign ones_count[s] = half_seg[s] ? SEG_W'(even_count_r[s])
                                       : SEG_W'(even_count_r[s]) + SEG_W'(odd_count_r[s]);
    assign zeros_count[s] = full_scale[s] - ones_count[s];
    assign is_zero[s] = (even_count_r[s] == '0) && (half_seg[s] || odd_count_r[s] == '0);
    assign is_one[s] = (even_count_r[s] == PARITY_W'(PARITY_TAPS))
        && (half_seg[s] || odd_count_r[s] == PARITY_W'(PARITY_TAPS));
    assign is_partial[s] = !is_zero[s] && !is_one[s];
  end

  // Tap 0 holds the level that fills the lower half of segment 0 more than
  // the upper half. This holds for one transition with bubbles up to three
  // taps wide and needs no neighbour, so a pulse inside segment 0 can still
  // show up as an error against segment 1.
  assign start_ones = half_seg[0] ? SEG_W'(start_even_r)
                                  : SEG_W'(start_even_r) + SEG_W'(start_odd_r);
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
    assign offset_high_nxt[s] = half_seg[s] ? (OFFSET_W - 1)'(offset_count[s])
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

  // STAGE 3: FIRST TWO TRANSITIONS OF EACH BLOCK
  // Positions are selected without their lowest bit, which comes from the
  // odd bank alone.
  typedef struct packed {
    logic [1:0] found;
    logic more;
    logic [1:0] rise;
    logic [1:0][CODE_W-2:0] pos_high;
  } enc_block_t;

  enc_block_t [NUM_BLOCKS-1:0] block_nxt;
  logic [NUM_BLOCKS-1:0][1:0] block_low_nxt;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
    localparam int FIRST_SEG = b * BLOCK_SEGS;
    localparam int SEGS = (NUM_SEGS - FIRST_SEG < BLOCK_SEGS) ? NUM_SEGS - FIRST_SEG : BLOCK_SEGS;

    logic [SEGS:0] seen_one;  // at least one event below the segment
    logic [SEGS:0] seen_two;  // at least two events below the segment
    logic [SEGS-1:0] first_hot;
    logic [SEGS-1:0] second_hot;
    logic [SEGS-1:0][CODE_W-2:0] candidate_high;

    assign seen_one[0] = 1'b0;
    assign seen_two[0] = 1'b0;

    for (genvar i = 0; i < SEGS; i++) begin : g_select
      localparam int SEG = FIRST_SEG + i;

      assign seen_one[i+1] = seen_one[i] || event_r[SEG];
      assign seen_two[i+1] = seen_two[i] || (seen_one[i] && event_r[SEG]);
      assign first_hot[i] = event_r[SEG] && !seen_one[i];
      assign second_hot[i] = event_r[SEG] && seen_one[i] && !seen_two[i];
      assign candidate_high[i] = (CODE_W - 1)'(SEG * SEG_TAPS / 2) + (CODE_W - 1)'(offset_high_r[SEG]);
    end

    always_comb begin
      block_nxt[b] = '0;
      block_nxt[b].found = {seen_two[SEGS], seen_one[SEGS]};
      block_nxt[b].more = |(event_r[FIRST_SEG+:SEGS] & seen_two[SEGS-1:0]);
      for (int i = 0; i < SEGS; i++) begin
        block_nxt[b].pos_high[0] |= candidate_high[i] & {(CODE_W - 1) {first_hot[i]}};
        block_nxt[b].pos_high[1] |= candidate_high[i] & {(CODE_W - 1) {second_hot[i]}};
        block_nxt[b].rise[0] |= rise_r[FIRST_SEG+i] & first_hot[i];
        block_nxt[b].rise[1] |= rise_r[FIRST_SEG+i] & second_hot[i];
      end
    end

    assign block_low_nxt[b][0] = |(offset_low_r[FIRST_SEG+:SEGS] & first_hot);
    assign block_low_nxt[b][1] = |(offset_low_r[FIRST_SEG+:SEGS] & second_hot);
  end

  logic load_blocks;
  logic load_blocks_odd;
  enc_block_t [NUM_BLOCKS-1:0] block_r;
  logic [NUM_BLOCKS-1:0][1:0] block_low_r;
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

  always_ff @(posedge i_clk) begin
    if (load_blocks_odd) begin
      block_low_r <= block_low_nxt;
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
  typedef struct packed {
    logic level;
    logic [1:0] found;
    logic [1:0] rise;
    logic [1:0][CODE_W-2:0] pos_high;
    logic more;
    logic err;
  } enc_shared_t;

  logic [NUM_BLOCKS:0] block_seen_one;  // at least one transition in lower blocks
  logic [NUM_BLOCKS:0] block_seen_two;  // at least two transitions in lower blocks
  logic [NUM_BLOCKS-1:0] take_first;  // block's first is the line's first
  logic [NUM_BLOCKS-1:0] take_second;  // block's second is the line's second
  logic [NUM_BLOCKS-1:0] take_next;  // block's first is the line's second
  logic [NUM_BLOCKS-1:0] block_more;
  enc_shared_t enc_nxt;
  logic [1:0] position_low_nxt;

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

  always_comb begin
    enc_nxt = '0;
    enc_nxt.level = block_level_r;
    enc_nxt.found = {block_seen_two[NUM_BLOCKS], block_seen_one[NUM_BLOCKS]};
    enc_nxt.more = |block_more;
    enc_nxt.err = block_err_r;
    position_low_nxt = '0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      enc_nxt.pos_high[0] |= block_r[b].pos_high[0] & {(CODE_W - 1) {take_first[b]}};
      enc_nxt.pos_high[1] |= (block_r[b].pos_high[1] & {(CODE_W - 1) {take_second[b]}})
          | (block_r[b].pos_high[0] & {(CODE_W - 1) {take_next[b]}});
      enc_nxt.rise[0] |= block_r[b].rise[0] & take_first[b];
      enc_nxt.rise[1] |= (block_r[b].rise[1] & take_second[b]) | (block_r[b].rise[0] & take_next[b]);
      position_low_nxt[0] |= block_low_r[b][0] & take_first[b];
      position_low_nxt[1] |= (block_low_r[b][1] & take_second[b]) | (block_low_r[b][0] & take_next[b]);
    end
  end

  logic load_enc;
  logic load_enc_odd;
  enc_shared_t enc_r;
  logic [1:0] position_low_r;

  assign load_enc = blocks_new_r;
  assign load_enc_odd = blocks_new_r && (cfg_r3.res == RES_FULL);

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

  assign position_low = (cfg_r4.res == RES_FULL) ? position_low_r : 2'b00;

  always_comb begin
    enc = '0;
    enc.level = enc_r.level;
    enc.found = enc_r.found;
    enc.rise = enc_r.rise;
    enc.more = enc_r.more;
    enc.err = enc_r.err;
    for (int i = 0; i < 2; i++) enc.pos[i] = {enc_r.pos_high[i], position_low[i]};
  end

  assign o_enc = cfg_r4.enable ? enc : '0;
  assign o_cfg = cfg_r4;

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

  a_odd_blocks_held :
  assert property (cfg_r2.res == RES_HALF || !cfg_r2.enable |=> $stable(block_low_r));

  a_odd_positions_held :
  assert property (cfg_r3.res == RES_HALF || !cfg_r3.enable |=> $stable(position_low_r));

  a_half_copies :
  assert property (half_copy_r == {NUM_HALF_COPIES{cfg_r1.res == RES_HALF}});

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
  assert property (load_events |-> cfg_r1.enable);

  a_blocks_load_enabled :
  assert property (load_blocks |-> cfg_r2.enable);

  a_select_load_enabled :
  assert property (load_enc |-> cfg_r3.enable);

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
  ))) [* ENC_LATENCY] |-> load_even == '0 && load_odd == '0 && !load_events && !load_blocks && !load_enc);

endmodule
