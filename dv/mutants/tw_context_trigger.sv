// Trigger unit counted by the coarse timer, as the top level connects it.
module tw_context_trigger #(
    parameter int NUM_GROUPS = 1,
    parameter int CONSUMERS  = NUM_GROUPS + 2
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_trigger,
    input  logic                                       i_internal,
    input  tw_pkg::source_e                            i_source,
    input  tw_pkg::readout_e                           i_readout,
    input  logic             [ tw_pkg::TRIG_LAT_W-1:0] i_trig_lat,
    input  logic             [ tw_pkg::TRIG_WIN_W-1:0] i_trig_win,
    output logic                                       o_trig_seen,
    output logic                                       o_trig_lost,
    output logic             [          CONSUMERS-1:0] o_item_valid,
    output tw_pkg::item_t    [          CONSUMERS-1:0] o_item,
    input  logic             [          CONSUMERS-1:0] i_item_pop,
    output logic             [         NUM_GROUPS-1:0] o_stale_valid,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_stale_stamp,
    output logic                                       o_window_valid,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_window_start,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_window_stop,
    output tw_pkg::readout_e                           o_readout,
    output logic             [    tw_pkg::STAMP_W-1:0] o_switch_stamp,
    output logic                                       o_switch_recent
);

  logic [tw_pkg::COUNT_W-1:0] count;

  tw_coarse_timer u_timer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (1'b0),
      .o_count     (count),
      .o_frame_last()
  );

  tw_trigger #(
      .NUM_GROUPS(NUM_GROUPS),
      .CONSUMERS (CONSUMERS)
  ) u_trigger (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (1'b0),
      .i_count        (count),
      .i_trigger      (i_trigger),
      .i_internal     (i_internal),
      .i_source       (i_source),
      .i_readout      (i_readout),
      .i_trig_lat     (i_trig_lat),
      .i_trig_win     (i_trig_win),
      .o_trig_seen    (o_trig_seen),
      .o_trig_lost    (o_trig_lost),
      .o_item_valid   (o_item_valid),
      .o_item         (o_item),
      .i_item_pop     (i_item_pop),
      .o_stale_valid  (o_stale_valid),
      .o_stale_stamp  (o_stale_stamp),
      .o_window_valid (o_window_valid),
      .o_window_start (o_window_start),
      .o_window_stop  (o_window_stop),
      .o_readout      (o_readout),
      .o_switch_stamp (o_switch_stamp),
      .o_switch_recent(o_switch_recent),
      .o_switch_room  ()
  );

endmodule
