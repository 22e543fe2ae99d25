// Follows one hit of a channel at a time from its FIFO write to every event that holds it.
module tw_events_checker #(
    parameter int CHANNEL = 0
) (
    input logic                                        i_clk,
    input logic                                        i_clk_group,
    input logic                                        i_rst_n,
    input logic              [    tw_pkg::COUNT_W-1:0] i_count,
    input tw_pkg::readout_e                            i_readout,
    input logic                                        i_switch_recent,
    input logic              [    tw_pkg::STAMP_W-1:0] i_switch_stamp,
    // channel FIFO and arbiter
    input logic              [                    1:0] i_wr_valid,
    input tw_pkg::fe_rec_t   [                    1:0] i_wr_rec,
    input logic              [ tw_pkg::LOST_INC_W-1:0] i_fifo_drop,
    input logic                                        i_head_valid,
    input tw_pkg::fe_rec_t                             i_head,
    input logic                                        i_age_drop,
    input logic                                        i_discard,
    input tw_pkg::arb_rec_t                            i_arb_rec,
    input logic              [     tw_pkg::LOST_W-1:0] i_lost_inc,
    // group buffer scans
    input logic                                        i_push,
    input tw_pkg::grp_word_t                           i_push_word,
    input logic              [tw_pkg::BUF_STAMP_W-1:0] i_push_stamp,
    input logic              [tw_pkg::BUF_STAMP_W-1:0] i_push_start,
    input logic              [tw_pkg::BUF_STAMP_W-1:0] i_push_stop,
    input logic                                        i_push_window,
    // group stream and merger
    input logic                                        i_grp_valid,
    input tw_pkg::grp_word_t                           i_grp_word,
    input logic                                        i_grp_ready,
    input logic                                        i_drain_hit,
    input logic                                        i_drain_lost,
    input logic                                        i_send_trailer,
    input logic              [      tw_pkg::SEQ_W-1:0] i_emit_seq,
    input logic                                        i_word_valid,
    input logic              [     tw_pkg::WORD_W-1:0] i_word
);

  import tw_pkg::*;

  localparam int ENTRIES = 64;  // sequence numbers followed at once, well above the 16 waiting triggers
  localparam int ENTRY_W = $clog2(ENTRIES);

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [BUF_STAMP_W-1:0] wide_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic at_or_after(input wide_t stamp, input wide_t mark);
    wide_t difference;
    difference = stamp - mark;
    return !difference[BUF_STAMP_W-1];
  endfunction

  // TRACKED HIT
  // A record that waits for a cluster decision is left to the cluster
  // checker, because it can leave inside a cluster word.
  // A new hit is taken at the first write of a triggered period after the
  // last one has been lost, or once no later window can hold it and every
  // event that held it has sent its trailer and taken the hit. A second
  // write with the same stamp and edge type makes the hit ambiguous, and it
  // is then released unchecked.
  logic [7:0] taken_id_r;
  logic [7:0] done_id_r;
  logic tracking;
  stamp_t tracked_stamp_r;
  edge_e tracked_edge_r;
  wide_t tracked_wide_r;
  logic ambiguous_r;
  logic group_lost_r;

  assign tracking = taken_id_r != done_id_r;

  function automatic logic same_hit(input stamp_t stamp, input edge_e edge_type);
    return stamp == tracked_stamp_r && edge_type == tracked_edge_r;
  endfunction

  // Channel side, on the group's clock
  logic first_port;
  fe_rec_t first_rec;
  count_t first_full;
  logic after_switch;
  logic first_triggered;
  logic [1:0] write_match;
  logic tracked_fifo_drop;
  logic tracked_age_drop;
  logic tracked_discard;
  logic group_lost_now;
  logic may_take;

  assign first_port = !i_wr_valid[0];
  assign first_rec = i_wr_rec[first_port];
  assign first_full = i_count - count_t'(stamp_t'(i_count[STAMP_W-1:0] - first_rec.stamp));

  // The readout mode that decides is the one in force at the hit's stamp.
  assign after_switch = !i_switch_recent || stamp_older(i_switch_stamp, first_rec.stamp);
  assign first_triggered = after_switch ? (i_readout == READOUT_TRIGGERED)
      : (i_readout == READOUT_TRIGGERLESS);
  assign may_take = !tracking && (i_wr_valid != '0) && first_triggered && !first_rec.cluster;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = i_wr_valid[port] &&
          same_hit(i_wr_rec[port].stamp, i_wr_rec[port].edge_type);
    end
  end

  // The FIFO drops the last valid writes of a cycle.
  assign tracked_fifo_drop = tracking && (write_match[1] ? i_fifo_drop != '0
      : write_match[0] && i_fifo_drop >= LOST_INC_W'(1 + int'(i_wr_valid[1])));
  assign tracked_age_drop = tracking && i_age_drop && i_head_valid && same_hit(
      i_head.stamp, i_head.edge_type
  );
  assign tracked_discard = tracking && i_discard && i_arb_rec.channel == CHAN_W'(CHANNEL)
      && same_hit(
      i_arb_rec.rec.stamp, i_arb_rec.rec.edge_type
  );
  assign group_lost_now = tracked_fifo_drop || tracked_age_drop || tracked_discard;

  always_ff @(posedge i_clk_group) begin
    if (!i_rst_n) begin
      taken_id_r   <= '0;
      ambiguous_r  <= 1'b0;
      group_lost_r <= 1'b0;
    end else if (may_take) begin
      taken_id_r <= taken_id_r + 1'b1;
      tracked_stamp_r <= first_rec.stamp;
      tracked_edge_r <= first_rec.edge_type;
      tracked_wide_r <= first_full[BUF_STAMP_W-1:0];
      ambiguous_r <= 1'b0;
      group_lost_r <= (first_port == 1'b0) ? i_fifo_drop >= LOST_INC_W'(1 + int'(i_wr_valid[1]))
          : i_fifo_drop != '0;
    end else if (tracking) begin
      if (write_match != '0) ambiguous_r <= 1'b1;
      if (group_lost_now) group_lost_r <= 1'b1;
    end
  end

  // Scan side, on the free clock. Window scans run one at a time, so the
  // pushes of one scan come before its marker.
  logic tracked_push;
  logic window_marker;
  logic holds;
  logic later_marker;
  logic scan_pushed_r;
  logic no_more_windows_r;
  logic [ENTRY_W-1:0] push_entry;

  assign holds = at_or_after(
      tracked_wide_r, i_push_start
  ) && !at_or_after(
      tracked_wide_r, i_push_stop
  );
  assign tracked_push = tracking && i_push && i_push_window && !i_push_word.marker
      && i_push_word.channel == CHAN_W'(CHANNEL) && i_push_word.edge_type == tracked_edge_r
      && i_push_stamp == tracked_wide_r;
  assign window_marker = tracking && i_push && i_push_window && i_push_word.marker;
  assign push_entry = i_push_word.seq[ENTRY_W-1:0];

  // Window starts do not fall in trigger order, and frames come back only
  // after every event of the triggered period, so a marker of a scan that
  // starts after the hit ends the windows that can hold it.
  assign later_marker = tracking && i_push && i_push_word.marker && at_or_after(
      i_push_start, tracked_wide_r + 1'b1
  );

  // Merger side
  logic [ENTRIES-1:0] entry_pushed_r;
  logic [ENTRIES-1:0] entry_holds_r;
  logic [ENTRIES-1:0] entry_taken_r;
  logic [ENTRIES-1:0] entry_drained_r;
  logic [ENTRIES-1:0] entry_closed_r;
  logic [CYCLE_W-1:0] entry_offset_r[ENTRIES];
  logic [ENTRY_W-1:0] grp_entry;
  logic [ENTRY_W-1:0] emit_entry;
  logic tracked_taken;
  logic tracked_drain;
  logic trailer_check;
  logic entries_done;
  logic resolved;
  logic live;

  assign live = tracking && !ambiguous_r;
  assign grp_entry = i_grp_word.seq[ENTRY_W-1:0];
  assign emit_entry = i_emit_seq[ENTRY_W-1:0];
  assign tracked_taken = tracking && i_grp_valid && i_grp_ready && !i_grp_word.marker
      && entry_pushed_r[grp_entry] && !entry_taken_r[grp_entry]
      && i_grp_word.channel == CHAN_W'(CHANNEL) && i_grp_word.edge_type == tracked_edge_r
      && i_grp_word.coarse == entry_offset_r[grp_entry];
  assign tracked_drain = tracked_taken && i_drain_hit;
  assign trailer_check = tracking && i_send_trailer && entry_holds_r[emit_entry]
      && !entry_closed_r[emit_entry];

  always_comb begin
    entries_done = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_holds_r[entry] && !(entry_closed_r[entry] && entry_taken_r[entry])
          && !(entry_closed_r[entry] && !entry_pushed_r[entry])) begin
        entries_done = 1'b0;
      end
    end
  end

  assign resolved = tracking && (ambiguous_r || group_lost_r || (no_more_windows_r && entries_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !tracking || resolved) begin
      scan_pushed_r <= 1'b0;
      no_more_windows_r <= 1'b0;
      entry_pushed_r <= '0;
      entry_holds_r <= '0;
      entry_taken_r <= '0;
      entry_drained_r <= '0;
      entry_closed_r <= '0;
    end else begin
      if (tracked_push) begin
        scan_pushed_r <= 1'b1;
        entry_pushed_r[push_entry] <= 1'b1;
        entry_offset_r[push_entry] <= i_push_word.coarse;
      end
      if (window_marker) begin
        scan_pushed_r <= 1'b0;
        if (holds) entry_holds_r[push_entry] <= 1'b1;
      end
      if (later_marker) no_more_windows_r <= 1'b1;
      if (tracked_taken) entry_taken_r[grp_entry] <= 1'b1;
      if (tracked_drain) entry_drained_r[grp_entry] <= 1'b1;
      if (i_send_trailer) entry_closed_r[emit_entry] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_id_r <= '0;
    end else if (resolved) begin
      done_id_r <= taken_id_r;
    end
  end

  // Hits followed, for the end of the run
  int followed_events = 0;
  int followed_lost = 0;
  int followed_unmatched = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && resolved && !ambiguous_r) begin
      if (group_lost_r || (entry_drained_r != '0)) followed_lost <= followed_lost + 1;
      else if (entry_holds_r != '0) followed_events <= followed_events + 1;
      else followed_unmatched <= followed_unmatched + 1;
    end
  end

  final begin
    $display(
        "EVENTS CHECKER channel %0d: %0d hits followed to their events, %0d to a loss, %0d in no window",
        CHANNEL, followed_events, followed_lost, followed_unmatched);
  end

  // ASSERTIONS
  hit_word_t out_hit;

  assign out_hit = i_word;

  a_event_lost_counted :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && group_lost_now |-> i_lost_inc != '0);

  a_event_lost_once :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && group_lost_now |-> !group_lost_r);

  a_event_pushed_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_push |-> holds);

  a_event_pushed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_push |-> !scan_pushed_r);

  a_event_read_by_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && window_marker && holds |-> scan_pushed_r || group_lost_r || group_lost_now);

  a_event_not_sent_and_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_taken |-> !group_lost_r);

  a_event_drain_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_drain |-> i_drain_lost);

  a_event_sent_in_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && tracked_taken && !i_drain_hit |=> i_word_valid && out_hit.tag == TAG_HIT
      && out_hit.channel == CHAN_W'(CHANNEL) && out_hit.edge_type == tracked_edge_r
      && out_hit.coarse == $past(
      i_grp_word.coarse
  ));

  a_event_sent_by_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && trailer_check |-> entry_taken_r[emit_entry] || group_lost_r
      || (entry_pushed_r[emit_entry] && !entry_taken_r[emit_entry]));

endmodule
