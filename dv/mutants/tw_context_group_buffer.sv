// Group buffer fed by the coarse timer, the trigger unit and a gated write clock.
module tw_context_group_buffer (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_write_enable,
    // trigger unit
    input  logic                                        i_trigger,
    input  logic                                        i_internal,
    input  tw_pkg::source_e                             i_source,
    input  tw_pkg::readout_e                            i_readout,
    input  logic              [ tw_pkg::TRIG_LAT_W-1:0] i_trig_lat,
    input  logic              [ tw_pkg::TRIG_WIN_W-1:0] i_trig_win,
    input  logic              [                    2:0] i_trigger_pop,
    // group buffer
    input  logic                                        i_hit_valid,
    input  tw_pkg::conv_hit_t                           i_hit,
    output logic                                        o_ready,
    output logic                                        o_write_busy,
    input  logic              [                    2:0] i_held,
    input  logic              [    tw_pkg::STAMP_W-1:0] i_oldest_stamp,
    output logic                                        o_word_valid,
    output tw_pkg::grp_word_t                           o_word,
    input  logic                                        i_word_ready,
    input  logic                                        i_item_valid,
    input  tw_pkg::item_t                               i_item,
    output logic                                        o_item_pop,
    input  logic                                        i_stale_valid,
    input  logic              [tw_pkg::BUF_STAMP_W-1:0] i_stale_stamp,
    output logic                                        o_blocked,
    output logic              [    tw_pkg::STAMP_W-1:0] o_blocked_stop
);

  logic [tw_pkg::COUNT_W-1:0] count;
  logic frame_last;
  logic write_clk;
  logic window_valid;
  logic [tw_pkg::BUF_STAMP_W-1:0] window_start;
  logic [tw_pkg::BUF_STAMP_W-1:0] window_stop;

  tw_coarse_timer u_timer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (1'b0),
      .o_count     (count),
      .o_frame_last(frame_last)
  );

  // READOUT MODE
  // The register block resets the active readout to TRIGGERLESS and applies
  // a new one only at the edge after a frame's last cycle, so the free input
  // is held to that here. The assumption belongs to this context alone.
  logic             reset_seen_r;
  logic             frame_last_r;
  tw_pkg::readout_e readout_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= !i_rst_n;
    frame_last_r <= i_rst_n && frame_last;
    readout_r    <= i_readout;
  end

  always_comb begin
    if (reset_seen_r) begin
      assume (i_readout == tw_pkg::READOUT_TRIGGERLESS);
    end else if (!frame_last_r) begin
      assume (i_readout == readout_r);
    end
  end

  tw_trigger #(
      .NUM_GROUPS(1)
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
      .o_trig_seen    (),
      .o_trig_lost    (),
      .o_item_valid   (),
      .o_item         (),
      .i_item_pop     (i_trigger_pop),
      .o_stale_valid  (),
      .o_stale_stamp  (),
      .o_window_valid (window_valid),
      .o_window_start (window_start),
      .o_window_stop  (window_stop),
      .o_readout      (),
      .o_switch_stamp (),
      .o_switch_recent(),
      .o_switch_room  ()
  );

  tw_clock_gate u_write_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(1'b0),
      .i_enable   (i_write_enable),
      .o_clk      (write_clk)
  );

  tw_group_buffer u_buffer (
      .i_clk         (i_clk),
      .i_clk_write   (write_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (1'b0),
      .i_count       (count),
      .i_hit_valid   (i_hit_valid),
      .i_hit         (i_hit),
      .o_ready       (o_ready),
      .o_write_busy  (o_write_busy),
      .i_held        (i_held),
      .i_oldest_stamp(i_oldest_stamp),
      .o_word_valid  (o_word_valid),
      .o_word        (o_word),
      .i_word_ready  (i_word_ready),
      .i_item_valid  (i_item_valid),
      .i_item        (i_item),
      .o_item_pop    (o_item_pop),
      .i_stale_valid (i_stale_valid),
      .i_stale_stamp (i_stale_stamp),
      .i_window_valid(window_valid),
      .i_window_start(window_start),
      .i_window_stop (window_stop),
      .o_blocked     (o_blocked),
      .o_blocked_stop(o_blocked_stop)
  );

endmodule
