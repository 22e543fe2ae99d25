bind tw_chan_fifo tw_fifo_checker u_fifo_checker (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (i_wr_valid),
    .i_wr_rec    (i_wr_rec),
    .o_head_valid(o_head_valid),
    .o_head      (o_head),
    .i_pop       (i_pop),
    .o_drop_count(o_drop_count)
);

bind tw_group_arbiter tw_arbiter_checker #(
    .CHANNELS     (CHANNELS),
    .FIRST_CHANNEL(FIRST_CHANNEL)
) u_arbiter_checker (
    .i_clk_gated (i_clk_gated),
    .i_rst_n     (i_rst_n),
    .i_head_valid(i_head_valid),
    .i_head      (i_head),
    .i_head_ready(i_head_ready),
    .o_pop       (o_pop),
    .o_age_drop  (o_age_drop),
    .o_rec_valid (o_rec_valid),
    .o_rec       (o_rec),
    .i_rec_ready (i_rec_ready)
);

bind tw_table_store tw_table_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_GROUPS  (NUM_GROUPS)
) u_table_checker (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_req             (i_req),
    .o_rsp             (o_rsp),
    .i_cal_wr_en       (i_cal_wr_en),
    .i_cal_wr_addr     (i_cal_wr_addr),
    .i_cal_wr_data     (i_cal_wr_data),
    .i_cal_swap        (i_cal_swap),
    .i_cal_swap_channel(i_cal_swap_channel),
    .i_invalidate      (i_invalidate),
    .o_table_valid     (o_table_valid)
);

bind tw_cd_engine tw_table_order_checker u_table_order_checker (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .o_wr_en  (o_wr_en),
    .o_wr_addr(o_wr_addr),
    .o_wr_data(o_wr_data)
);

bind tw_frame_merger tw_event_checker u_event_checker (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_close_item_valid(i_close_item_valid),
    .i_close_item      (i_close_item),
    .o_close_item_pop  (o_close_item_pop)
);

bind tw_power_ctrl tw_power_checker #(
    .CHANNELS(CHANNELS)
) u_power_checker (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_test_mode (i_test_mode),
    .i_ch_en     (i_ch_en),
    .i_activity  (i_activity),
    .i_tot_open  (i_tot_open),
    .channel_open(channel_open)
);

bind tw_tdc tw_frames_checker #(
    .CHANNEL(0)
) u_frames_checker_0 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[0].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[0].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[0].u_channel.fifo_drop),
    .i_head_valid   (g_group[0].u_group.head_valid[0]),
    .i_head         (g_group[0].u_group.head[0]),
    .i_age_drop     (g_group[0].u_group.age_drop[0]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[0]),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[0]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word),
    .i_word_ready   (merge_ready)
);

bind tw_tdc tw_frames_checker #(
    .CHANNEL(1)
) u_frames_checker_1 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[1].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[1].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[1].u_channel.fifo_drop),
    .i_head_valid   (g_group[0].u_group.head_valid[1]),
    .i_head         (g_group[0].u_group.head[1]),
    .i_age_drop     (g_group[0].u_group.age_drop[1]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[1]),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[1]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word),
    .i_word_ready   (merge_ready)
);

bind tw_tdc tw_events_checker #(
    .CHANNEL(0)
) u_events_checker_0 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[0].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[0].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[0].u_channel.fifo_drop),
    .i_head_valid   (g_group[0].u_group.head_valid[0]),
    .i_head         (g_group[0].u_group.head[0]),
    .i_age_drop     (g_group[0].u_group.age_drop[0]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[0]),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_stamp   (g_group[0].u_group.u_buffer.rd1_hit_r.stamp),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_stop    (g_group[0].u_group.u_buffer.rd1_r.req.stop),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[0]),
    .i_send_trailer (u_merger.send_trailer),
    .i_emit_seq     (u_merger.emit_seq_r[tw_pkg::SEQ_W-1:0]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word)
);

bind tw_tdc tw_events_checker #(
    .CHANNEL(1)
) u_events_checker_1 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[1].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[1].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[1].u_channel.fifo_drop),
    .i_head_valid   (g_group[0].u_group.head_valid[1]),
    .i_head         (g_group[0].u_group.head[1]),
    .i_age_drop     (g_group[0].u_group.age_drop[1]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[1]),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_stamp   (g_group[0].u_group.u_buffer.rd1_hit_r.stamp),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_stop    (g_group[0].u_group.u_buffer.rd1_r.req.stop),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[1]),
    .i_send_trailer (u_merger.send_trailer),
    .i_emit_seq     (u_merger.emit_seq_r[tw_pkg::SEQ_W-1:0]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word)
);

bind tw_coinc tw_coinc_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_coinc_checker (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_lead   (i_lead),
    .i_cfg    (i_cfg),
    .o_trigger(o_trigger),
    .o_found  (o_found),
    .o_coinc  (o_coinc)
);

