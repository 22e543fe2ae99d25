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
    input  logic             [       CHANNELS-1:0]                      i_head_ready,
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

  // Oldest-stamp reduction tree, leaves: TOT stamps, heads, output register.
  // Pairs in the first stage, groups of four in the next two.
  localparam int LEAVES = 2 * CHANNELS + 1;
  localparam int LEVEL1 = (LEAVES + 1) / 2;
  localparam int LEVEL2 = (LEVEL1 + 3) / 4;
  localparam int LEVEL3 = (LEVEL2 + 3) / 4;

  localparam int AGE_W = STAMP_W - 1;  // pending ages stay below 2^15

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [AGE_LIMIT_LOG2-1:0] offset_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // BUILD CHECKS
  if (LEVEL3 != 1) begin : g_too_many_channels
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

  // The oldest of four takes its six compares side by side and selects the
  // age that none beats, so a stage holds one compare instead of two in
  // series. Ties go to the lower index.
  function automatic age_t oldest_of_four(input age_t [3:0] age);
    logic [3:0][3:0] not_below;
    logic [3:0] pick;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        if (a < b) begin
          not_below[a][b] = (age[a] >= age[b]);
        end else if (a > b) begin
          not_below[a][b] = !(age[b] >= age[a]);
        end else begin
          not_below[a][b] = 1'b1;
        end
      end
    end
    oldest_of_four = '0;
    for (int a = 0; a < 4; a++) begin
      pick[a] = &not_below[a];
      oldest_of_four |= age[a] & {AGE_W{pick[a]}};
    end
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
  // and is zero in the first cycle after reset. Synthesis joins registers
  // that are equal from reset on, which would leave one copy for every group
  // and the timer, so each copy is kept.
  (* keep *) logic [STAMP_W-1:0] count_r;

  stamp_t count_nxt;
  epoch_t epoch_before;
  epoch_t epoch;
  offset_t offset;

  assign count_nxt = i_count + stamp_t'(1);
  assign {epoch, offset} = count_r;
  assign epoch_before = epoch - epoch_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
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
      aged[ch] = i_head_valid[ch] && i_head_ready[ch]
          && !((head_epoch == epoch && offset_reached)
          || (head_epoch == epoch_before && !offset_reached));
    end
  end

  // Every valid head that is ready competes, aged or not, so the age check
  // reaches the pops beside the round robin instead of through it. An aged
  // winner is dropped like every aged head, and its slot is lost for that
  // cycle. A head still waiting for its cluster decision neither competes
  // nor ages out, because the decision must leave with it.
  assign request = i_head_valid & i_head_ready;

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
  age_t [LEVEL2-1:0] level2_age;
  age_t [LEVEL2-1:0] level2_age_r;
  age_t oldest_age;
  age_t oldest_back;
  age_t oldest_back_r;  // the winner's age, at least the front-end floor
  logic leaves_live;
  logic level1_live_r;
  logic level2_live_r;
  logic oldest_live_r;
  stamp_t count_level1_r;
  stamp_t count_level2_r;
  stamp_t count_oldest_r;
  stamp_t oldest_stamp_r;

  assign leaves_live = (i_tot_open != '0) || (i_head_valid != '0) || rec_valid_r;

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
    age_t [3:0] quad_age;
    for (int node = 0; node < LEVEL2; node++) begin
      for (int leg = 0; leg < 4; leg++) begin
        if (4 * node + leg < LEVEL1) begin
          quad_age[leg] = level1_age_r[4*node+leg];
        end else begin
          quad_age[leg] = '0;
        end
      end
      level2_age[node] = oldest_of_four(quad_age);
    end
  end

  always_comb begin
    age_t [3:0] quad_age;
    for (int leg = 0; leg < 4; leg++) begin
      if (leg < LEVEL2) begin
        quad_age[leg] = level2_age_r[leg];
      end else begin
        quad_age[leg] = '0;
      end
    end
    oldest_age = oldest_of_four(quad_age);
  end

  // The front-end floor is a constant age, so the last stage of the tree
  // takes it in place of a younger winner.
  assign oldest_back = (oldest_age > age_t'(FE_LATENCY)) ? oldest_age : age_t'(FE_LATENCY);

  // Each stage loads while its input can hold an age and once more to clear,
  // so the tree of a group with nothing pending holds. An age that is not
  // zero was therefore loaded in the cycle before, in step with the count
  // beside it. The count itself runs on, because the floor needs it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level1_live_r <= 1'b0;
      level2_live_r <= 1'b0;
      oldest_live_r <= 1'b0;
    end else begin
      level1_live_r <= leaves_live;
      level2_live_r <= level1_live_r;
      oldest_live_r <= level2_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level1_age_r <= '0;
    end else if (leaves_live || level1_live_r) begin
      level1_age_r <= level1_age;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level2_age_r <= '0;
    end else if (level1_live_r || level2_live_r) begin
      level2_age_r <= level2_age;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_back_r <= age_t'(FE_LATENCY);
    end else if (level2_live_r || oldest_live_r) begin
      oldest_back_r <= oldest_back;
    end
  end

  // Reset leaves the output FE_LATENCY behind a count of zero, which is
  // where the coarse timer starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_level1_r <= '0;
      count_level2_r <= '0;
      count_oldest_r <= '0;
      oldest_stamp_r <= stamp_t'(-FE_LATENCY);
    end else begin
      count_level1_r <= count_r;
      count_level2_r <= count_level1_r;
      count_oldest_r <= count_level2_r;
      oldest_stamp_r <= count_oldest_r - stamp_t'(oldest_back_r);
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

  a_pop_needs_ready :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) (o_pop & ~i_head_ready) == '0);

  a_no_forward_of_aged :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
    (grant & aged) != '0 |=> !o_rec_valid);

  logic [CHANNELS-1:0] age_due;

  assign age_due = age_reached(i_count, i_head);

  a_aged_by_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aged == (i_head_valid & i_head_ready & age_due));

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

  a_level1_clear_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level1_live_r |-> level1_age_r == '0);

  a_level2_clear_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level2_live_r |-> level2_age_r == '0);

  a_oldest_floor_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !oldest_live_r |-> oldest_back_r == age_t'(FE_LATENCY));

  a_channel_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid |-> CHAN_W'(o_rec.channel - CHAN_W'(FIRST_CHANNEL)) < CHAN_W'(CHANNELS));

endmodule
