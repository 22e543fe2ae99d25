// Proof wrapper of a two-channel group and the merger with a tracked hit in triggerless readout.
module tw_formal_frames #(
    parameter int INDEX_STEP = 1024
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic             [$clog2(INDEX_STEP):0] i_step,
    input logic                                   i_word_ready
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
  // at every index slot start, so the cycle-by-cycle count of the block is
  // one of its runs and a frame passes in as few as four cycles.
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
  fe_cfg_t fe_cfg;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.enable = 1'b1;
    fe_cfg.edge_mode = EMODE_LEAD_TRAIL;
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
      .i_cluster_window('0),
      .i_cluster_breaks('0),
      .i_cluster_cut   (1'b0),
      .o_cluster_formed(),
      .o_cluster_missed()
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

  // The walk selection and the readout flag only feed the time-walk unit,
  // which these proofs leave out.
  logic merger_unused;
  assign merger_unused = ^{word_walk, emit_events};

  // FIFO WRITE PORTS
  // The proof script cuts the assembler's outputs, so the records written
  // into the FIFOs are free values constrained below.
  logic [CHANNELS-1:0][1:0] wr_valid;
  fe_rec_t [CHANNELS-1:0][1:0] wr_rec;
  logic [CHANNELS-1:0][LOST_INC_W-1:0] fifo_drop;
  logic [CHANNELS-1:0] drop_wait;

  assign wr_valid[0] = u_group.g_channel[0].u_channel.rec_valid;
  assign wr_valid[1] = u_group.g_channel[1].u_channel.rec_valid;
  assign wr_rec[0] = u_group.g_channel[0].u_channel.rec;
  assign wr_rec[1] = u_group.g_channel[1].u_channel.rec;
  assign fifo_drop[0] = u_group.g_channel[0].u_channel.fifo_drop;
  assign fifo_drop[1] = u_group.g_channel[1].u_channel.fifo_drop;
  assign drop_wait[0] = u_group.g_channel[0].u_channel.drop_wait;
  assign drop_wait[1] = u_group.g_channel[1].u_channel.drop_wait;

  // TRACKED HIT
  // A hit is named by its channel, stamp and edge type, which hold their
  // start value. The stamps of the proof's depth stay below 2^16, so the
  // stamp also gives the frame.
  logic tracked_channel;
  stamp_t tracked_stamp;
  edge_e tracked_edge;
  logic [FRAME_W-1:0] tracked_frame;

  always_ff @(posedge i_clk) begin
    tracked_channel <= tracked_channel;
    tracked_stamp <= tracked_stamp;
    tracked_edge <= tracked_edge;
  end

  assign tracked_frame = FRAME_W'(tracked_stamp[STAMP_W-1:CYCLE_W]);

  function automatic logic is_tracked(input logic [CHAN_W-1:0] channel, input stamp_t stamp,
                                      input edge_e edge_type, input logic [CHAN_W-1:0] name_channel,
                                      input stamp_t name_stamp, input edge_e name_edge);
    return channel == name_channel && stamp == name_stamp && edge_type == name_edge;
  endfunction

  logic [CHAN_W-1:0] name_channel;

  assign name_channel = CHAN_W'(tracked_channel);

  // Write and FIFO drop
  logic [1:0] write_match;
  logic tracked_write;
  logic tracked_fifo_drop;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = wr_valid[tracked_channel][port]
          && is_tracked(name_channel, wr_rec[tracked_channel][port].stamp,
                        wr_rec[tracked_channel][port].edge_type, name_channel, tracked_stamp, tracked_edge);
    end
  end

  // The FIFO drops the last valid writes of a cycle.
  assign tracked_write = write_match != '0;
  assign tracked_fifo_drop = write_match[1] ? fifo_drop[tracked_channel] != '0
      : write_match[0] && fifo_drop[tracked_channel] >= LOST_INC_W'(1 + int'(wr_valid[tracked_channel][1]));

  // Age drop at the arbiter and drop at the full buffer
  logic tracked_age_drop;
  logic tracked_discard;

  assign tracked_age_drop = u_group.age_drop[tracked_channel] && u_group.head_valid[tracked_channel]
      && is_tracked(name_channel, u_group.head[tracked_channel].stamp,
                    u_group.head[tracked_channel].edge_type, name_channel, tracked_stamp, tracked_edge);
  assign tracked_discard = u_group.discard
      && is_tracked(u_group.arb_rec.channel, u_group.arb_rec.rec.stamp, u_group.arb_rec.rec.edge_type,
                    name_channel, tracked_stamp, tracked_edge);

  // Group stream
  function automatic logic word_is_tracked(input grp_word_t group_word, input grp_word_t name);
    return !group_word.marker && group_word.seq == name.seq && group_word.channel == name.channel
        && group_word.edge_type == name.edge_type && group_word.coarse == name.coarse;
  endfunction

  grp_word_t name_word;

  always_comb begin
    name_word = '0;
    name_word.seq = tracked_frame[SEQ_W-1:0];
    name_word.channel = name_channel;
    name_word.edge_type = tracked_edge;
    name_word.coarse = tracked_stamp[CYCLE_W-1:0];
  end

  logic tracked_push;
  logic frame_marker_push;
  logic tracked_taken;
  logic tracked_drain;

  assign tracked_push = u_group.u_buffer.push && word_is_tracked(u_group.u_buffer.push_word, name_word);
  assign frame_marker_push = u_group.u_buffer.push && u_group.u_buffer.push_word.marker
      && u_group.u_buffer.push_word.seq == tracked_frame[SEQ_W-1:0];
  assign tracked_taken = grp_valid && grp_ready && word_is_tracked(grp_word, name_word);
  assign tracked_drain = tracked_taken && drain_lost[tracked_channel];

  // Output stream
  hit_word_t out_hit;
  header_word_t out_header;
  logic out_take;
  logic [FRAME_W-1:0] out_frame_r;
  logic tracked_sent;
  logic frame_trailer_sent;

  assign out_hit = word;
  assign out_header = word;
  assign out_take = word_valid && i_word_ready;
  assign tracked_sent = out_take && out_hit.tag == TAG_HIT && out_frame_r == tracked_frame
      && out_hit.channel == CHAN_W'(tracked_channel) && out_hit.edge_type == tracked_edge
      && out_hit.coarse == tracked_stamp[CYCLE_W-1:0];
  assign frame_trailer_sent = out_take && out_hit.tag == TAG_TRAILER && out_frame_r == tracked_frame;

  always_ff @(posedge i_clk) begin
    if (out_take && out_header.tag == TAG_HEADER) begin
      out_frame_r <= out_header.number;
    end
  end

  // History of the tracked hit
  logic written_r;
  logic lost_r;
  logic [1:0] pushed_r;
  logic [1:0] taken_r;
  logic [1:0] sent_r;
  logic marker_pushed_r;
  logic granted_r;
  logic trailer_sent_r;
  logic header_seen_r;
  logic lost_now;

  assign lost_now = tracked_fifo_drop || tracked_age_drop || tracked_discard || tracked_drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      lost_r <= 1'b0;
      pushed_r <= '0;
      taken_r <= '0;
      sent_r <= '0;
      marker_pushed_r <= 1'b0;
      granted_r <= 1'b0;
      trailer_sent_r <= 1'b0;
      header_seen_r <= 1'b0;
    end else begin
      if (tracked_write) written_r <= 1'b1;
      if (lost_now) lost_r <= 1'b1;
      if (tracked_push && pushed_r != '1) pushed_r <= pushed_r + 2'd1;
      if (tracked_taken && taken_r != '1) taken_r <= taken_r + 2'd1;
      if (tracked_sent && sent_r != '1) sent_r <= sent_r + 2'd1;
      if (frame_marker_push) marker_pushed_r <= 1'b1;
      granted_r <= tracked_taken && !tracked_drain;
      if (frame_trailer_sent) trailer_sent_r <= 1'b1;
      if (out_take && out_header.tag == TAG_HEADER) header_seen_r <= 1'b1;
    end
  end

  // ENVIRONMENT
  // A record is written within FE_LATENCY cycles of its stamp, no stamp
  // lies before the count's start, and each FIFO is written in stamp order.
  // The tracked hit is written once at most.
  // Codes, TOT widths and table entries only travel with a hit, so they are
  // held at zero to keep the solver's load down.
  // Clustering is off, so no record waits for a cluster decision or carries
  // one, and no leading-edge flag is raised for the cluster finder.
  logic [CHANNELS-1:0][1:0] write_ok;
  logic [CHANNELS-1:0] in_order;
  stamp_t [CHANNELS-1:0] last_stamp_r;
  logic [CHANNELS-1:0] last_valid_r;

  // The last stamp written into each FIFO, for the write order
  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!i_rst_n) begin
        last_valid_r[ch] <= 1'b0;
      end else if (wr_valid[ch] != '0) begin
        last_valid_r[ch] <= 1'b1;
        last_stamp_r[ch] <= wr_valid[ch][1] ? wr_rec[ch][1].stamp : wr_rec[ch][0].stamp;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      in_order[ch] = (!wr_valid[ch][0] || !last_valid_r[ch] || wr_rec[ch][0].stamp >= last_stamp_r[ch])
          && (!wr_valid[ch][1] || !last_valid_r[ch] || wr_rec[ch][1].stamp >= last_stamp_r[ch])
          && (wr_valid[ch] != 2'b11 || wr_rec[ch][1].stamp >= wr_rec[ch][0].stamp);
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int port = 0; port < 2; port++) begin
        write_ok[ch][port] = !wr_valid[ch][port] || (wr_rec[ch][port].stamp <= count16
            && count16 - wr_rec[ch][port].stamp <= stamp_t'(FE_LATENCY)
            && wr_rec[ch][port].code == '0 && wr_rec[ch][port].tot_cycles == '0
            && wr_rec[ch][port].trail_code == '0 && !wr_rec[ch][port].enc_err
            && !wr_rec[ch][port].bypass && wr_rec[ch][port].res == RES_FULL
            && !wr_rec[ch][port].cluster && wr_rec[ch][port].dec == '0);
      end
    end
  end

  always_comb begin
    assume (i_rst_n == !start_r);
    // No record carries the cluster entry's edge type.
    assume (tracked_edge != EDGE_CLUSTER);
    assume (i_step != '0 && (STEP_W + 1)'(count_r[STEP_W-1:0]) + i_step <= (STEP_W + 1)'(INDEX_STEP));
    if (!start_r) begin
      assume (write_ok == '1);
      assume (drop_wait == '0);
      assume (u_group.lead_cluster == '0);
      assume (in_order == '1);
      assume (u_group.tot_open == '0);
      assume (write_match != 2'b11);
      if (written_r) assume (!tracked_write);
    end
  end

  // PROPERTIES
  // The hit is sent once in its frame or counted lost, never both. When its
  // frame's marker leaves the buffer, the hit is in the group stream or lost,
  // and when its frame's trailer leaves after that marker, it has been sent
  // or lost, or waits in the group stream to be drained.
  logic in_group_stream;

  assign in_group_stream = pushed_r != '0 && taken_r == '0;

  always_comb begin
    if (!start_r) begin
      a_sent_once : assert (sent_r <= 2'd1);
      a_pushed_once : assert (pushed_r <= 2'd1);
      a_not_sent_and_lost : assert (!(sent_r != '0 && lost_r));
      a_lost_counted :
      assert (!(tracked_fifo_drop || tracked_age_drop || tracked_discard)
          || lost_inc[tracked_channel] != '0);
      a_taken_sent_or_drained :
      assert (!granted_r || (word_valid && out_hit.tag == TAG_HIT && out_hit.channel == name_channel
          && out_hit.edge_type == tracked_edge && out_hit.coarse == tracked_stamp[CYCLE_W-1:0]));
      a_no_write_after_marker : assert (!(tracked_write && marker_pushed_r));
      a_read_by_marker :
      assert (!(frame_marker_push && written_r) || pushed_r != '0 || lost_r || lost_now);
      a_sent_by_trailer :
      assert (!(frame_trailer_sent && written_r && marker_pushed_r) || sent_r != '0 || lost_r
          || in_group_stream);
      a_frames_in_order : assert (!(out_take && out_header.tag == TAG_HEADER && header_seen_r)
          || out_header.number == out_frame_r + FRAME_W'(1));
    end
  end

endmodule