bind tw_tdc tw_walk_bank_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_walk_bank_checker (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_count      (count),
    .i_bank       (cfg.walk.bank),
    .i_busy       (walk_busy),
    .i_clearing   (walk_clearing),
    .i_next_number(next_number),
    .i_queue_empty(queue_empty),
    .i_emit_events(emit_events),
    .i_word_valid (merge_valid),
    .i_word       (merge_word),
    .i_word_walk  (merge_walk.walk),
    .i_word_bank  (merge_walk.bank),
    .i_word_ready (merge_ready),
    .i_hit_read   (u_walk.hit_read),
    .i_host_en    (walk_host_en),
    .i_host_we    (walk_host_we),
    .i_walk_ctrl  (walk_ctrl)
);

bind tw_tdc tw_cluster_checker #(
    .CHANNEL(0)
) u_cluster_checker_0 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[0].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[0].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[0].u_channel.fifo_drop),
    .i_record_wr    (g_group[0].u_group.g_channel[0].u_channel.u_match.record_wr_r),
    .i_record_rd    (g_group[0].u_group.g_channel[0].u_channel.u_match.record_rd_r),
    .i_pair         (g_group[0].u_group.g_channel[0].u_channel.u_match.pair),
    .i_pair_kept    (g_group[0].u_group.g_channel[0].u_channel.u_match.pair_kept),
    .i_pair_dec     (g_group[0].u_group.g_channel[0].u_channel.u_match.pair_dec),
    .i_head_valid   (g_group[0].u_group.head_valid[0]),
    .i_head         (g_group[0].u_group.head[0]),
    .i_age_drop     (g_group[0].u_group.age_drop[0]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[0]),
    .i_hit_valid    (g_group[0].u_group.hit_valid),
    .i_hit          (g_group[0].u_group.hit),
    .i_write_slot   (g_group[0].u_group.u_accumulator.write_slot),
    .i_release_slot (g_group[0].u_group.u_accumulator.release_slot),
    .i_entry        (g_group[0].u_group.acc_hit),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[0]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word),
    .i_word_ready   (merge_ready)
);

bind tw_tdc tw_cluster_checker #(
    .CHANNEL(1)
) u_cluster_checker_1 (
    .i_clk          (i_clk),
    .i_clk_group    (g_group[0].u_group.group_clk),
    .i_rst_n        (i_rst_n),
    .i_count        (count),
    .i_readout      (record_readout),
    .i_switch_recent(switch_recent),
    .i_switch_stamp (switch_stamp),
    .i_wr_valid     (g_group[0].u_group.g_channel[1].u_channel.rec_valid),
    .i_wr_rec       (g_group[0].u_group.g_channel[1].u_channel.rec),
    .i_fifo_drop    (g_group[0].u_group.g_channel[1].u_channel.fifo_drop),
    .i_record_wr    (g_group[0].u_group.g_channel[1].u_channel.u_match.record_wr_r),
    .i_record_rd    (g_group[0].u_group.g_channel[1].u_channel.u_match.record_rd_r),
    .i_pair         (g_group[0].u_group.g_channel[1].u_channel.u_match.pair),
    .i_pair_kept    (g_group[0].u_group.g_channel[1].u_channel.u_match.pair_kept),
    .i_pair_dec     (g_group[0].u_group.g_channel[1].u_channel.u_match.pair_dec),
    .i_head_valid   (g_group[0].u_group.head_valid[1]),
    .i_head         (g_group[0].u_group.head[1]),
    .i_age_drop     (g_group[0].u_group.age_drop[1]),
    .i_discard      (g_group[0].u_group.discard),
    .i_arb_rec      (g_group[0].u_group.arb_rec),
    .i_lost_inc     (g_group[0].u_group.o_lost_inc[1]),
    .i_hit_valid    (g_group[0].u_group.hit_valid),
    .i_hit          (g_group[0].u_group.hit),
    .i_write_slot   (g_group[0].u_group.u_accumulator.write_slot),
    .i_release_slot (g_group[0].u_group.u_accumulator.release_slot),
    .i_entry        (g_group[0].u_group.acc_hit),
    .i_push         (g_group[0].u_group.u_buffer.push),
    .i_push_word    (g_group[0].u_group.u_buffer.push_word),
    .i_push_start   (g_group[0].u_group.u_buffer.rd1_r.req.start),
    .i_push_window  (g_group[0].u_group.u_buffer.rd1_r.req.kind),
    .i_grp_valid    (grp_valid[0]),
    .i_grp_word     (grp_word[0]),
    .i_grp_ready    (grp_ready[0]),
    .i_drain_hit    (u_merger.drain_hit[0]),
    .i_drain_lost   (drain_lost[1]),
    .i_word_valid   (merge_valid),
    .i_word         (merge_word),
    .i_word_ready   (merge_ready)
);
