// Proof wrapper of a two-channel group and the merger with a tracked hit and clustering on.
module tw_formal_cluster #(
    parameter int INDEX_STEP = 1024
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic              [$clog2(INDEX_STEP):0] i_step,
    input logic                                    i_word_ready,
    input logic                                    i_cut,
    input logic              [                2:0] i_window,
    input logic              [                1:0] i_breaks
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;
  localparam int BUF_DEPTH = 16;
  localparam int INDEX_SLOTS = 4;
  localparam int STEP_W = $clog2(INDEX_STEP);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // RESET AND COUNT
  // The count moves on by a free step of 1 to INDEX_STEP cycles but stops
  // at every index slot start, as in the frames proofs.
  logic   start_r = 1'b1;
  count_t count_r;
  stamp_t count16;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + count_t'(i_step);
    end
  end

  assign count16 = count_r[STAMP_W-1:0];

  // CLUSTER SETTING
  // The window and the breaks change only after a cut, as the step setting
  // of the block does, and start at any value.
  logic [2:0] window_r;
  logic [1:0] breaks_r;

  always_ff @(posedge i_clk) begin
    if (i_cut) begin
      window_r <= i_window;
      breaks_r <= i_breaks;
    end
  end

  // DESIGN
  logic grp_valid;
  grp_word_t grp_word;
  logic grp_ready;
  logic [CHANNELS-1:0][LOST_W-1:0] lost_inc;
  logic word_valid;
  logic [WORD_W-1:0] word;
  walk_sel_t word_walk;
  logic emit_events;
  logic [CHANNELS-1:0] drain_lost;
  logic [2:0] cluster_formed;
  logic [2:0] cluster_missed;
  fe_cfg_t fe_cfg;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.enable = 1'b1;
    fe_cfg.edge_mode = EMODE_LEAD;
    fe_cfg.cluster = 1'b1;
  end

  tw_group #(
      .NUM_TAPS     (16),
      .CHANNELS     (CHANNELS),
      .FIRST_CHANNEL(0),
      .BUF_DEPTH    (BUF_DEPTH),
      .INDEX_STEP   (INDEX_STEP),
      .INDEX_SLOTS  (INDEX_SLOTS)
  ) u_group (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_mode     (1'b0),
      .i_count         (count_r),
      .i_snapshot      ('0),
      .i_activity      ('0),
      .i_fe_cfg        (fe_cfg),
      .i_ch_en         ('1),
      .i_idle_gate     (1'b0),
      .i_idle_cycles   ('0),
      .o_tbl_req       (),
      .i_tbl_rsp       ('0),
      .o_word_valid    (grp_valid),
      .o_word          (grp_word),
      .i_word_ready    (grp_ready),
      .i_item_valid    (1'b0),
      .i_item          ('0),
      .o_item_pop      (),
      .i_stale_valid   (1'b0),
      .i_stale_stamp   ('0),
      .i_window_valid  (1'b0),
      .i_window_start  ('0),
      .i_window_stop   ('0),
      .i_readout       (READOUT_TRIGGERLESS),
      .i_switch_stamp  ('0),
      .i_switch_recent (1'b0),
      .o_lost_inc      (lost_inc),
      .o_enc_err       (),
      .o_gated         (),
      .o_snoop_valid   (),
      .o_snoop_channel (),
      .o_snoop_code    (),
      .o_snoop_res     (),
      .i_coinc_on      (1'b0),
      .o_lead          (),
      .i_cluster_window(window_r),
      .i_cluster_breaks(breaks_r),
      .i_cluster_cut   (i_cut),
      .o_cluster_formed(cluster_formed),
      .o_cluster_missed(cluster_missed)
  );

  tw_frame_merger #(
      .NUM_GROUPS  (1),
      .NUM_CHANNELS(CHANNELS)
  ) u_merger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count           (count_r),
      .i_grp_valid       (grp_valid),
      .i_grp_word        (grp_word),
      .o_grp_ready       (grp_ready),
      .o_word_valid      (word_valid),
      .o_word            (word),
      .o_word_walk       (word_walk),
      .i_word_ready      (i_word_ready),
      .o_emit_events     (emit_events),
      .o_drain_lost      (drain_lost),
      .i_close_item_valid(1'b0),
      .i_close_item      ('0),
      .o_close_item_pop  (),
      .i_emit_item_valid (1'b0),
      .i_emit_item       ('0),
      .o_emit_item_pop   ()
  );

  // The walk selection, the readout flag and the counts are not followed.
  logic outputs_unused;
  assign outputs_unused = ^{word_walk, emit_events, cluster_formed, cluster_missed};

  // UNIT STATE
  // The proof script cuts the assembler's outputs, so the records, the
  // leading-edge flags and the loss flags are free values constrained below.
  localparam int DELAY = CLUSTER_DEC_DELAY;
  localparam int SLOTS = CLUSTER_SLOTS;
  localparam int STAGES = TBL_LATENCY + 2;  // lookup request, delay and output slots

  logic [CHANNELS-1:0][1:0] wr_valid;
  fe_rec_t [CHANNELS-1:0][1:0] wr_rec;
  logic [CHANNELS-1:0][LOST_INC_W-1:0] fifo_drop;
  logic [CHANNELS-1:0] rec_drop;
  logic [CHANNELS-1:0] drop_wait;
  lead_flags_t [CHANNELS-1:0] lead;
  logic [CHANNELS-1:0] lead_cluster;

  assign wr_valid[0] = u_group.g_channel[0].u_channel.rec_valid;
  assign wr_valid[1] = u_group.g_channel[1].u_channel.rec_valid;
  assign wr_rec[0] = u_group.g_channel[0].u_channel.rec;
  assign wr_rec[1] = u_group.g_channel[1].u_channel.rec;
  assign fifo_drop[0] = u_group.g_channel[0].u_channel.fifo_drop;
  assign fifo_drop[1] = u_group.g_channel[1].u_channel.fifo_drop;
  assign rec_drop[0] = u_group.g_channel[0].u_channel.rec_drop;
  assign rec_drop[1] = u_group.g_channel[1].u_channel.rec_drop;
  assign drop_wait[0] = u_group.g_channel[0].u_channel.drop_wait;
  assign drop_wait[1] = u_group.g_channel[1].u_channel.drop_wait;
  assign lead = u_group.lead;
  assign lead_cluster = u_group.lead_cluster;

  // Channel FIFOs
  logic [CHANNELS-1:0][3:0] fifo_used;
  logic [CHANNELS-1:0][2:0] fifo_rd;
  logic [CHANNELS-1:0][2:0] fifo_wr;
  fe_rec_t [CHANNELS-1:0][FIFO_DEPTH-1:0] fifo_entry;
  fe_rec_t [CHANNELS-1:0] fifo_head;
  logic [CHANNELS-1:0] fifo_head_valid;
  logic [CHANNELS-1:0] fifo_pop;

  assign fifo_used[0] = u_group.g_channel[0].u_channel.u_fifo.occupancy_r;
  assign fifo_used[1] = u_group.g_channel[1].u_channel.u_fifo.occupancy_r;
  assign fifo_rd[0] = u_group.g_channel[0].u_channel.u_fifo.rd_ptr_r;
  assign fifo_rd[1] = u_group.g_channel[1].u_channel.u_fifo.rd_ptr_r;
  assign fifo_wr[0] = u_group.g_channel[0].u_channel.u_fifo.wr_ptr_r;
  assign fifo_wr[1] = u_group.g_channel[1].u_channel.u_fifo.wr_ptr_r;
  assign fifo_entry[0] = u_group.g_channel[0].u_channel.u_fifo.entry_r;
  assign fifo_entry[1] = u_group.g_channel[1].u_channel.u_fifo.entry_r;
  assign fifo_head[0] = u_group.g_channel[0].u_channel.u_fifo.head_r;
  assign fifo_head[1] = u_group.g_channel[1].u_channel.u_fifo.head_r;
  assign fifo_head_valid[0] = u_group.g_channel[0].u_channel.u_fifo.head_valid_r;
  assign fifo_head_valid[1] = u_group.g_channel[1].u_channel.u_fifo.head_valid_r;
  assign fifo_pop[0] = u_group.g_channel[0].u_channel.u_fifo.pop;
  assign fifo_pop[1] = u_group.g_channel[1].u_channel.u_fifo.pop;

  // Cluster matchers
  logic [CHANNELS-1:0][15:0] record_kept;
  logic [CHANNELS-1:0][3:0] record_rd;
  logic [CHANNELS-1:0][3:0] record_wr;
  logic [CHANNELS-1:0][4:0] record_count;
  cluster_dec_t [CHANNELS-1:0][1:0] decision_queue;
  logic [CHANNELS-1:0] decision_rd;
  logic [CHANNELS-1:0] decision_wr;
  logic [CHANNELS-1:0][1:0] decision_count;
  cluster_dec_t [CHANNELS-1:0][FIFO_DEPTH-1:0] head_dec;
  logic [CHANNELS-1:0][2:0] head_rd;
  logic [CHANNELS-1:0][2:0] head_wr;
  logic [CHANNELS-1:0][3:0] head_count;
  logic [CHANNELS-1:0] pair;
  logic [CHANNELS-1:0] pair_kept;
  cluster_dec_t [CHANNELS-1:0] pair_dec;

  assign record_kept[0] = u_group.g_channel[0].u_channel.u_match.record_kept_r;
  assign record_kept[1] = u_group.g_channel[1].u_channel.u_match.record_kept_r;
  assign record_rd[0] = u_group.g_channel[0].u_channel.u_match.record_rd_r;
  assign record_rd[1] = u_group.g_channel[1].u_channel.u_match.record_rd_r;
  assign record_wr[0] = u_group.g_channel[0].u_channel.u_match.record_wr_r;
  assign record_wr[1] = u_group.g_channel[1].u_channel.u_match.record_wr_r;
  assign record_count[0] = u_group.g_channel[0].u_channel.u_match.record_count_r;
  assign record_count[1] = u_group.g_channel[1].u_channel.u_match.record_count_r;
  assign decision_queue[0] = u_group.g_channel[0].u_channel.u_match.decision_r;
  assign decision_queue[1] = u_group.g_channel[1].u_channel.u_match.decision_r;
  assign decision_rd[0] = u_group.g_channel[0].u_channel.u_match.decision_rd_r;
  assign decision_rd[1] = u_group.g_channel[1].u_channel.u_match.decision_rd_r;
  assign decision_wr[0] = u_group.g_channel[0].u_channel.u_match.decision_wr_r;
  assign decision_wr[1] = u_group.g_channel[1].u_channel.u_match.decision_wr_r;
  assign decision_count[0] = u_group.g_channel[0].u_channel.u_match.decision_count_r;
  assign decision_count[1] = u_group.g_channel[1].u_channel.u_match.decision_count_r;
  assign head_dec[0] = u_group.g_channel[0].u_channel.u_match.head_dec_r;
  assign head_dec[1] = u_group.g_channel[1].u_channel.u_match.head_dec_r;
  assign head_rd[0] = u_group.g_channel[0].u_channel.u_match.head_rd_r;
  assign head_rd[1] = u_group.g_channel[1].u_channel.u_match.head_rd_r;
  assign head_wr[0] = u_group.g_channel[0].u_channel.u_match.head_wr_r;
  assign head_wr[1] = u_group.g_channel[1].u_channel.u_match.head_wr_r;
  assign head_count[0] = u_group.g_channel[0].u_channel.u_match.head_count_r;
  assign head_count[1] = u_group.g_channel[1].u_channel.u_match.head_count_r;
  assign pair[0] = u_group.g_channel[0].u_channel.u_match.pair;
  assign pair[1] = u_group.g_channel[1].u_channel.u_match.pair;
  assign pair_kept[0] = u_group.g_channel[0].u_channel.u_match.pair_kept;
  assign pair_kept[1] = u_group.g_channel[1].u_channel.u_match.pair_kept;
  assign pair_dec[0] = u_group.g_channel[0].u_channel.u_match.pair_dec;
  assign pair_dec[1] = u_group.g_channel[1].u_channel.u_match.pair_dec;

  // Cluster finder line
  logic [CHANNELS-1:0][DELAY:1] line_valid;
  logic [CHANNELS-1:0][DELAY:1] line_pending;
  cluster_dec_t [CHANNELS-1:0][DELAY:1] line_dec;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 1; k <= DELAY; k++) begin
        line_valid[c][k] = u_group.u_finder.line_r[c][k].valid;
        line_pending[c][k] = u_group.u_finder.line_r[c][k].pending;
        line_dec[c][k] = u_group.u_finder.line_r[c][k].dec;
      end
    end
  end

  // Arbiter output and lookup stages
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0][CHAN_W-1:0] stage_channel;
  stamp_t [STAGES-1:0] stage_stamp;
  edge_e [STAGES-1:0] stage_edge;
  cluster_dec_t [STAGES-1:0] stage_dec;
  logic [STAGES-2:0] stage_single;  // one table read, and the record leaves after it

  always_comb begin
    stage_valid[0] = u_group.u_lookup.req_valid_r;
    stage_channel[0] = u_group.u_lookup.req_r.rec.channel;
    stage_stamp[0] = u_group.u_lookup.req_r.rec.rec.stamp;
    stage_edge[0] = u_group.u_lookup.req_r.rec.rec.edge_type;
    stage_dec[0] = u_group.u_lookup.req_r.rec.rec.dec;
    stage_single[0] = !u_group.u_lookup.req_r.second && u_group.u_lookup.req_r.last;
    for (int k = 1; k <= TBL_LATENCY; k++) begin
      stage_valid[k] = u_group.u_lookup.delay_valid_r[k];
      stage_channel[k] = u_group.u_lookup.delay_r[k].rec.channel;
      stage_stamp[k] = u_group.u_lookup.delay_r[k].rec.rec.stamp;
      stage_edge[k] = u_group.u_lookup.delay_r[k].rec.rec.edge_type;
      stage_dec[k] = u_group.u_lookup.delay_r[k].rec.rec.dec;
      stage_single[k] = !u_group.u_lookup.delay_r[k].second && u_group.u_lookup.delay_r[k].last;
    end
    stage_valid[STAGES-1] = u_group.u_lookup.hit_valid_r;
    stage_channel[STAGES-1] = u_group.u_lookup.hit_r.channel;
    stage_stamp[STAGES-1] = u_group.u_lookup.hit_r.stamp;
    stage_edge[STAGES-1] = u_group.u_lookup.hit_r.edge_type;
    stage_dec[STAGES-1] = u_group.u_lookup.hit_r.dec;
  end

  logic arb_valid;
  arb_rec_t arb_rec;

  assign arb_valid = u_group.u_arbiter.rec_valid_r;
  assign arb_rec = u_group.u_arbiter.rec_r;

  // Accumulator slots
  logic [SLOTS-1:0] allocated;
  cluster_alloc_t [SLOTS-1:0] slot_alloc;
  logic [SLOTS-1:0][CLUSTER_SIZE_W-1:0] slot_pending;
  logic [SLOTS-1:0][7:0] slot_mask;
  logic [2*CHANNELS:0] report_valid;
  logic [2*CHANNELS:0][SLOT_W-1:0] report_slot;

  assign allocated = u_group.u_accumulator.allocated_r;
  assign slot_alloc = u_group.u_accumulator.alloc_r;
  assign slot_pending = u_group.u_accumulator.pending_r;
  assign slot_mask = u_group.u_accumulator.mask_r;
  assign report_valid = u_group.u_accumulator.lost_valid_r;
  assign report_slot = u_group.u_accumulator.lost_slot_r;

  // TRACKED HIT
  // In LEAD mode every record is a LEAD record, so a hit is named by its
  // channel and stamp, which hold their start value. The frame bits of the
  // stamp name its frame in the group stream.
  logic tracked_channel;
  stamp_t tracked_stamp;
  logic [FRAME_W-1:0] tracked_frame;
  logic [CHAN_W-1:0] name_channel;

  always_ff @(posedge i_clk) begin
    tracked_channel <= tracked_channel;
    tracked_stamp <= tracked_stamp;
  end

  assign tracked_frame = FRAME_W'(tracked_stamp[STAMP_W-1:CYCLE_W]);
  assign name_channel = CHAN_W'(tracked_channel);

  function automatic logic names_tracked(input logic [CHAN_W-1:0] channel, input stamp_t stamp,
                                         input logic [CHAN_W-1:0] name, input stamp_t name_stamp);
    return channel == name && stamp == name_stamp;
  endfunction

  // Events on the way to the accumulator
  logic tracked_write;
  logic tracked_fifo_drop;
  logic tracked_pop;
  logic tracked_age_drop;
  logic tracked_grant;
  logic arb_tracked;
  logic tracked_discard;
  logic tracked_accept;
  logic hit_tracked;
  logic tracked_pass;
  logic tracked_absorb;
  logic [SLOT_W-1:0] absorb_slot;

  assign tracked_write = wr_valid[tracked_channel][0]
      && wr_rec[tracked_channel][0].stamp == tracked_stamp;
  assign tracked_fifo_drop = tracked_write && fifo_drop[tracked_channel] != '0;
  assign tracked_pop = u_group.pop[tracked_channel] && fifo_head_valid[tracked_channel]
      && fifo_head[tracked_channel].stamp == tracked_stamp;
  assign tracked_age_drop = tracked_pop && u_group.age_drop[tracked_channel];
  assign tracked_grant = tracked_pop && !u_group.age_drop[tracked_channel];
  assign arb_tracked = u_group.arb_valid
      && names_tracked(u_group.arb_rec.channel, u_group.arb_rec.rec.stamp, name_channel, tracked_stamp);
  assign tracked_discard = u_group.discard && arb_tracked;
  assign tracked_accept = u_group.u_lookup.accept && arb_tracked;
  assign hit_tracked = u_group.hit_valid
      && names_tracked(u_group.hit.channel, u_group.hit.stamp, name_channel, tracked_stamp);
  assign tracked_pass = hit_tracked && !u_group.hit.dec.member;
  assign tracked_absorb = hit_tracked && u_group.hit.dec.member;
  assign absorb_slot = u_group.hit.dec.slot;

  // Where the hit is
  typedef enum logic [2:0] {
    PHASE_NONE,
    PHASE_FIFO,
    PHASE_ARBITER,
    PHASE_LOOKUP,
    PHASE_OUT,
    PHASE_LOST
  } phase_e;

  phase_e phase_r;
  logic [3:0] ahead_r;  // records to leave the FIFO before the hit

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_NONE;
    end else begin
      if (tracked_fifo_drop || tracked_age_drop || tracked_discard) phase_r <= PHASE_LOST;
      else if (tracked_write) phase_r <= PHASE_FIFO;
      else if (tracked_grant) phase_r <= PHASE_ARBITER;
      else if (tracked_accept) phase_r <= PHASE_LOOKUP;
      else if (hit_tracked) phase_r <= PHASE_OUT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tracked_write) begin
      ahead_r <= fifo_used[tracked_channel] - 4'(fifo_pop[tracked_channel]);
    end else if (fifo_pop[tracked_channel] && ahead_r != '0) begin
      ahead_r <= ahead_r - 4'd1;
    end
  end

  // The record queue of the matcher takes the tracked record at its write
  // pointer, because it is the only waiting record of its cycle, and its
  // decision is paired when the read pointer reaches that place.
  logic [3:0] record_place_r;
  logic written_r;
  logic decided_r;
  cluster_dec_t decision_r;
  logic tracked_decided;

  always_ff @(posedge i_clk) begin
    if (tracked_write) begin
      record_place_r <= record_wr[tracked_channel];
    end
  end

  assign tracked_decided = written_r && !decided_r && pair[tracked_channel]
      && record_rd[tracked_channel] == record_place_r;

  // A member that is lost leaves a loss report for its slot, which the
  // accumulator registers and counts in the next cycle.
  logic report_now;
  logic [2:0] report_port;
  logic report_r;
  logic [2:0] report_port_r;
  logic resolved_r;

  always_comb begin
    report_now  = 1'b0;
    report_port = '0;
    if (tracked_decided && !pair_kept[tracked_channel] && pair_dec[tracked_channel].member) begin
      report_now  = 1'b1;
      report_port = 3'(tracked_channel);
    end else if (tracked_age_drop && decision_r.member) begin
      report_now  = 1'b1;
      report_port = 3'(CHANNELS + int'(tracked_channel));
    end else if (tracked_discard && decision_r.member) begin
      report_now  = 1'b1;
      report_port = 3'(2 * CHANNELS);
    end
  end

  // The slot of a member decision is held from the cluster's close, before
  // the decision reaches the channel, until its entry is written or every
  // member is lost. Its next release after the decision is therefore the
  // tracked hit's cluster.
  logic slot_of_decision;
  logic [SLOT_W-1:0] tracked_slot;
  logic entry_write;
  logic slot_release;
  conv_hit_t entry;
  cluster_info_t entry_info;
  logic entry_carries;

  assign slot_of_decision = decided_r && decision_r.member;
  assign tracked_slot = decision_r.slot;
  assign entry_write = u_group.u_accumulator.write_slot[tracked_slot];
  assign slot_release = u_group.u_accumulator.release_slot[tracked_slot];
  assign entry = u_group.acc_hit;
  assign entry_info = entry.width;
  assign entry_carries = entry_info.mask[name_channel[2:0]-entry_info.first];

  // Captured cluster entry and its group word
  logic entry_done_r;
  logic entry_kept_r;
  conv_hit_t entry_r;
  cluster_info_t entry_r_info;
  grp_word_t entry_word;
  logic [FRAME_W-1:0] entry_frame;

  always_ff @(posedge i_clk) begin
    if (slot_of_decision && !entry_done_r && entry_write) begin
      entry_r <= entry;
    end
  end

  assign entry_r_info = entry_r.width;
  assign entry_frame = FRAME_W'(entry_r.stamp[STAMP_W-1:CYCLE_W]);

  always_comb begin
    entry_word = '0;
    entry_word.seq = entry_frame[SEQ_W-1:0];
    entry_word.channel = entry_r.channel;
    entry_word.edge_type = EDGE_CLUSTER;
    entry_word.flags = entry_r.flags;
    entry_word.coarse = entry_r.stamp[CYCLE_W-1:0];
    entry_word.fine = entry_r.fine;
    entry_word.width = entry_r.width;
    entry_word.size_less = entry_r.size_less;
  end

  // Group stream and output
  function automatic logic word_is_hit(input grp_word_t group_word, input logic [FRAME_W-1:0] frame,
                                       input logic [CHAN_W-1:0] channel, input stamp_t stamp);
    return !group_word.marker && group_word.seq == frame[SEQ_W-1:0] && group_word.channel == channel
        && group_word.edge_type == EDGE_LEAD && group_word.coarse == stamp[CYCLE_W-1:0];
  endfunction

  logic hit_taken;
  logic entry_taken;
  logic hit_drain;
  logic entry_drain;
  hit_word_t out_hit;
  logic [WORD_W-1:0] entry_out;

  assign hit_taken = grp_valid && grp_ready && word_is_hit(grp_word, tracked_frame, name_channel,
                                                            tracked_stamp);
  assign entry_taken = entry_kept_r && grp_valid && grp_ready && grp_word == entry_word;
  assign hit_drain = hit_taken && u_merger.drain_hit[0];
  assign entry_drain = entry_taken && u_merger.drain_hit[0];
  assign out_hit = word;
  assign entry_out = make_cluster_word(entry_word);

  // History of the tracked hit
  logic passed_r;
  logic absorbed_r;
  logic hit_granted_r;
  logic entry_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      decided_r <= 1'b0;
      report_r <= 1'b0;
      resolved_r <= 1'b0;
      passed_r <= 1'b0;
      absorbed_r <= 1'b0;
      entry_done_r <= 1'b0;
      entry_kept_r <= 1'b0;
      hit_granted_r <= 1'b0;
      entry_granted_r <= 1'b0;
    end else begin
      if (tracked_write) written_r <= 1'b1;
      if (tracked_decided) begin
        decided_r  <= 1'b1;
        decision_r <= pair_dec[tracked_channel];
      end
      report_r <= report_now;
      if (report_now) report_port_r <= report_port;
      if (report_r) resolved_r <= 1'b1;
      if (tracked_pass) passed_r <= 1'b1;
      if (tracked_absorb) absorbed_r <= 1'b1;
      if (slot_of_decision && !entry_done_r && slot_release) begin
        entry_done_r <= 1'b1;
        entry_kept_r <= entry_write && entry_carries;
      end
      hit_granted_r <= hit_taken && !hit_drain;
      entry_granted_r <= entry_taken && !entry_drain;
    end
  end

  // ENVIRONMENT
  // The flags and records follow the assembler in LEAD mode with clustering
  // on. A rising edge raises one flag, now or late, and its LEAD record
  // waits for a decision and is written on port 0 in the cycle in which the
  // flag reaches the group's flag registers. No other record is written, no
  // third edge is dropped and no pulse is open. Records are written within
  // FE_LATENCY cycles of their stamp, and each channel's stamps rise
  // strictly, which the assembler breaks only for a late-corrected edge
  // after an edge of the same cycle. Codes and table entries are zero.
  logic [CHANNELS-1:0] flagged;
  logic [CHANNELS-1:0] write_ok;
  logic [CHANNELS-1:0] in_order;
  stamp_t [CHANNELS-1:0] last_stamp_r;
  logic [CHANNELS-1:0] last_valid_r;

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!i_rst_n) begin
        last_valid_r[ch] <= 1'b0;
      end else if (wr_valid[ch][0]) begin
        last_valid_r[ch] <= 1'b1;
        last_stamp_r[ch] <= wr_rec[ch][0].stamp;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      fe_rec_t expected;
      expected = '0;
      expected.edge_type = EDGE_LEAD;
      expected.stamp = wr_rec[ch][0].stamp;
      expected.res = RES_FULL;
      expected.cluster = 1'b1;
      flagged[ch] = u_group.cluster_r[ch] && u_group.lead_r[ch] != '0;
      write_ok[ch] = wr_valid[ch] == {1'b0, flagged[ch]} && (!wr_valid[ch][0]
          || (wr_rec[ch][0] == expected && wr_rec[ch][0].stamp <= count16
          && count16 - wr_rec[ch][0].stamp <= stamp_t'(FE_LATENCY)));
      in_order[ch] = !wr_valid[ch][0] || !last_valid_r[ch] || wr_rec[ch][0].stamp > last_stamp_r[ch];
    end
  end

  always_comb begin
    assume (i_rst_n == !start_r);
    assume (i_step != '0 && (STEP_W + 1)'(count_r[STEP_W-1:0]) + i_step <= (STEP_W + 1)'(INDEX_STEP));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      assume (lead_cluster[ch]);
      assume (!(lead[ch].now && lead[ch].late));
    end
    if (!start_r) begin
      assume (write_ok == '1);
      assume (in_order == '1);
      assume (rec_drop == '0);
      assume (drop_wait == '0);
      assume (u_group.tot_open == '0);
    end
  end

  // PROPERTIES
  // A loss on the way is counted against the hit's channel. The hit reaches
  // the group buffer at most once, as a hit word when its decision made it
  // no member, or as a member of its slot's entry, which carries it exactly
  // when it arrived, and never when it was lost. A drained hit word or
  // cluster word that carries it is counted against its channel, and one
  // taken by the merger is its next output word.
  logic lost;

  assign lost = phase_r == PHASE_LOST;

  always_comb begin
    if (!start_r) begin
      a_lost_counted :
      assert (!(tracked_fifo_drop || tracked_age_drop || tracked_discard)
          || lost_inc[tracked_channel] != '0);
      a_pass_as_decided : assert (!tracked_pass || (decided_r && !decision_r.member && !passed_r));
      a_absorb_as_decided :
      assert (!tracked_absorb || (slot_of_decision && absorb_slot == tracked_slot && !absorbed_r
          && !entry_done_r));
      a_entry_as_arrived :
      assert (!(slot_of_decision && !entry_done_r && slot_release)
          || (entry_write ? entry_carries == absorbed_r : !absorbed_r));
      a_one_way_in : assert (!(passed_r && absorbed_r));
      a_not_in_and_lost : assert (!((passed_r || absorbed_r) && lost));
      a_drain_counted : assert (!(hit_drain || entry_drain) || drain_lost[tracked_channel]);
      a_hit_taken_sent :
      assert (!hit_granted_r || (word_valid && out_hit.tag == TAG_HIT && out_hit.channel == name_channel
          && out_hit.edge_type == EDGE_LEAD && out_hit.coarse == tracked_stamp[CYCLE_W-1:0]));
      a_entry_taken_sent : assert (!entry_granted_r || (word_valid && word == entry_out));
    end
  end

  // INDUCTION INVARIANTS
  // Every member decision is a token of its slot until its member arrives or
  // its loss report is counted. The tokens lie in the finder's line, the
  // matchers' decision and head queues, the arbiter's output and the lookup
  // stages, and the loss reports in the accumulator's report registers. A
  // slot waits for at least its tokens, a free slot has none, and a slot
  // holds at most one token or member per channel. The clusters of two
  // channels always span both, from channel 0.
  function automatic logic is_token(input cluster_dec_t decision, input int slot);
    return decision.member && decision.slot == SLOT_W'(slot);
  endfunction

  logic [CHANNELS-1:0][SLOTS-1:0][5:0] channel_tokens;
  logic [SLOTS-1:0][5:0] tokens;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      tokens[s] = '0;
      for (int c = 0; c < CHANNELS; c++) begin
        channel_tokens[c][s] = '0;
        for (int k = 1; k <= DELAY; k++) begin
          channel_tokens[c][s] += 6'(line_valid[c][k] && is_token(line_dec[c][k], s));
        end
        for (int i = 0; i < 2; i++) begin
          channel_tokens[c][s] += 6'(2'(i) < decision_count[c]
              && is_token(decision_queue[c][1'(decision_rd[c]+1'(i))], s));
        end
        for (int i = 0; i < FIFO_DEPTH; i++) begin
          channel_tokens[c][s] += 6'(4'(i) < head_count[c] && is_token(head_dec[c][3'(head_rd[c]+3'(i))], s));
        end
        channel_tokens[c][s] += 6'(arb_valid && arb_rec.channel == CHAN_W'(c) && is_token(arb_rec.rec.dec, s));
        for (int k = 0; k < STAGES; k++) begin
          channel_tokens[c][s] += 6'(stage_valid[k] && stage_channel[k] == CHAN_W'(c)
              && is_token(stage_dec[k], s));
        end
        tokens[s] += channel_tokens[c][s];
      end
      for (int port = 0; port <= 2 * CHANNELS; port++) begin
        tokens[s] += 6'(report_valid[port] && report_slot[port] == SLOT_W'(s));
      end
    end
  end

  // Records of the FIFOs and the kept records waiting in the matchers
  logic [CHANNELS-1:0][4:0] kept_waiting;
  logic [CHANNELS-1:0] fifo_records_ok;
  logic [CHANNELS-1:0][3:0] pending_count;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      kept_waiting[c] = '0;
      for (int i = 0; i < 16; i++) begin
        kept_waiting[c] += 5'(5'(i) < record_count[c] && record_kept[c][4'(record_rd[c]+4'(i))]);
      end
      fifo_records_ok[c] = !fifo_head_valid[c]
          || (fifo_head[c].edge_type == EDGE_LEAD && fifo_head[c].cluster);
      for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
        if (3'(3'(slot) - fifo_rd[c]) != 3'd0 && 4'(3'(3'(slot) - fifo_rd[c])) < fifo_used[c]) begin
          fifo_records_ok[c] &= fifo_entry[c][slot].edge_type == EDGE_LEAD && fifo_entry[c][slot].cluster;
        end
      end
      pending_count[c] = '0;
      for (int k = 1; k <= DELAY; k++) begin
        pending_count[c] += 4'(line_pending[c][k]);
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    always_comb begin
      if (!start_r) begin
        a_fifo_pointers : assert (fifo_wr[c] == 3'(fifo_rd[c] + 3'(fifo_used[c])));
        a_fifo_used : assert (fifo_used[c] <= 4'(FIFO_DEPTH) && fifo_head_valid[c] == (fifo_used[c] != '0));
        a_fifo_records : assert (fifo_records_ok[c]);
        a_record_pointers : assert (record_wr[c] == 4'(record_rd[c] + 4'(record_count[c])));
        a_decision_pointers : assert (decision_wr[c] == 1'(decision_rd[c] + 1'(decision_count[c])));
        a_head_pointers : assert (head_wr[c] == 3'(head_rd[c] + 3'(head_count[c])));
        a_records_by_flags : assert (5'(decision_count[c]) + 5'($countones(line_valid[c])) == record_count[c]);
        a_one_decision_waits : assert (decision_count[c] <= 2'd1);
        a_heads_by_fifo : assert (5'(head_count[c]) + kept_waiting[c] == 5'(fifo_used[c]));
        a_one_pending : assert (pending_count[c] <= 4'd1);
        a_pending_open :
        assert (pending_count[c] == '0 || u_group.u_finder.member_r[c] || u_group.u_finder.close_r[c]);
        a_open_or_closing : assert (!(u_group.u_finder.member_r[c] && u_group.u_finder.close_r[c]));
        a_now_in_line : assert (!u_group.u_finder.now_r[c] || line_valid[c][1]);
        a_late_not_now : assert (!line_pending[c][1] || !u_group.u_finder.now_r[c]);
        a_new_undecided : assert (line_dec[c][1] == '0);
      end
    end

    for (genvar k = 1; k <= DELAY; k++) begin : g_line
      always_comb begin
        if (!start_r) begin
          a_line_clean :
          assert ((line_valid[c][k] || (!line_pending[c][k] && line_dec[c][k] == '0))
              && (!line_pending[c][k] || line_dec[c][k] == '0));
        end
      end
    end
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage_checks
    always_comb begin
      if (!start_r) begin
        a_stage_record :
        assert (!stage_valid[k] || (stage_edge[k] == EDGE_LEAD && stage_channel[k] < CHAN_W'(CHANNELS)
            && (k == STAGES - 1 || stage_single[k])));
        a_stage_decision :
        assert (!(stage_valid[k] && names_tracked(stage_channel[k], stage_stamp[k], name_channel,
                                                  tracked_stamp)) || stage_dec[k] == decision_r);
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    always_comb begin
      if (!start_r) begin
        a_slot_waits_for_tokens :
        assert (allocated[s] ? 6'(slot_pending[s]) >= tokens[s] : tokens[s] == '0);
        a_slot_two_channels :
        assert (!allocated[s] || (slot_alloc[s].first == '0 && slot_alloc[s].size == 4'd2));
        a_one_per_channel :
        assert (!allocated[s] || (channel_tokens[0][s] + 6'(slot_mask[s][0]) <= 6'd1
            && channel_tokens[1][s] + 6'(slot_mask[s][1]) <= 6'd1));
      end
    end
  end

  always_comb begin
    if (!start_r) begin
      a_arbiter_record :
      assert (!arb_valid || (arb_rec.rec.edge_type == EDGE_LEAD && arb_rec.rec.cluster
          && arb_rec.channel < CHAN_W'(CHANNELS)));
    end
  end

  // The tracked hit is held exactly once while it is on its way, at the
  // place its phase names, and carries its decision from the pairing on.
  logic [3:0] fifo_copies;
  logic [2:0] fifo_place;
  logic [3:0] stage_copies;
  logic [4:0] kept_before;
  logic [3:0] place_offset;
  logic token_on_way;

  assign fifo_place = 3'(fifo_rd[tracked_channel] + 3'(ahead_r));
  assign place_offset = 4'(record_place_r - record_rd[tracked_channel]);
  assign token_on_way = slot_of_decision
      && (phase_r == PHASE_FIFO || phase_r == PHASE_ARBITER || phase_r == PHASE_LOOKUP);

  always_comb begin
    fifo_copies = 4'(fifo_head_valid[tracked_channel] && fifo_head[tracked_channel].stamp == tracked_stamp);
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (3'(3'(slot) - fifo_rd[tracked_channel]) != 3'd0
          && 4'(3'(3'(slot) - fifo_rd[tracked_channel])) < fifo_used[tracked_channel]
          && fifo_entry[tracked_channel][slot].stamp == tracked_stamp) begin
        fifo_copies += 4'd1;
      end
    end
    stage_copies = '0;
    for (int k = 0; k < STAGES; k++) begin
      stage_copies += 4'(stage_valid[k] && names_tracked(stage_channel[k], stage_stamp[k], name_channel,
                                                         tracked_stamp));
    end
    kept_before = '0;
    for (int i = 0; i < 16; i++) begin
      kept_before += 5'(4'(i) < place_offset && record_kept[tracked_channel][4'(record_rd[tracked_channel]+4'(i))]);
    end
  end

  always_comb begin
    if (!start_r) begin
      a_written_in_order :
      assert (!written_r || (last_valid_r[tracked_channel] && last_stamp_r[tracked_channel] >= tracked_stamp));
      a_phase_written : assert (phase_r <= PHASE_LOST && (phase_r == PHASE_NONE) == !written_r);
      a_fifo_copies : assert (fifo_copies == 4'(phase_r == PHASE_FIFO));
      a_fifo_place :
      assert (phase_r != PHASE_FIFO || (ahead_r < fifo_used[tracked_channel]
          && (ahead_r == '0 ? fifo_head[tracked_channel].stamp == tracked_stamp
          : fifo_entry[tracked_channel][fifo_place].stamp == tracked_stamp)));
      a_arbiter_copy :
      assert ((arb_valid && names_tracked(arb_rec.channel, arb_rec.rec.stamp, name_channel, tracked_stamp))
          == (phase_r == PHASE_ARBITER));
      a_stage_copies : assert (stage_copies == 4'(phase_r == PHASE_LOOKUP));
      a_decided_in_phase :
      assert ((phase_r != PHASE_NONE || !decided_r) && (decided_r || phase_r == PHASE_NONE
          || phase_r == PHASE_FIFO || phase_r == PHASE_LOST));
      a_record_waits :
      assert (!written_r || decided_r || (place_offset < 4'(record_count[tracked_channel])
          && record_kept[tracked_channel][record_place_r] == (phase_r == PHASE_FIFO)));
      a_head_decision :
      assert (phase_r != PHASE_FIFO || (decided_r ? ahead_r < head_count[tracked_channel]
          && head_dec[tracked_channel][3'(head_rd[tracked_channel]+3'(ahead_r))] == decision_r
          : 5'(ahead_r) == 5'(head_count[tracked_channel]) + kept_before));
      a_arbiter_decision : assert (phase_r != PHASE_ARBITER || arb_rec.rec.dec == decision_r);
      a_out_phase : assert ((phase_r == PHASE_OUT) == (passed_r || absorbed_r));
      a_passed_as_decided : assert (!passed_r || (decided_r && !decision_r.member));
      a_absorbed_as_decided : assert (!absorbed_r || slot_of_decision);
      a_report :
      assert (!report_r || (slot_of_decision && phase_r == PHASE_LOST && !resolved_r
          && report_valid[report_port_r] && report_slot[report_port_r] == tracked_slot));
      a_lost_reported :
      assert (!(slot_of_decision && phase_r == PHASE_LOST) || report_r || resolved_r);
      a_resolved : assert (!resolved_r || (slot_of_decision && phase_r == PHASE_LOST));
      a_slot_held :
      assert (!slot_of_decision || entry_done_r || (allocated[tracked_slot]
          && channel_tokens[tracked_channel][tracked_slot] == 6'(token_on_way)
          && slot_mask[tracked_slot][tracked_channel] == absorbed_r));
      a_entry_after_arrival : assert (!entry_done_r || (slot_of_decision && (absorbed_r || resolved_r)));
      a_entry_kept :
      assert (!entry_kept_r || (entry_done_r && absorbed_r && entry_r.edge_type == EDGE_CLUSTER
          && entry_r_info.first == '0 && entry_r_info.mask[tracked_channel]));
    end
  end

  // COVERS
  always_comb begin
    if (!start_r) begin
      c_absorbed : cover (tracked_absorb);
      c_entry_written : cover (slot_of_decision && !entry_done_r && entry_write && absorbed_r);
      c_member_lost : cover (slot_of_decision && !entry_done_r && entry_write && resolved_r);
      c_entry_sent : cover (entry_kept_r && word_valid && i_word_ready && word == entry_out);
      c_entry_drained : cover (entry_drain);
    end
  end

endmodule
