// Binds the test plan's cover points into the block's units.
bind tw_channel tw_cover_channel #(
    .NUM_TAPS(NUM_TAPS)
) u_cover (
    .i_clk(i_clk_front),
    .i_clk_fifo(i_clk_fifo),
    .i_rst_n(i_rst_n),
    .i_snapshot(i_snapshot),
    .i_enabled(i_cfg.enable),
    .i_enc(enc),
    .i_rec_valid(rec_valid),
    .i_rec(rec),
    .i_fifo_drop(fifo_drop),
    .i_enc_err(o_enc_err)
);

bind tw_edge_assembler tw_cover_assembler u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_late({edge_c[1].valid && edge_c[1].late, edge_c[0].valid && edge_c[0].late})
);

bind tw_power_ctrl tw_cover_power #(
    .CHANNELS(CHANNELS)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_open(channel_open),
    .i_activity(i_activity)
);

bind tw_frame_merger tw_cover_merger u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_close_now(close_now),
    .i_close_event(close_event),
    .i_frame_deadline(frame_deadline),
    .i_event_deadline(event_deadline),
    .i_markers_done(markers_done)
);

bind tw_tdc tw_cover_top #(
    .NUM_GROUPS(NUM_GROUPS)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_grp_valid(grp_valid),
    .i_snoop_valid(snoop_valid),
    .i_event_valid(item_pop[0]),
    .i_event(item[0]),
    .i_trig_lost(trig_lost),
    .i_cal_swap(cal_swap),
    .i_req(tbl_req),
    .i_cal_abandon(cal_abandon)
);
