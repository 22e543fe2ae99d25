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
