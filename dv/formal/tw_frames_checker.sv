// Follows one hit of a channel at a time from its FIFO write to the stream in triggerless readout.
module tw_frames_checker #(
    parameter int CHANNEL = 0
) (
    input logic                                        i_clk,
    input logic                                        i_clk_group,
    input logic                                        i_rst_n,
    input logic                  [tw_pkg::COUNT_W-1:0] i_count,
    input tw_pkg::readout_e                            i_readout,
    input logic                                        i_switch_recent,
    input logic                  [tw_pkg::STAMP_W-1:0] i_switch_stamp,
    // channel FIFO and arbiter
    input logic                                  [1:0] i_wr_valid,
    input tw_pkg::fe_rec_t                       [1:0] i_wr_rec,
    input logic               [tw_pkg::LOST_INC_W-1:0] i_fifo_drop,
    input logic                                        i_head_valid,
    input tw_pkg::fe_rec_t                             i_head,
    input logic                                        i_age_drop,
    input logic                                        i_discard,
    input tw_pkg::arb_rec_t                            i_arb_rec,
    input logic                   [tw_pkg::LOST_W-1:0] i_lost_inc,
    // group buffer scans
    input logic                                        i_push,
    input tw_pkg::grp_word_t                           i_push_word,
    input logic              [tw_pkg::BUF_STAMP_W-1:0] i_push_start,
    input logic                                        i_push_window,
    // group stream and merger
    input logic                                        i_grp_valid,
    input tw_pkg::grp_word_t                           i_grp_word,
    input logic                                        i_grp_ready,
    input logic                                        i_drain_hit,
    input logic                                        i_drain_lost,
    input logic                                        i_word_valid,
    input logic                   [tw_pkg::WORD_W-1:0] i_word,
    input logic                                        i_word_ready
);

  import tw_pkg::*;

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [COUNT_W-1:0] count_t;

  // TRACKED HIT
  // A record that waits for a cluster decision is left to the cluster
  // checker, because it can leave inside a cluster word.
  // A new hit is taken at the first write after the last one has been lost,
  // or has left and its frame's trailer with it. A second write with the
  // same stamp and edge type makes the hit ambiguous, and it is then
  // released unchecked.
  logic [7:0] taken_id_r;
  logic [7:0] done_id_r;
  logic tracking;
  stamp_t tracked_stamp_r;
  edge_e tracked_edge_r;
  logic [FRAME_W-1:0] tracked_frame_r;
  logic [BUF_STAMP_W-1:0] tracked_start_r;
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
  logic after_switch;
  logic first_framed;

  assign after_switch = !i_switch_recent || stamp_older(i_switch_stamp, first_rec.stamp);
  assign first_framed = after_switch ? (i_readout == READOUT_TRIGGERLESS)
      : (i_readout == READOUT_TRIGGERED);
  assign may_take = !tracking && (i_wr_valid != '0) && first_framed && !first_rec.cluster;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = i_wr_valid[port] && same_hit(i_wr_rec[port].stamp, i_wr_rec[port].edge_type);
    end
  end

  // The FIFO drops the last valid writes of a cycle.
  assign tracked_fifo_drop = tracking && (write_match[1] ? i_fifo_drop != '0
      : write_match[0] && i_fifo_drop >= LOST_INC_W'(1 + int'(i_wr_valid[1])));
  assign tracked_age_drop = tracking && i_age_drop && i_head_valid
      && same_hit(i_head.stamp, i_head.edge_type);
  assign tracked_discard = tracking && i_discard && i_arb_rec.channel == CHAN_W'(CHANNEL)
      && same_hit(i_arb_rec.rec.stamp, i_arb_rec.rec.edge_type);
  assign group_lost_now = tracked_fifo_drop || tracked_age_drop || tracked_discard;

  always_ff @(posedge i_clk_group) begin
    if (!i_rst_n) begin
      taken_id_r <= '0;
      ambiguous_r <= 1'b0;
      group_lost_r <= 1'b0;
    end else if (may_take) begin
      taken_id_r <= taken_id_r + 1'b1;
      tracked_stamp_r <= first_rec.stamp;
      tracked_edge_r <= first_rec.edge_type;
      tracked_frame_r <= FRAME_W'(first_full[COUNT_W-1:CYCLE_W]);
      tracked_start_r <= {first_full[BUF_STAMP_W-1:CYCLE_W], {CYCLE_W{1'b0}}};
      ambiguous_r <= 1'b0;
      group_lost_r <= (first_port == 1'b0) ? i_fifo_drop >= LOST_INC_W'(1 + int'(i_wr_valid[1]))
          : i_fifo_drop != '0;
    end else if (tracking) begin
      if (write_match != '0) ambiguous_r <= 1'b1;
      if (group_lost_now) group_lost_r <= 1'b1;
    end
  end

  // Scan, stream and output side, on the free clock
  hit_word_t out_hit;
  header_word_t out_header;
  logic out_take;
  logic [FRAME_W-1:0] out_frame_r;
  logic out_in_frame_r;
  logic tracked_push;
  logic frame_marker_push;
  logic tracked_taken;
  logic tracked_drain;
  logic tracked_sent;
  logic frame_trailer_sent;
  logic [SEQ_W-1:0] tracked_seq_r;
  logic seq_known_r;
  logic pushed_r;
  logic marker_pushed_r;
  logic taken_r;
  logic sent_r;
  logic drained_r;
  logic trailer_sent_r;
  logic lost_any;
  logic resolved;

  function automatic logic word_is_tracked(input grp_word_t word);
    return !word.marker && word.channel == CHAN_W'(CHANNEL) && word.edge_type == tracked_edge_r
        && word.coarse == tracked_stamp_r[CYCLE_W-1:0];
  endfunction

  assign tracked_push = tracking && i_push && !i_push_window && i_push_start == tracked_start_r
      && word_is_tracked(i_push_word);
  assign frame_marker_push = tracking && i_push && !i_push_window && i_push_word.marker
      && i_push_start == tracked_start_r;
  assign tracked_taken = tracking && seq_known_r && i_grp_valid && i_grp_ready
      && i_grp_word.seq == tracked_seq_r && word_is_tracked(i_grp_word);
  assign tracked_drain = tracked_taken && i_drain_hit;

  assign out_hit = i_word;
  assign out_header = i_word;
  assign out_take = i_word_valid && i_word_ready;
  assign tracked_sent = tracking && out_take && out_in_frame_r && out_hit.tag == TAG_HIT
      && out_frame_r == tracked_frame_r && out_hit.channel == CHAN_W'(CHANNEL)
      && out_hit.edge_type == tracked_edge_r && out_hit.coarse == tracked_stamp_r[CYCLE_W-1:0];
  assign frame_trailer_sent = tracking && out_take && out_in_frame_r && out_hit.tag == TAG_TRAILER
      && out_frame_r == tracked_frame_r;

  assign lost_any = group_lost_r || drained_r;
  assign resolved = tracking && (ambiguous_r || lost_any || (sent_r && trailer_sent_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_frame_r <= 1'b0;
    end else if (out_take && out_header.tag == TAG_HEADER) begin
      out_frame_r <= out_header.number;
      out_in_frame_r <= !out_header.is_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !tracking || resolved) begin
      seq_known_r <= 1'b0;
      pushed_r <= 1'b0;
      marker_pushed_r <= 1'b0;
      taken_r <= 1'b0;
      sent_r <= 1'b0;
      drained_r <= 1'b0;
      trailer_sent_r <= 1'b0;
    end else begin
      if (frame_trailer_sent) trailer_sent_r <= 1'b1;
      if (tracked_push || frame_marker_push) begin
        seq_known_r <= 1'b1;
        tracked_seq_r <= i_push_word.seq;
      end
      if (tracked_push) pushed_r <= 1'b1;
      if (frame_marker_push) marker_pushed_r <= 1'b1;
      if (tracked_taken) taken_r <= 1'b1;
      if (tracked_sent) sent_r <= 1'b1;
      if (tracked_drain) drained_r <= 1'b1;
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
  int followed_sent = 0;
  int followed_lost = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && resolved && !ambiguous_r) begin
      if (sent_r) followed_sent <= followed_sent + 1;
      else followed_lost <= followed_lost + 1;
    end
  end

  final begin
    $display("FRAMES CHECKER channel %0d: %0d hits followed to the stream, %0d to a counted loss",
             CHANNEL, followed_sent, followed_lost);
  end

  // ASSERTIONS
  logic live;

  assign live = tracking && !ambiguous_r;

  a_lost_counted :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && group_lost_now |-> i_lost_inc != '0);

  a_lost_once :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && group_lost_now |-> !group_lost_r);

  a_pushed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_push |-> !pushed_r);

  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_sent |-> !sent_r);

  a_not_sent_and_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && (tracked_sent || tracked_drain) |-> !lost_any && !sent_r);

  a_drain_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live && tracked_drain |-> i_drain_lost);

  a_sent_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && tracked_taken && !i_drain_hit |=> tracked_sent || (i_word_valid && !i_word_ready));

  a_read_by_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && frame_marker_push |-> pushed_r || group_lost_r);

  a_sent_by_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && frame_trailer_sent && marker_pushed_r |-> sent_r || lost_any || (pushed_r && !taken_r));

endmodule
