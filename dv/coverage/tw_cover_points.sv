// Cover points of the test plan, bound into the block by tw_cover_binds.
module tw_cover_channel #(
    parameter int NUM_TAPS = 384
) (
    input logic i_clk,
    input logic i_clk_fifo,
    input logic i_rst_n,
    input logic [NUM_TAPS-1:0] i_snapshot,
    input logic i_enabled,
    input tw_pkg::enc_out_t i_enc,
    input logic [1:0] i_rec_valid,
    input tw_pkg::fe_rec_t [1:0] i_rec,
    input logic [tw_pkg::LOST_INC_W-1:0] i_fifo_drop,
    input logic i_enc_err
);

  import tw_pkg::*;

  // A run of exactly three taps against the level on both sides, with at
  // least four taps of that level beyond each end, is a three-tap bubble.
  function automatic logic has_bubble(input logic [NUM_TAPS-1:0] taps);
    for (int start = 4; start + 7 <= NUM_TAPS; start++) begin
      logic level;
      level = taps[start-1];
      if (taps[start-4+:4] == {4{level}} && taps[start+:3] == {3{!level}} &&
          taps[start+3+:4] == {4{level}}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An edge in the first bin shows no transition until the next snapshot,
  // so it is seen on the record after the late correction, not at the encoder.
  c_edge_at_tap_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rec_valid[0] && i_rec[0].code == '0) || (i_rec_valid[1] && i_rec[1].code == '0));
  c_edge_at_last_tap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enc.found != '0 && i_enc.pos[0] == CODE_W'(NUM_TAPS - 1)) ||
      (i_enc.found == 2'd2 && i_enc.pos[1] == CODE_W'(NUM_TAPS - 1)));
  c_two_edges_one_period :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid == 2'b11);
  c_bubble_three_taps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enabled && has_bubble(i_snapshot));
  c_encoder_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_err);
  c_fifo_full_drop :
  cover property (@(posedge i_clk_fifo) disable iff (!i_rst_n) i_fifo_drop != '0);
  c_tot_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rec_valid[0] && i_rec[0].tot_ovf) || (i_rec_valid[1] && i_rec[1].tot_ovf));

endmodule

module tw_cover_assembler (
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_late
);

  c_late_corrected_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_late != '0);

endmodule

module tw_cover_power #(
    parameter int CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CHANNELS-1:0] i_open,
    input logic [CHANNELS-1:0] i_activity
);

  // The first cycle with the gate closed, and the macro announcing an edge
  c_hit_after_gate_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (($past(i_open) & ~i_open & i_activity) != '0));

endmodule

module tw_cover_merger (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_close_now,
    input logic i_close_event,
    input logic i_frame_deadline,
    input logic i_event_deadline,
    input logic i_markers_done
);

  c_frame_closed_at_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_now && !i_close_event && i_frame_deadline && !i_markers_done);
  c_event_closed_at_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_now && i_close_event && i_event_deadline && !i_markers_done);

endmodule

module tw_cover_top #(
    parameter int NUM_GROUPS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input tw_pkg::cfg_t i_cfg,
    input logic [NUM_GROUPS-1:0] i_grp_valid,
    input logic [NUM_GROUPS-1:0] i_snoop_valid,
    input logic i_event_valid,
    input tw_pkg::item_t i_event,
    input logic i_trig_lost,
    input logic i_cal_swap,
    input tw_pkg::tbl_req_t [NUM_GROUPS-1:0] i_req,
    input logic i_cal_abandon
);

  import tw_pkg::*;

  // Hits captured before a change reach the lookup within the front end's
  // latency and the FIFOs' few cycles, so a record there that soon after
  // the change counts as in flight across it.
  localparam int IN_FLIGHT_CYCLES = 24;

  logic in_flight;
  logic [NUM_GROUPS-1:0] request_valid;
  logic have_previous_r;
  logic [BUF_STAMP_W-1:0] previous_stop_r;
  logic [BUF_STAMP_W-1:0] overlap;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_request
    assign request_valid[group] = i_req[group].valid;
  end

  assign in_flight = (i_grp_valid != '0) || (i_snoop_valid != '0) || (request_valid != '0);

  // Stop of the last event taken by group 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_previous_r <= 1'b0;
    end else if (i_event_valid && i_event.kind == ITEM_EVENT) begin
      have_previous_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_event_valid && i_event.kind == ITEM_EVENT) previous_stop_r <= i_event.stop;
  end

  assign overlap = previous_stop_r - i_event.start;

  c_readout_change_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.readout != $past(i_cfg.readout) ##[0:IN_FLIGHT_CYCLES] in_flight);
  c_edge_mode_change_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.edge_mode != $past(i_cfg.edge_mode) ##[0:IN_FLIGHT_CYCLES] in_flight);
  c_resolution_change_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.res != $past(i_cfg.res) ##[0:IN_FLIGHT_CYCLES] in_flight);
  c_calibration_change_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.cal_mode != $past(i_cfg.cal_mode) ##[0:IN_FLIGHT_CYCLES] in_flight);
  c_overlapping_windows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid && i_event.kind == ITEM_EVENT && have_previous_r &&
      overlap != '0 && !overlap[BUF_STAMP_W-1]);
  c_window_across_stamp_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid && i_event.kind == ITEM_EVENT && i_event.stop < i_event.start);
  c_trigger_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trig_lost);
  c_table_swap_in_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cal_swap && request_valid != '0);
  c_calibration_abandon :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cal_abandon);

endmodule
