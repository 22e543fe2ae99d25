// A group of channels with its arbiter, lookup and latency buffer.
module tw_group #(
    parameter int NUM_TAPS = tw_pkg::NUM_TAPS_MAX,
    parameter int CHANNELS = tw_pkg::GROUP_CHANNELS,
    parameter int FIRST_CHANNEL = 0,
    parameter int BUF_DEPTH = tw_pkg::BUF_DEPTH,
    parameter int INDEX_STEP = tw_pkg::INDEX_STEP,
    parameter int INDEX_SLOTS = tw_pkg::INDEX_SLOTS
) (
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  logic                                                              i_test_mode,
    input  logic                [    tw_pkg::COUNT_W-1:0]                     i_count,
    input  logic                [  CHANNELS*NUM_TAPS-1:0]                     i_snapshot,
    input  logic                [           CHANNELS-1:0]                     i_activity,
    // active configuration, shared fields and channel enables
    input  tw_pkg::fe_cfg_t                                                   i_fe_cfg,
    input  logic                [           CHANNELS-1:0]                     i_ch_en,
    input  logic                                                              i_idle_gate,
    input  logic                [     tw_pkg::IDLE_W-1:0]                     i_idle_cycles,
    // table store
    output tw_pkg::tbl_req_t                                                  o_tbl_req,
    input  tw_pkg::tbl_rsp_t                                                  i_tbl_rsp,
    // merger
    output logic                                                              o_word_valid,
    output tw_pkg::grp_word_t                                                 o_word,
    input  logic                                                              i_word_ready,
    // readout queue and readout mode
    input  logic                                                              i_item_valid,
    input  tw_pkg::item_t                                                     i_item,
    output logic                                                              o_item_pop,
    input  logic                                                              i_stale_valid,
    input  logic                [tw_pkg::BUF_STAMP_W-1:0]                     i_stale_stamp,
    input  logic                                                              i_window_valid,
    input  logic                [tw_pkg::BUF_STAMP_W-1:0]                     i_window_start,
    input  logic                [tw_pkg::BUF_STAMP_W-1:0]                     i_window_stop,
    input  tw_pkg::readout_e                                                  i_readout,
    input  logic                [    tw_pkg::STAMP_W-1:0]                     i_switch_stamp,
    input  logic                                                              i_switch_recent,
    // status
    output logic                [           CHANNELS-1:0][tw_pkg::LOST_W-1:0] o_lost_inc,
    output logic                [           CHANNELS-1:0]                     o_enc_err,
    output logic                [           CHANNELS-1:0]                     o_gated,
    // code-density engine
    output logic                                                              o_snoop_valid,
    output logic                [     tw_pkg::CHAN_W-1:0]                     o_snoop_channel,
    output logic                [     tw_pkg::CODE_W-1:0]                     o_snoop_code,
    output tw_pkg::res_e                                                      o_snoop_res,
    // coincidence trigger
    input  logic                                                              i_coinc_on,
    output tw_pkg::lead_flags_t [           CHANNELS-1:0]                     o_lead,
    // clustering, the step's setting and the counts
    input  logic                [                    2:0]                     i_cluster_window,
    input  logic                [           CHANNELS-1:0]                     i_cluster_breaks,
    input  logic                                                              i_cluster_cut,
    output logic                [                    2:0]                     o_cluster_formed,
    output logic                [                    2:0]                     o_cluster_missed
);

  import tw_pkg::*;

  // Loss reports to the slots: the channels' matchers, the arbiter's age
  // drops and the discard at the full buffer
  localparam int LOST_PORTS = 2 * CHANNELS + 1;

  logic [STAMP_W-1:0] count16;

  logic [CHANNELS-1:0] head_valid;
  fe_rec_t [CHANNELS-1:0] head;
  logic [CHANNELS-1:0] head_ready;
  logic [CHANNELS-1:0] pop;
  logic [CHANNELS-1:0] age_drop;
  logic [CHANNELS-1:0][LOST_INC_W-1:0] drop_count;
  logic [CHANNELS-1:0] tot_open;
  logic [CHANNELS-1:0][STAMP_W-1:0] tot_stamp;
  lead_flags_t [CHANNELS-1:0] lead;
  logic [CHANNELS-1:0] lead_cluster;

  logic arb_valid;
  arb_rec_t arb_rec;
  logic arb_ready;
  logic [STAMP_W-1:0] arb_oldest;
  logic lookup_ready;
  logic discard;
  logic [CHANNELS-1:0] discard_lost;

  logic buf_ready;
  logic hit_valid;
  conv_hit_t hit;
  logic [STAMP_W-1:0] lookup_oldest;
  logic lookup_busy;

  logic [CLUSTER_SLOTS-1:0] alloc_valid;
  cluster_alloc_t [CLUSTER_SLOTS-1:0] alloc;
  logic [CLUSTER_SLOTS-1:0] slot_free;
  logic [CHANNELS-1:0] dec_valid;
  cluster_dec_t [CHANNELS-1:0] dec;
  logic [CHANNELS-1:0] match_lost_valid;
  logic [CHANNELS-1:0][SLOT_W-1:0] match_lost_slot;
  logic [CHANNELS-1:0] cluster_busy;
  logic [LOST_PORTS-1:0] lost_valid;
  logic [LOST_PORTS-1:0][SLOT_W-1:0] lost_slot;
  logic finder_busy;
  logic acc_valid;
  conv_hit_t acc_hit;
  logic [2:0] held;
  logic acc_block;
  logic acc_oldest_valid;
  logic [STAMP_W-1:0] acc_oldest;
  logic acc_busy;

  logic [STAMP_W-1:0] oldest_nxt;
  logic [STAMP_W-1:0] oldest_r;

  assign count16 = i_count[STAMP_W-1:0];

  // COUNT COPY
  // The assemblers stamp from the group's own copy of the count, a cycle
  // behind the timer, so the timer's count loads one register per group
  // instead of reaching every channel. Synthesis merges equal registers, so
  // each group's copy is kept. It resets to the count before zero.
  (* keep *) logic [STAMP_W-1:0] stamp_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_count_r <= '1;
    end else begin
      stamp_count_r <= count16;
    end
  end

  // POWER CONTROL
  fe_cfg_t [CHANNELS-1:0] fe_cfg;
  logic [CHANNELS-1:0] front_busy;
  logic [CHANNELS-1:0] channel_clk;
  logic group_clk;
  logic group_busy;
  logic buf_write_busy;

  assign group_busy = (head_valid != '0) || arb_valid || lookup_busy || hit_valid || buf_write_busy
      || finder_busy || acc_busy || (cluster_busy != '0);

  tw_power_ctrl #(
      .CHANNELS(CHANNELS)
  ) u_power (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_fe_cfg     (i_fe_cfg),
      .i_ch_en      (i_ch_en),
      .i_idle_gate  (i_idle_gate),
      .i_idle_cycles(i_idle_cycles),
      .i_activity   (i_activity),
      .o_fe_cfg     (fe_cfg),
      .i_tot_open   (tot_open),
      .i_front_busy (front_busy),
      .i_group_busy (group_busy),
      .o_channel_clk(channel_clk),
      .o_group_clk  (group_clk),
      .o_gated      (o_gated)
  );

  // CHANNELS
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    tw_channel #(
        .NUM_TAPS(NUM_TAPS)
    ) u_channel (
        .i_clk_front   (channel_clk[channel]),
        .i_clk_fifo    (group_clk),
        .i_rst_n       (i_rst_n),
        .i_test_mode   (i_test_mode),
        .i_count       (stamp_count_r),
        .i_snapshot    (i_snapshot[channel*NUM_TAPS+:NUM_TAPS]),
        .i_cfg         (fe_cfg[channel]),
        .o_head_valid  (head_valid[channel]),
        .o_head        (head[channel]),
        .o_head_ready  (head_ready[channel]),
        .i_pop         (pop[channel]),
        .o_drop_count  (drop_count[channel]),
        .o_tot_open    (tot_open[channel]),
        .o_tot_stamp   (tot_stamp[channel]),
        .o_enc_err     (o_enc_err[channel]),
        .o_front_busy  (front_busy[channel]),
        .o_lead        (lead[channel]),
        .o_lead_cluster(lead_cluster[channel]),
        .i_dec_valid   (dec_valid[channel]),
        .i_dec         (dec[channel]),
        .o_lost_valid  (match_lost_valid[channel]),
        .o_lost_slot   (match_lost_slot[channel]),
        .o_cluster_busy(cluster_busy[channel])
    );

    assign discard_lost[channel] = discard && (arb_rec.channel == CHAN_W'(FIRST_CHANNEL + channel));
    assign o_lost_inc[channel] = LOST_W'(drop_count[channel]) + LOST_W'(age_drop[channel])
        + LOST_W'(discard_lost[channel]);
  end

  // LEADING-EDGE FLAGS
  // A channel's flags load while the source takes coincidences or while its
  // own snapshot had clustering on, and once more to clear. One gate holds
  // them all, where synthesis would put three gates on the free clock. The
  // cluster bit and the coincidence bit say whom the flags were loaded for.
  lead_flags_t [CHANNELS-1:0] lead_r;
  logic [CHANNELS-1:0] cluster_r;
  logic coinc_taken_r;
  logic [CHANNELS-1:0] cluster_flag;
  lead_flags_t [CHANNELS-1:0] lead_taken;
  lead_flags_t [CHANNELS-1:0] finder_flags;
  logic lead_clk;
  logic lead_load;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      cluster_flag[channel] = lead_cluster[channel] && (lead[channel] != '0);
      lead_taken[channel]   = (i_coinc_on || lead_cluster[channel]) ? lead[channel] : '0;
    end
  end

  assign lead_load = (i_coinc_on && (lead != '0)) || (cluster_flag != '0) || (lead_r != '0);

  tw_clock_gate u_lead_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (lead_load),
      .o_clk      (lead_clk)
  );

  always_ff @(posedge lead_clk) begin
    if (!i_rst_n) begin
      lead_r <= '0;
      cluster_r <= '0;
      coinc_taken_r <= 1'b0;
    end else if (lead_load) begin
      lead_r <= lead_taken;
      cluster_r <= cluster_flag;
      coinc_taken_r <= i_coinc_on;
    end
  end

  assign o_lead = coinc_taken_r ? lead_r : '0;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      finder_flags[channel] = cluster_r[channel] ? lead_r[channel] : '0;
    end
  end

  // CLUSTER FINDER
  tw_cluster_finder #(
      .CHANNELS(CHANNELS)
  ) u_finder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_flags      (finder_flags),
      .i_window     (i_cluster_window),
      .i_breaks     (i_cluster_breaks),
      .i_cut        (i_cluster_cut),
      .i_slot_free  (slot_free),
      .o_alloc_valid(alloc_valid),
      .o_alloc      (alloc),
      .o_dec_valid  (dec_valid),
      .o_dec        (dec),
      .o_formed     (o_cluster_formed),
      .o_missed     (o_cluster_missed),
      .o_busy       (finder_busy)
  );

  // ARBITER
  tw_group_arbiter #(
      .CHANNELS     (CHANNELS),
      .FIRST_CHANNEL(FIRST_CHANNEL)
  ) u_arbiter (
      .i_clk         (i_clk),
      .i_clk_gated   (group_clk),
      .i_rst_n       (i_rst_n),
      .i_count       (count16),
      .i_head_valid  (head_valid),
      .i_head_ready  (head_ready),
      .i_head        (head),
      .o_pop         (pop),
      .o_age_drop    (age_drop),
      .i_tot_open    (tot_open),
      .i_tot_stamp   (tot_stamp),
      .o_rec_valid   (arb_valid),
      .o_rec         (arb_rec),
      .i_rec_ready   (arb_ready),
      .o_oldest_stamp(arb_oldest)
  );

  // FULL BUFFER
  // A record taken in triggerless mode that finds the buffer full is dropped
  // and counted instead of stalling. A stall would hold records of an
  // unfinished frame in the FIFOs, so the frame could never pass and the
  // buffer never free. A record taken in triggered mode stalls the arbiter
  // while the stale horizon or the scans can still free the buffer. It is
  // dropped once the buffer is blocked by a held window whose end the record
  // itself holds back. The mode is the one in force at the record's stamp.
  logic rec_triggered;
  logic rec_after_switch;
  logic rec_held_r;
  logic rec_drop_r;
  logic rec_blocks;
  logic buf_blocked;
  logic [STAMP_W-1:0] buf_blocked_stop;
  logic [STAMP_W-1:0] rec_age_next;

  assign rec_after_switch = !i_switch_recent || stamp_older(i_switch_stamp, arb_rec.rec.stamp);
  assign rec_triggered = rec_after_switch ? (i_readout == READOUT_TRIGGERED)
      : (i_readout == READOUT_TRIGGERLESS);

  // A record held at the full buffer ages like a FIFO head. The decision is
  // taken from a register, so it keeps the mode compare off the lookup's
  // accept path, and applies from the record's second cycle at the buffer.
  assign rec_age_next = count16 + 1'b1 - arb_rec.rec.stamp;
  assign rec_blocks = buf_blocked && !stamp_older(buf_blocked_stop, arb_rec.rec.stamp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_held_r <= 1'b0;
      rec_drop_r <= 1'b0;
    end else begin
      rec_held_r <= arb_valid && !arb_ready;
      rec_drop_r <= !rec_triggered || rec_blocks || (rec_age_next >= STAMP_W'(AGE_LIMIT));
    end
  end

  assign discard   = arb_valid && !buf_ready && rec_held_r && rec_drop_r;
  assign arb_ready = lookup_ready || discard;

  // LOOKUP
  tw_lookup u_lookup (
      .i_clk          (group_clk),
      .i_rst_n        (i_rst_n),
      .i_count        (count16),
      .i_rec_valid    (arb_valid && !discard),
      .i_rec          (arb_rec),
      .o_rec_ready    (lookup_ready),
      .i_buf_ready    (buf_ready && !acc_block),
      .o_req          (o_tbl_req),
      .i_rsp          (i_tbl_rsp),
      .o_hit_valid    (hit_valid),
      .o_hit          (hit),
      .o_oldest_stamp (lookup_oldest),
      .o_busy         (lookup_busy),
      .o_snoop_valid  (o_snoop_valid),
      .o_snoop_channel(o_snoop_channel),
      .o_snoop_code   (o_snoop_code),
      .o_snoop_res    (o_snoop_res)
  );

  // MEMBER LOSSES
  // A member record that a matcher drops, that ages out at the arbiter or
  // that is discarded at the full buffer is reported to its slot.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      lost_valid[channel] = match_lost_valid[channel];
      lost_slot[channel] = match_lost_slot[channel];
      lost_valid[CHANNELS+channel] = age_drop[channel] && head[channel].cluster
          && head[channel].dec.member;
      lost_slot[CHANNELS+channel] = head[channel].dec.slot;
    end
    lost_valid[2*CHANNELS] = discard && arb_rec.rec.cluster && arb_rec.rec.dec.member;
    lost_slot[2*CHANNELS]  = arb_rec.rec.dec.slot;
  end

  // CLUSTER ACCUMULATOR
  tw_cluster_accumulator #(
      .LOST_PORTS(LOST_PORTS)
  ) u_accumulator (
      .i_clk         (group_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .i_alloc_valid (alloc_valid),
      .i_alloc       (alloc),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit),
      .i_lost_valid  (lost_valid),
      .i_lost_slot   (lost_slot),
      .o_hit_valid   (acc_valid),
      .o_hit         (acc_hit),
      .o_slot_free   (slot_free),
      .o_held        (held),
      .o_block       (acc_block),
      .o_oldest_valid(acc_oldest_valid),
      .o_oldest_stamp(acc_oldest),
      .o_busy        (acc_busy)
  );

  // SPAN COMPLETION
  // Every input is a stamp, so a value a cycle old stays conservative. The
  // three terms are compared in pairs side by side.
  logic lookup_before_arb;
  logic acc_before_arb;
  logic acc_before_lookup;

  assign lookup_before_arb = lookup_busy && stamp_older(lookup_oldest, arb_oldest);
  assign acc_before_arb = acc_oldest_valid && stamp_older(acc_oldest, arb_oldest);
  assign acc_before_lookup = !lookup_busy || stamp_older(acc_oldest, lookup_oldest);

  always_comb begin
    oldest_nxt = arb_oldest;
    if (acc_before_arb && acc_before_lookup) begin
      oldest_nxt = acc_oldest;
    end else if (lookup_before_arb) begin
      oldest_nxt = lookup_oldest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r <= '0;
    end else begin
      oldest_r <= oldest_nxt;
    end
  end

  // LATENCY BUFFER
  // The buffer keeps the channel within the group, and the group's first
  // channel is added back on its output.
  grp_word_t buffer_word;

  always_comb begin
    o_word = buffer_word;
    if (!buffer_word.marker) o_word.channel = buffer_word.channel | CHAN_W'(FIRST_CHANNEL);
  end

  tw_group_buffer #(
      .DEPTH      (BUF_DEPTH),
      .INDEX_STEP (INDEX_STEP),
      .INDEX_SLOTS(INDEX_SLOTS)
  ) u_buffer (
      .i_clk         (i_clk),
      .i_clk_write   (group_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .i_count       (i_count),
      .i_hit_valid   (acc_valid),
      .i_hit         (acc_hit),
      .o_ready       (buf_ready),
      .o_write_busy  (buf_write_busy),
      .i_held        (held),
      .i_oldest_stamp(oldest_r),
      .o_word_valid  (o_word_valid),
      .o_word        (buffer_word),
      .i_word_ready  (i_word_ready),
      .i_item_valid  (i_item_valid),
      .i_item        (i_item),
      .o_item_pop    (o_item_pop),
      .i_stale_valid (i_stale_valid),
      .i_stale_stamp (i_stale_stamp),
      .i_window_valid(i_window_valid),
      .i_window_start(i_window_start),
      .i_window_stop (i_window_stop),
      .o_blocked     (buf_blocked),
      .o_blocked_stop(buf_blocked_stop)
  );

  // ASSERTIONS
  a_lead_only_when_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lead != '0) |-> $past(i_coinc_on));
  a_lead_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lead_r != '0) |-> $past(lead != '0));
  a_finder_flags_clustered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (finder_flags != '0) |-> $past(
      cluster_flag != '0
  ));
  a_member_drop_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (age_drop & ~head_ready) == '0);
  a_discard_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard |-> !lookup_ready);
  a_stamp_count_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stamp_count_r == count16 - 1'b1);
  a_no_grant_and_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (age_drop & ~pop) == '0);

endmodule
