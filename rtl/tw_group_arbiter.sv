// Round-robin arbiter over the FIFO heads of one channel group.
module tw_group_arbiter #(
    parameter int CHANNELS      = tw_pkg::GROUP_CHANNELS,
    parameter int FIRST_CHANNEL = 0
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_clk_gated,
    input  logic                                                        i_rst_n,
    input  logic             [tw_pkg::STAMP_W-1:0]                      i_count,
    input  logic             [       CHANNELS-1:0]                      i_head_valid,
    input  tw_pkg::fe_rec_t  [       CHANNELS-1:0]                      i_head,
    output logic             [       CHANNELS-1:0]                      o_pop,
    output logic             [       CHANNELS-1:0]                      o_age_drop,
    input  logic             [       CHANNELS-1:0]                      i_tot_open,
    input  logic             [       CHANNELS-1:0][tw_pkg::STAMP_W-1:0] i_tot_stamp,
    output logic                                                        o_rec_valid,
    output tw_pkg::arb_rec_t                                            o_rec,
    input  logic                                                        i_rec_ready,
    output logic             [tw_pkg::STAMP_W-1:0]                      o_oldest_stamp
);

  import tw_pkg::fe_rec_t;
  import tw_pkg::arb_rec_t;
  import tw_pkg::STAMP_W;
  import tw_pkg::CHAN_W;
  import tw_pkg::AGE_LIMIT;
  import tw_pkg::FE_LATENCY;

  localparam int INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int AGE_LIMIT_LOG2 = $clog2(AGE_LIMIT);
  localparam int EPOCH_W = STAMP_W - AGE_LIMIT_LOG2;  // stamp bits above the age limit

  // Oldest-stamp reduction tree, leaves: TOT stamps, heads, output register
  localparam int LEAVES = 2 * CHANNELS + 1;
  localparam int LEVEL1 = (LEAVES + 1) / 2;
  localparam int LEVEL2 = (LEVEL1 + 1) / 2;
  localparam int LEVEL3 = (LEVEL2 + 1) / 2;
  localparam int LEVEL4 = (LEVEL3 + 1) / 2;
  localparam int LEVEL5 = (LEVEL4 + 1) / 2;

  localparam int AGE_W = STAMP_W - 1;  // pending ages stay below 2^15

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [AGE_LIMIT_LOG2-1:0] offset_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // BUILD CHECKS
  if (LEVEL5 != 1) begin : g_too_many_channels
    $error("tw_group_arbiter: the oldest-stamp tree covers at most 15 channels");
  end
  if (AGE_LIMIT != 2 ** AGE_LIMIT_LOG2 || EPOCH_W < 1) begin : g_age_limit_not_power
    $error("tw_group_arbiter: AGE_LIMIT must be a power of two below the stamp range");
  end

  // Ages stay below 2^15, so they are kept a bit narrower than a stamp and
  // ranked by a plain compare, which shortens every level of the tree by a
  // carry stage against the wrapped stamp order.
  function automatic age_t older(input age_t age_a, input age_t age_b);
    return (age_a >= age_b) ? age_a : age_b;
  endfunction

  // Reference age check for the assertions
  function automatic logic [CHANNELS-1:0] age_reached(input stamp_t count,
                                                      input fe_rec_t [CHANNELS-1:0] head);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      age_reached[ch] = stamp_t'(count - head[ch].stamp) >= stamp_t'(AGE_LIMIT);
    end
  endfunction

  // LOCAL COUNT
  // The shared count has a large fan-out, so the arbiter keeps its own copy,
  // taken one step ahead from the input. The count steps by one every cycle
  // and is zero in the first cycle after reset.
  stamp_t  count_nxt;
  stamp_t  count_r;
  epoch_t  epoch_before_r;
  epoch_t  epoch;
  offset_t offset;

  assign count_nxt = i_count + stamp_t'(1);
  assign {epoch, offset} = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      epoch_before_r <= '1;
    end else begin
      count_r        <= count_nxt;
      epoch_before_r <= count_nxt[STAMP_W-1-:EPOCH_W] - epoch_t'(1);
    end
  end

  // AGE CHECK
  // A head is young when it lies in the same epoch as the count at an offset
  // not above the count's, or in the epoch before at a larger offset. That is
  // one short magnitude compare instead of a full subtraction.
  localparam int OFFSET_LOW_W = AGE_LIMIT_LOG2 / 2;
  localparam int OFFSET_HIGH_W = AGE_LIMIT_LOG2 - OFFSET_LOW_W;

  // The offset compare is written as two half-width compares joined at the
  // end, because synthesis otherwise builds it as one carry chain on the
  // path to the FIFO pops.
  function automatic logic offset_not_above(input offset_t head_offset,
                                            input offset_t count_offset);
    logic [OFFSET_HIGH_W-1:0] head_high;
    logic [ OFFSET_LOW_W-1:0] head_low;
    logic [OFFSET_HIGH_W-1:0] count_high;
    logic [ OFFSET_LOW_W-1:0] count_low;
    {head_high, head_low}   = head_offset;
    {count_high, count_low} = count_offset;
    return (head_high < count_high) || ((head_high == count_high) && (head_low <= count_low));
  endfunction

  logic [CHANNELS-1:0] aged;
  logic [CHANNELS-1:0] request;
  logic [CHANNELS-1:0] forward;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      epoch_t  head_epoch;
      offset_t head_offset;
      logic    offset_reached;
      {head_epoch, head_offset} = i_head[ch].stamp;
      offset_reached = offset_not_above(head_offset, offset);
      aged[ch] = i_head_valid[ch]
          && !((head_epoch == epoch && offset_reached)
          || (head_epoch == epoch_before_r && !offset_reached));
    end
  end

  // Every valid head competes, aged or not, so the age check reaches the
  // pops beside the round robin instead of through it. An aged winner is
  // dropped like every aged head, and its slot is lost for that cycle.
  assign request = i_head_valid;

  // ROUND ROBIN
  // Channels after the last grant take priority, then the rest from index 0.
  // Both searches run side by side, and the output register's readiness
  // gates the winner last.
  logic [CHANNELS-1:0] priority_mask_r;
  logic [CHANNELS-1:0] masked_request;
  logic [CHANNELS-1:0] masked_first;
  logic [CHANNELS-1:0] request_first;
  logic [CHANNELS-1:0] winner;
  logic [CHANNELS-1:0] grant;
  logic [CHANNELS-1:0] priority_mask_nxt;
  logic [INDEX_W-1:0] grant_index;
  logic out_free;
  logic grant_any;

  assign out_free = !o_rec_valid || i_rec_ready;
  assign masked_request = request & priority_mask_r;

  always_comb begin
    logic masked_seen;
    logic request_seen;
    masked_seen  = 1'b0;
    request_seen = 1'b0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      masked_first[ch]  = masked_request[ch] && !masked_seen;
      request_first[ch] = request[ch] && !request_seen;
      masked_seen |= masked_request[ch];
      request_seen |= request[ch];
    end
    winner = masked_seen ? masked_first : request_first;
    grant = winner & {CHANNELS{out_free}};
    grant_any = request_seen && out_free;
  end

  assign forward = grant & ~aged;

  // Mask and index of the winner
  always_comb begin
    logic below;
    below = 1'b0;
    grant_index = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      priority_mask_nxt[ch] = below;
      below |= winner[ch];
      if (winner[ch]) begin
        grant_index = INDEX_W'(ch);
      end
    end
  end

  // Grants, the mask and the output register run on the group's gated clock,
  // the count copy and the oldest-stamp tree on the free clock.
  always_ff @(posedge i_clk_gated) begin
    if (!i_rst_n) begin
      priority_mask_r <= '0;
    end else if (grant_any) begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

  assign o_pop = grant | aged;
  assign o_age_drop = aged;

  // OUTPUT REGISTER
  arb_rec_t rec_r;
  arb_rec_t rec_nxt;
  logic rec_valid_r;

  always_comb begin
    rec_nxt.channel = CHAN_W'(FIRST_CHANNEL) + CHAN_W'(grant_index);
    rec_nxt.rec = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rec_nxt.rec |= i_head[ch] & {$bits(fe_rec_t) {winner[ch]}};
    end
  end

  always_ff @(posedge i_clk_gated) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else if (out_free) begin
      rec_valid_r <= (forward != '0);
    end
  end

  always_ff @(posedge i_clk_gated) begin
    if (grant_any) begin
      rec_r <= rec_nxt;
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec = rec_r;

  // OLDEST PENDING STAMP
  // The tree reduces ages taken against one count, which travels beside them
  // and turns the winner back into a stamp at the end. The result is a few
  // cycles old, which only makes it earlier than necessary.
  age_t [LEAVES-1:0] leaf_age;
  age_t [LEVEL1-1:0] level1_age;
  age_t [LEVEL1-1:0] level1_age_r;
  age_t [LEVEL3-1:0] level3_age;
  age_t [LEVEL3-1:0] level3_age_r;
  age_t oldest_age;
  age_t oldest_age_r;
  stamp_t count_level1_r;
  stamp_t count_level3_r;
  stamp_t count_oldest_r;
  stamp_t floor_stamp_r;
  stamp_t oldest_stamp_r;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      leaf_age[ch] = i_tot_open[ch] ? age_t'(count_r - i_tot_stamp[ch]) : '0;
      leaf_age[CHANNELS+ch] = i_head_valid[ch] ? age_t'(count_r - i_head[ch].stamp) : '0;
    end
    leaf_age[LEAVES-1] = rec_valid_r ? age_t'(count_r - rec_r.rec.stamp) : '0;
  end

  always_comb begin
    for (int node = 0; node < LEVEL1; node++) begin
      if (2 * node + 1 < LEAVES) begin
        level1_age[node] = older(leaf_age[2*node], leaf_age[2*node+1]);
      end else begin
        level1_age[node] = leaf_age[2*node];
      end
    end
  end

  always_comb begin
    age_t [LEVEL2-1:0] level2_age;
    for (int node = 0; node < LEVEL2; node++) begin
      if (2 * node + 1 < LEVEL1) begin
        level2_age[node] = older(level1_age_r[2*node], level1_age_r[2*node+1]);
      end else begin
        level2_age[node] = level1_age_r[2*node];
      end
    end
    for (int node = 0; node < LEVEL3; node++) begin
      if (2 * node + 1 < LEVEL2) begin
        level3_age[node] = older(level2_age[2*node], level2_age[2*node+1]);
      end else begin
        level3_age[node] = level2_age[2*node];
      end
    end
  end

  always_comb begin
    age_t [LEVEL4-1:0] level4_age;
    age_t [LEVEL5-1:0] level5_age;
    for (int node = 0; node < LEVEL4; node++) begin
      if (2 * node + 1 < LEVEL3) begin
        level4_age[node] = older(level3_age_r[2*node], level3_age_r[2*node+1]);
      end else begin
        level4_age[node] = level3_age_r[2*node];
      end
    end
    for (int node = 0; node < LEVEL5; node++) begin
      if (2 * node + 1 < LEVEL4) begin
        level5_age[node] = older(level4_age[2*node], level4_age[2*node+1]);
      end else begin
        level5_age[node] = level4_age[2*node];
      end
    end
    oldest_age = level5_age[0];
  end

  // The front-end floor is a constant age, so its stamp is prepared a stage
  // early and the last stage only picks between two stamps. Reset leaves the
  // output FE_LATENCY behind a count of zero, which is where the coarse timer
  // starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level1_age_r   <= '0;
      count_level1_r <= '0;
      level3_age_r   <= '0;
      count_level3_r <= '0;
      oldest_age_r   <= '0;
      count_oldest_r <= '0;
      floor_stamp_r  <= stamp_t'(-FE_LATENCY);
      oldest_stamp_r <= stamp_t'(-FE_LATENCY);
    end else begin
      level1_age_r <= level1_age;
      count_level1_r <= count_r;
      level3_age_r <= level3_age;
      count_level3_r <= count_level1_r;
      oldest_age_r <= oldest_age;
      count_oldest_r <= count_level3_r;
      floor_stamp_r <= count_level3_r - stamp_t'(FE_LATENCY);
      oldest_stamp_r <= (oldest_age_r > age_t'(FE_LATENCY))
          ? stamp_t'(count_oldest_r - stamp_t'(oldest_age_r)) : floor_stamp_r;
    end
  end

  assign o_oldest_stamp = oldest_stamp_r;

  // ASSERTIONS
  logic ages_fit;

  always_comb begin
    stamp_t age;
    ages_fit = 1'b1;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      age = count_r - i_tot_stamp[ch];
      ages_fit &= !i_tot_open[ch] || !age[STAMP_W-1];
      age = count_r - i_head[ch].stamp;
      ages_fit &= !i_head_valid[ch] || !age[STAMP_W-1];
    end
    age = count_r - rec_r.rec.stamp;
    ages_fit &= !rec_valid_r || !age[STAMP_W-1];
  end

  a_ages_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ages_fit);

  a_count_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == i_count);

  a_one_grant :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) $onehot0(grant));

  a_pop_needs_head :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) (o_pop & ~i_head_valid) == '0);

  a_no_forward_of_aged :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
    (grant & aged) != '0 |=> !o_rec_valid);

  a_aged_by_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aged == (i_head_valid & age_reached(
      i_count, i_head
  )));

  a_rec_held_until_taken :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_grant_only_when_free :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) grant_any |-> out_free);

  a_grant_when_requested :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) (request != '0) && out_free |-> grant_any);

  a_oldest_behind_front_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stamp_t'(i_count - o_oldest_stamp) >= stamp_t'(FE_LATENCY));

  a_channel_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid |-> CHAN_W'(o_rec.channel - CHAN_W'(FIRST_CHANNEL)) < CHAN_W'(CHANNELS));

endmodule
