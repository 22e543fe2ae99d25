// Top level of the TDC back end: channel groups and the shared units.
module tw_tdc #(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_TAPS = 384
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_test_mode,
    // APB4
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [                     11:0] i_paddr,
    input  logic [                     31:0] i_pwdata,
    input  logic [                      3:0] i_pstrb,
    input  logic [                      2:0] i_pprot,
    output logic [                     31:0] o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    // delay-line macro
    input  logic [NUM_CHANNELS*NUM_TAPS-1:0] i_tdl_snapshot,
    input  logic [         NUM_CHANNELS-1:0] i_tdl_activity,
    output logic [         NUM_CHANNELS-1:0] o_tdl_enable,
    output logic                             o_tdl_half_res,
    // trigger
    input  logic                             i_trigger,
    output logic                             o_coinc,
    // AXI4-Stream
    output logic [                     63:0] o_axis_tdata,
    output logic                             o_axis_tvalid,
    output logic                             o_axis_tlast,
    input  logic                             i_axis_tready,
    output logic                             o_irq
);

  import tw_pkg::*;

  localparam int GROUP_SIZE = (NUM_CHANNELS < GROUP_CHANNELS) ? NUM_CHANNELS : GROUP_CHANNELS;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_SIZE;
  localparam int LOSS_SUM_W = $clog2(NUM_CHANNELS * (2 ** LOST_W - 1) + 1);
  localparam int WALK_ADDR_W = $clog2(NUM_CHANNELS * WALK_SEGMENTS);
  localparam int CLUSTER_COUNT_W = 3;  // clusters of one group and step
  localparam int CLUSTER_TOTAL_W = 6;  // clusters of all groups in one step

  // TIME BASE
  logic [COUNT_W-1:0] count;
  logic frame_last;

  tw_coarse_timer u_timer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (i_test_mode),
      .o_count     (count),
      .o_frame_last(frame_last)
  );

  // REGISTERS
  cfg_t cfg;
  logic [NUM_CHANNELS-1:0][LOST_W-1:0] lost_inc_r;
  logic [NUM_CHANNELS-1:0] enc_err;
  logic trig_seen;
  logic [CHAN_W-1:0] cal_channel;
  logic [1:0] cal_state;
  logic cal_abandon;
  logic table_swap;
  logic [NUM_CHANNELS-1:0] gated;
  logic trig_lost;
  logic switch_room;
  coinc_cfg_t coinc_cfg;
  logic coinc_found;
  cluster_cfg_t cluster_cfg;
  logic cfg_change;
  logic [CLUSTER_TOTAL_W-1:0] cluster_formed;
  logic [CLUSTER_TOTAL_W-1:0] cluster_missed;
  logic [WALK_BANKS-1:0] walk_busy;
  logic walk_clearing;
  walk_ctrl_t [WALK_BANKS-1:0] walk_ctrl;
  logic [WALK_BANKS-1:0] walk_host_en;
  logic [WALK_BANKS-1:0] walk_host_we;
  logic [WALK_BANKS-1:0][WALK_ADDR_W-1:0] walk_host_addr;
  walk_seg_t [WALK_BANKS-1:0] walk_host_wdata;
  walk_seg_t [WALK_BANKS-1:0] walk_host_rdata;

  tw_apb_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .i_frame_last  (frame_last),
      .i_frame_number(count[COUNT_W-1:CYCLE_W]),
      .i_switch_room (switch_room),
      .o_cfg         (cfg),
      .o_coinc_cfg   (coinc_cfg),
      .o_cluster_cfg (cluster_cfg),
      .o_cfg_change  (cfg_change),
      .i_lost_inc    (lost_inc_r),
      .i_enc_err     (enc_err),
      .i_trig_seen   (trig_seen),
      .i_trig_lost   (trig_lost),
      .i_coinc_found (coinc_found),
      .i_cluster_formed(cluster_formed),
      .i_cluster_missed(cluster_missed),
      .i_cal_channel (cal_channel),
      .i_cal_state   (cal_state),
      .i_cal_abandon (cal_abandon),
      .i_table_swap  (table_swap),
      .i_gated       (gated),
      .o_irq         (o_irq),
      .i_walk_busy    (walk_busy),
      .i_walk_clearing(walk_clearing),
      .o_walk_ctrl    (walk_ctrl),
      .o_walk_en      (walk_host_en),
      .o_walk_we      (walk_host_we),
      .o_walk_addr    (walk_host_addr),
      .o_walk_wdata   (walk_host_wdata),
      .i_walk_rdata   (walk_host_rdata)
  );

  // LINE CONTROL
  // The active configuration is a register that loads at the boundary, so
  // the line enables change at the boundary itself.
  assign o_tdl_enable   = cfg.ch_en[NUM_CHANNELS-1:0];
  assign o_tdl_half_res = (cfg.res == RES_HALF);

  // FRONT-END CONFIGURATION
  // Each group delays the shared fields once and the enables per channel, so
  // that the configuration travels with the snapshots.
  fe_cfg_t fe_cfg;

  assign fe_cfg = '{
          enable: 1'b0,
          edge_mode: cfg.edge_mode,
          res: cfg.res,
          bypass: (cfg.cal_mode == CAL_BYPASS),
          tot_max: cfg.tot_max,
          tdl_span: cfg.tdl_span,
          walk: cfg.walk,
          cluster: cluster_cfg.enable
      };

  // CLUSTER STEP SETTING
  // The cut reaches every finder in the cycle that steps the last edge cycle
  // of the old frame, and the window and breaks of the active copy take over
  // from the step after it. The cut follows every boundary at which any set
  // changed, so that no cluster spans a change of configuration.
  localparam int CUT_DELAY = CLUSTER_STEP_LAG - 1;  // boundary to the cut

  logic [CUT_DELAY-1:0] cut_delay_r;  // bit i: a change i + 1 cycles ago
  logic cluster_cut;
  logic [CLUSTER_WINDOW_W-1:0] step_window_r;
  logic [NUM_CHANNELS-1:0] step_breaks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_delay_r <= '0;
    end else if (cfg_change || cut_delay_r != '0) begin
      cut_delay_r <= {cut_delay_r[CUT_DELAY-2:0], cfg_change};
    end
  end

  assign cluster_cut = cut_delay_r[CUT_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_window_r <= '0;
      step_breaks_r <= '0;
    end else if (cluster_cut) begin
      step_window_r <= cluster_cfg.window;
      step_breaks_r <= cluster_cfg.breaks[NUM_CHANNELS-1:0];
    end
  end

  // COINCIDENCE TRIGGER
  lead_flags_t [NUM_CHANNELS-1:0] lead;
  logic coinc_on;
  logic internal_trigger;

  assign coinc_on = (coinc_cfg.source == SOURCE_COINCIDENCE) || (coinc_cfg.source == SOURCE_EITHER);

  tw_coinc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_coinc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_lead     (lead),
      .i_cfg      (coinc_cfg),
      .o_trigger  (internal_trigger),
      .o_found    (coinc_found),
      .o_coinc    (o_coinc)
  );

  // TRIGGER AND READOUT QUEUE
  localparam int CLOSE_PORT = NUM_GROUPS;
  localparam int EMIT_PORT = NUM_GROUPS + 1;

  logic [NUM_GROUPS+1:0] item_valid;
  item_t [NUM_GROUPS+1:0] item;
  logic [NUM_GROUPS+1:0] item_pop;
  logic [NUM_GROUPS-1:0] stale_valid;
  logic [BUF_STAMP_W-1:0] stale_stamp;
  logic window_valid;
  logic [BUF_STAMP_W-1:0] window_start;
  logic [BUF_STAMP_W-1:0] window_stop;
  readout_e record_readout;
  logic [STAMP_W-1:0] switch_stamp;
  logic switch_recent;
  logic [EVENT_W-1:0] next_number;
  logic queue_empty;

  tw_trigger #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_trigger (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_count        (count),
      .i_trigger      (i_trigger),
      .i_internal     (internal_trigger),
      .i_readout      (cfg.readout),
      .i_source       (coinc_cfg.source),
      .i_trig_lat     (cfg.trig_lat),
      .i_trig_win     (cfg.trig_win),
      .o_trig_seen    (trig_seen),
      .o_trig_lost    (trig_lost),
      .o_item_valid   (item_valid),
      .o_item         (item),
      .i_item_pop     (item_pop),
      .o_stale_valid  (stale_valid),
      .o_stale_stamp  (stale_stamp),
      .o_window_valid (window_valid),
      .o_window_start (window_start),
      .o_window_stop  (window_stop),
      .o_readout      (record_readout),
      .o_switch_stamp (switch_stamp),
      .o_switch_recent(switch_recent),
      .o_switch_room  (switch_room),
      .o_next_number  (next_number),
      .o_queue_empty  (queue_empty)
  );

  // GROUPS
  tbl_req_t [NUM_GROUPS-1:0] tbl_req;
  tbl_rsp_t [NUM_GROUPS-1:0] tbl_rsp;
  logic [NUM_GROUPS-1:0] grp_valid;
  grp_word_t [NUM_GROUPS-1:0] grp_word;
  logic [NUM_GROUPS-1:0] grp_ready;
  logic [NUM_CHANNELS-1:0][LOST_W-1:0] group_lost;
  logic [NUM_GROUPS-1:0] snoop_valid;
  logic [NUM_GROUPS-1:0][CHAN_W-1:0] snoop_channel;
  logic [NUM_GROUPS-1:0][CODE_W-1:0] snoop_code;
  res_e [NUM_GROUPS-1:0] snoop_res;
  logic [NUM_GROUPS-1:0][CLUSTER_COUNT_W-1:0] group_formed;
  logic [NUM_GROUPS-1:0][CLUSTER_COUNT_W-1:0] group_missed;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int FIRST = group * GROUP_SIZE;

    tw_group #(
        .NUM_TAPS     (NUM_TAPS),
        .CHANNELS     (GROUP_SIZE),
        .FIRST_CHANNEL(FIRST)
    ) u_group (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_test_mode    (i_test_mode),
        .i_count        (count),
        .i_snapshot     (i_tdl_snapshot[FIRST*NUM_TAPS+:GROUP_SIZE*NUM_TAPS]),
        .i_activity     (i_tdl_activity[FIRST+:GROUP_SIZE]),
        .i_fe_cfg       (fe_cfg),
        .i_ch_en        (cfg.ch_en[FIRST+:GROUP_SIZE]),
        .i_idle_gate    (cfg.idle_gate),
        .i_idle_cycles  (cfg.idle_cycles),
        .o_tbl_req      (tbl_req[group]),
        .i_tbl_rsp      (tbl_rsp[group]),
        .o_word_valid   (grp_valid[group]),
        .o_word         (grp_word[group]),
        .i_word_ready   (grp_ready[group]),
        .i_item_valid   (item_valid[group]),
        .i_item         (item[group]),
        .o_item_pop     (item_pop[group]),
        .i_stale_valid  (stale_valid[group]),
        .i_stale_stamp  (stale_stamp),
        .i_window_valid (window_valid),
        .i_window_start (window_start),
        .i_window_stop  (window_stop),
        .i_readout      (record_readout),
        .i_switch_stamp (switch_stamp),
        .i_switch_recent(switch_recent),
        .o_lost_inc     (group_lost[FIRST+:GROUP_SIZE]),
        .o_enc_err      (enc_err[FIRST+:GROUP_SIZE]),
        .o_gated        (gated[FIRST+:GROUP_SIZE]),
        .o_snoop_valid  (snoop_valid[group]),
        .o_snoop_channel(snoop_channel[group]),
        .o_snoop_code   (snoop_code[group]),
        .o_snoop_res    (snoop_res[group]),
        .i_coinc_on     (coinc_on),
        .o_lead         (lead[FIRST+:GROUP_SIZE]),
        .i_cluster_window(step_window_r),
        .i_cluster_breaks(step_breaks_r[FIRST+:GROUP_SIZE]),
        .i_cluster_cut   (cluster_cut),
        .o_cluster_formed(group_formed[group]),
        .o_cluster_missed(group_missed[group])
    );
  end

  // CLUSTER COUNTS
  // The groups' counts are registered here and summed over the groups in
  // the next stage, so the register block adds a registered sum. Both banks
  // load only while they or their inputs are nonzero.
  logic [NUM_GROUPS-1:0][CLUSTER_COUNT_W-1:0] group_formed_r;
  logic [NUM_GROUPS-1:0][CLUSTER_COUNT_W-1:0] group_missed_r;
  logic [CLUSTER_TOTAL_W-1:0] formed_sum;
  logic [CLUSTER_TOTAL_W-1:0] missed_sum;
  logic [CLUSTER_TOTAL_W-1:0] formed_sum_r;
  logic [CLUSTER_TOTAL_W-1:0] missed_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_formed_r <= '0;
      group_missed_r <= '0;
    end else if (group_formed != '0 || group_missed != '0 || group_formed_r != '0
                 || group_missed_r != '0) begin
      group_formed_r <= group_formed;
      group_missed_r <= group_missed;
    end
  end

  always_comb begin
    formed_sum = '0;
    missed_sum = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      formed_sum += CLUSTER_TOTAL_W'(group_formed_r[group]);
      missed_sum += CLUSTER_TOTAL_W'(group_missed_r[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      formed_sum_r <= '0;
      missed_sum_r <= '0;
    end else if (formed_sum != '0 || missed_sum != '0 || formed_sum_r != '0
                 || missed_sum_r != '0) begin
      formed_sum_r <= formed_sum;
      missed_sum_r <= missed_sum;
    end
  end

  assign cluster_formed = formed_sum_r;
  assign cluster_missed = missed_sum_r;

  // CODE-DENSITY ENGINE
  logic cal_wr_en;
  logic [TABLE_ADDR_W-1:0] cal_wr_addr;
  logic [TABLE_DATA_W-1:0] cal_wr_data;
  logic cal_swap;
  logic [CHAN_W-1:0] cal_swap_channel;
  logic cal_invalidate;
  logic spare_ready;

  tw_cd_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_TAPS    (NUM_TAPS)
  ) u_cd_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_cal_mode     (cfg.cal_mode),
      .i_hits_log2    (cfg.hits_log2),
      .i_cal_timeout  (cfg.cal_timeout),
      .i_ch_en        (cfg.ch_en[NUM_CHANNELS-1:0]),
      .i_res          (cfg.res),
      .i_snoop_valid  (snoop_valid),
      .i_snoop_channel(snoop_channel),
      .i_snoop_code   (snoop_code),
      .i_snoop_res    (snoop_res),
      .o_wr_en        (cal_wr_en),
      .o_wr_addr      (cal_wr_addr),
      .o_wr_data      (cal_wr_data),
      .o_swap         (cal_swap),
      .o_swap_channel (cal_swap_channel),
      .i_spare_ready  (spare_ready),
      .o_invalidate   (cal_invalidate),
      .o_channel      (cal_channel),
      .o_state        (cal_state),
      .o_abandon      (cal_abandon),
      .o_table_swap   (table_swap)
  );

  // TABLE STORE
  logic [NUM_CHANNELS-1:0] table_valid;

  tw_table_store #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_tables (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req             (tbl_req),
      .o_rsp             (tbl_rsp),
      .i_cal_wr_en       (cal_wr_en),
      .i_cal_wr_addr     (cal_wr_addr),
      .i_cal_wr_data     (cal_wr_data),
      .i_cal_swap        (cal_swap),
      .i_cal_swap_channel(cal_swap_channel),
      .o_spare_ready     (spare_ready),
      .i_invalidate      (cal_invalidate),
      .o_table_valid     (table_valid)
  );

  // MERGER
  logic merge_valid;
  logic [WORD_W-1:0] merge_word;
  walk_sel_t merge_walk;
  logic merge_ready;
  logic emit_events;
  logic [NUM_CHANNELS-1:0] drain_lost;

  tw_frame_merger #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_merger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count           (count),
      .i_grp_valid       (grp_valid),
      .i_grp_word        (grp_word),
      .o_grp_ready       (grp_ready),
      .o_word_valid      (merge_valid),
      .o_word            (merge_word),
      .o_word_walk       (merge_walk),
      .i_word_ready      (merge_ready),
      .o_emit_events     (emit_events),
      .o_drain_lost      (drain_lost),
      .i_close_item_valid(item_valid[CLOSE_PORT]),
      .i_close_item      (item[CLOSE_PORT]),
      .o_close_item_pop  (item_pop[CLOSE_PORT]),
      .i_emit_item_valid (item_valid[EMIT_PORT]),
      .i_emit_item       (item[EMIT_PORT]),
      .o_emit_item_pop   (item_pop[EMIT_PORT])
  );

  // LOSS ACCOUNTING
  // The increments settle late, after the arbiters' age checks and the
  // merger's drains, so they are registered once here for both the register
  // block and the loss sum.
  logic [NUM_CHANNELS-1:0][LOST_W-1:0] lost_inc_nxt;
  logic [LOSS_SUM_W-1:0] lost_sum;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_lost
    assign lost_inc_nxt[channel] = group_lost[channel] + LOST_W'(drain_lost[channel]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_inc_r <= '0;
    end else begin
      lost_inc_r <= lost_inc_nxt;
    end
  end

  tw_loss_sum #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SUM_W       (LOSS_SUM_W)
  ) u_loss_sum (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_lost_inc(lost_inc_r),
      .o_sum     (lost_sum)
  );

  // TIME-WALK CORRECTION
  logic walk_valid;
  logic [WORD_W-1:0] walk_word;
  logic walk_ready;

  tw_walk #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word_valid(merge_valid),
      .i_word      (merge_word),
      .i_word_walk (merge_walk.walk),
      .i_word_bank (merge_walk.bank),
      .o_word_ready(merge_ready),
      .o_word_valid(walk_valid),
      .o_word      (walk_word),
      .i_word_ready(walk_ready),
      .i_walk_ctrl (walk_ctrl),
      .i_host_en   (walk_host_en),
      .i_host_we   (walk_host_we),
      .i_host_addr (walk_host_addr),
      .i_host_wdata(walk_host_wdata),
      .o_host_rdata(walk_host_rdata),
      .o_clearing  (walk_clearing)
  );

  tw_walk_busy u_walk_busy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame      (count[COUNT_W-1:CYCLE_W]),
      .i_bank       (cfg.walk.bank),
      .i_clearing   (walk_clearing),
      .i_word_accept(merge_valid && merge_ready),
      .i_word       (merge_word),
      .i_next_number(next_number),
      .i_queue_empty(queue_empty),
      .i_emit_events(emit_events),
      .o_busy       (walk_busy)
  );

  // FORMATTER
  tw_formatter #(
      .SUM_W(LOSS_SUM_W)
  ) u_formatter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word_valid (walk_valid),
      .i_word       (walk_word),
      .o_word_ready (walk_ready),
      .i_lost_inc   (lost_sum),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tvalid(o_axis_tvalid),
      .o_axis_tlast (o_axis_tlast),
      .i_axis_tready(i_axis_tready)
  );

  // UNUSED
  logic unused;
  assign unused = ^{table_valid, cfg, cluster_cfg};

  // ASSERTIONS
  a_cut_after_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cluster_cut |-> $past(cfg_change, CUT_DELAY) && count[CYCLE_W-1:0] == CYCLE_W'(CUT_DELAY));

  a_step_setting_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !($stable(
      step_window_r
  ) && $stable(
      step_breaks_r
  )) |-> $past(
      cluster_cut
  ));

endmodule
