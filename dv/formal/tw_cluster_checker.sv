// Follows one waiting record of a channel at a time through its cluster decision to the stream.
module tw_cluster_checker #(
    parameter int CHANNEL = 0
) (
    input logic                                                            i_clk,
    input logic                                                            i_clk_group,
    input logic                                                            i_rst_n,
    input logic                  [              tw_pkg::COUNT_W-1:0]       i_count,
    input tw_pkg::readout_e                                                i_readout,
    input logic                                                            i_switch_recent,
    input logic                  [              tw_pkg::STAMP_W-1:0]       i_switch_stamp,
    // channel FIFO and its matcher
    input logic                                                      [1:0] i_wr_valid,
    input tw_pkg::fe_rec_t                                           [1:0] i_wr_rec,
    input logic               [           tw_pkg::LOST_INC_W-1:0]       i_fifo_drop,
    input logic                  [                          3:0]       i_record_wr,
    input logic                  [                          3:0]       i_record_rd,
    input logic                                                            i_pair,
    input logic                                                            i_pair_kept,
    input tw_pkg::cluster_dec_t                                            i_pair_dec,
    // arbiter and lookup
    input logic                                                            i_head_valid,
    input tw_pkg::fe_rec_t                                                 i_head,
    input logic                                                            i_age_drop,
    input logic                                                            i_discard,
    input tw_pkg::arb_rec_t                                                i_arb_rec,
    input logic                   [               tw_pkg::LOST_W-1:0]       i_lost_inc,
    input logic                                                            i_hit_valid,
    input tw_pkg::conv_hit_t                                               i_hit,
    // accumulator slots and their entries
    input logic                  [        tw_pkg::CLUSTER_SLOTS-1:0]       i_write_slot,
    input logic                  [        tw_pkg::CLUSTER_SLOTS-1:0]       i_release_slot,
    input tw_pkg::conv_hit_t                                               i_entry,
    // group buffer scans
    input logic                                                            i_push,
    input tw_pkg::grp_word_t                                               i_push_word,
    input logic              [          tw_pkg::BUF_STAMP_W-1:0]       i_push_start,
    input logic                                                            i_push_window,
    // group stream and merger
    input logic                                                            i_grp_valid,
    input tw_pkg::grp_word_t                                               i_grp_word,
    input logic                                                            i_grp_ready,
    input logic                                                            i_drain_hit,
    input logic                                                            i_drain_lost,
    input logic                                                            i_word_valid,
    input logic                   [               tw_pkg::WORD_W-1:0]       i_word,
    input logic                                                            i_word_ready
);

  import tw_pkg::*;

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BUF_STAMP_W-1:0] wide_t;

  localparam logic [2:0] GROUP_INDEX = 3'(CHANNEL % GROUP_CHANNELS);

  // Full frame and frame start of a stamp that lies behind the count
  function automatic count_t full_stamp(input count_t count, input stamp_t stamp);
    return count - count_t'(stamp_t'(count[STAMP_W-1:0] - stamp));
  endfunction

  function automatic logic wide_at_or_after(input wide_t stamp, input wide_t mark);
    wide_t difference;
    difference = stamp - mark;
    return !difference[BUF_STAMP_W-1];
  endfunction

  // TRACKED HIT
  // A new hit is taken at the first waiting record written after the last
  // one is done, and only when the mode in force at its stamp reads it in a
  // frame. A second write with the same stamp and edge type makes the hit
  // ambiguous, and it is then released unchecked.
  logic [7:0] taken_id_r;
  logic [7:0] done_id_r;
  logic tracking;
  stamp_t tracked_stamp_r;
  edge_e tracked_edge_r;
  logic [FRAME_W-1:0] tracked_frame_r;
  wide_t tracked_start_r;
  logic [3:0] record_place_r;
  logic ambiguous_r;

  assign tracking = taken_id_r != done_id_r;

  function automatic logic same_hit(input stamp_t stamp, input edge_e edge_type);
    return stamp == tracked_stamp_r && edge_type == tracked_edge_r;
  endfunction

  // Channel side, on the group's clock
  logic [1:0] waiting;
  logic take_port;
  fe_rec_t take_rec;
  count_t take_full;
  logic take_framed;
  logic may_take;
  logic take_lost;
  logic [1:0] write_match;

  assign waiting = {i_wr_valid[1] && i_wr_rec[1].cluster, i_wr_valid[0] && i_wr_rec[0].cluster};
  assign take_port = !waiting[0];
  assign take_rec = i_wr_rec[take_port];
  assign take_full = full_stamp(i_count, take_rec.stamp);
  assign take_framed = (!i_switch_recent || stamp_older(i_switch_stamp, take_rec.stamp))
      ? (i_readout == READOUT_TRIGGERLESS) : (i_readout == READOUT_TRIGGERED);
  assign may_take = !tracking && waiting != '0 && take_framed;
  // The FIFO drops the last valid writes of a cycle.
  assign take_lost = take_port ? i_fifo_drop != '0
      : i_fifo_drop >= LOST_INC_W'(1 + int'(i_wr_valid[1]));

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = i_wr_valid[port] && same_hit(i_wr_rec[port].stamp, i_wr_rec[port].edge_type);
    end
  end

  logic tracked_age_drop;
  logic tracked_discard;
  logic group_lost_now;
  logic hit_tracked;
  logic tracked_pass;
  logic tracked_absorb;
  logic tracked_decided;

  assign tracked_age_drop = tracking && i_age_drop && i_head_valid
      && same_hit(i_head.stamp, i_head.edge_type);
  assign tracked_discard = tracking && i_discard && i_arb_rec.channel == CHAN_W'(CHANNEL)
      && same_hit(i_arb_rec.rec.stamp, i_arb_rec.rec.edge_type);
  assign group_lost_now = tracked_age_drop || tracked_discard;
  assign hit_tracked = tracking && i_hit_valid && i_hit.channel == CHAN_W'(CHANNEL)
      && same_hit(i_hit.stamp, i_hit.edge_type);
  assign tracked_pass = hit_tracked && !i_hit.dec.member;
  assign tracked_absorb = hit_tracked && i_hit.dec.member;

  // The matcher takes the record at its place in the record queue, and its
  // decision is paired when the read pointer reaches that place.
  logic decided_r;
  cluster_dec_t decision_r;
  logic group_lost_r;
  logic passed_r;
  logic absorbed_r;
  logic slot_of_decision;
  logic entry_done_r;
  logic entry_kept_r;
  conv_hit_t entry_r;
  logic [FRAME_W-1:0] entry_frame_r;
  wide_t entry_start_r;
  cluster_info_t entry_info;
  logic entry_carries;
  logic slot_release;
  logic entry_write;

  assign tracked_decided = tracking && !decided_r && i_pair && i_record_rd == record_place_r;
  assign slot_of_decision = decided_r && decision_r.member;
  assign slot_release = slot_of_decision && !entry_done_r && i_release_slot[decision_r.slot];
  assign entry_write = i_write_slot[decision_r.slot];
  assign entry_info = i_entry.width;
  assign entry_carries = entry_info.mask[GROUP_INDEX-entry_info.first];

  // Frame start of the entry written in this cycle
  count_t entry_full;
  wide_t entry_start;

  assign entry_full = full_stamp(i_count, i_entry.stamp);
  assign entry_start = {entry_full[BUF_STAMP_W-1:CYCLE_W], {CYCLE_W{1'b0}}};

  // Stream side state, on the free clock
  logic resolved;
  logic hit_sent_r;
  logic entry_sent_r;
  logic hit_pushed_r;
  logic entry_pushed_r;
  logic hit_drained_r;
  logic entry_drained_r;
  logic trailer_sent_r;
  logic entry_trailer_sent_r;
  logic marker_valid_r;
  wide_t marker_start_r;  // start of the last frame whose marker was pushed

  function automatic logic marker_passed(input wide_t start);
    return marker_valid_r && wide_at_or_after(marker_start_r, start);
  endfunction

  always_ff @(posedge i_clk_group) begin
    if (!i_rst_n) begin
      taken_id_r <= '0;
      ambiguous_r <= 1'b0;
      group_lost_r <= 1'b0;
      decided_r <= 1'b0;
      passed_r <= 1'b0;
      absorbed_r <= 1'b0;
      entry_done_r <= 1'b0;
      entry_kept_r <= 1'b0;
    end else if (may_take) begin
      taken_id_r <= taken_id_r + 1'b1;
      tracked_stamp_r <= take_rec.stamp;
      tracked_edge_r <= take_rec.edge_type;
      tracked_frame_r <= FRAME_W'(take_full[COUNT_W-1:CYCLE_W]);
      tracked_start_r <= {take_full[BUF_STAMP_W-1:CYCLE_W], {CYCLE_W{1'b0}}};
      record_place_r <= i_record_wr + 4'(take_port && waiting[0]);
      ambiguous_r <= 1'b0;
      group_lost_r <= take_lost;
      decided_r <= 1'b0;
      passed_r <= 1'b0;
      absorbed_r <= 1'b0;
      entry_done_r <= 1'b0;
      entry_kept_r <= 1'b0;
    end else if (tracking) begin
      if (write_match != '0) ambiguous_r <= 1'b1;
      if (group_lost_now) group_lost_r <= 1'b1;
      if (tracked_decided) begin
        decided_r  <= 1'b1;
        decision_r <= i_pair_dec;
      end
      if (tracked_pass) passed_r <= 1'b1;
      if (tracked_absorb) absorbed_r <= 1'b1;
      if (slot_release) begin
        entry_done_r <= 1'b1;
        entry_kept_r <= entry_write && entry_carries;
        entry_r <= i_entry;
        entry_frame_r <= FRAME_W'(entry_full[COUNT_W-1:CYCLE_W]);
        entry_start_r <= entry_start;
      end
    end
  end

  // Words of the hit and of its cluster entry
  function automatic logic word_is_hit(input grp_word_t word);
    return !word.marker && word.channel == CHAN_W'(CHANNEL) && word.edge_type == tracked_edge_r
        && word.coarse == tracked_stamp_r[CYCLE_W-1:0];
  endfunction

  grp_word_t entry_word;  // without its sequence number

  always_comb begin
    entry_word = '0;
    entry_word.channel = entry_r.channel | CHAN_W'(CHANNEL - int'(GROUP_INDEX));
    entry_word.edge_type = EDGE_CLUSTER;
    entry_word.flags = entry_r.flags;
    entry_word.coarse = entry_r.stamp[CYCLE_W-1:0];
    entry_word.fine = entry_r.fine;
    entry_word.width = entry_r.width;
    entry_word.size_less = entry_r.size_less;
  end

  function automatic logic word_is_entry(input grp_word_t word);
    grp_word_t without_seq;
    without_seq = word;
    without_seq.seq = '0;
    return without_seq == entry_word;
  endfunction

  logic live;
  logic [SEQ_W-1:0] hit_seq_r;
  logic [SEQ_W-1:0] entry_seq_r;
  logic hit_seq_known_r;
  logic entry_seq_known_r;
  logic hit_push;
  logic entry_push;
  logic hit_marker_push;
  logic entry_marker_push;
  logic hit_taken;
  logic entry_taken;
  logic hit_drain;
  logic entry_drain;
  hit_word_t out_hit;
  header_word_t out_header;
  logic out_take;
  logic [FRAME_W-1:0] out_frame_r;
  logic out_in_frame_r;
  logic hit_sent;
  logic entry_sent;
  logic hit_trailer_sent;
  logic entry_trailer_sent;
  logic lost_any;

  assign live = tracking && !ambiguous_r;
  assign hit_push = live && passed_r && i_push && !i_push_window && i_push_start == tracked_start_r
      && word_is_hit(i_push_word);
  assign entry_push = live && entry_kept_r && i_push && !i_push_window && i_push_start == entry_start_r
      && word_is_entry(i_push_word);
  assign hit_marker_push = live && i_push && !i_push_window && i_push_word.marker
      && i_push_start == tracked_start_r;
  assign entry_marker_push = live && entry_kept_r && i_push && !i_push_window && i_push_word.marker
      && i_push_start == entry_start_r;
  assign hit_taken = live && hit_seq_known_r && i_grp_valid && i_grp_ready
      && i_grp_word.seq == hit_seq_r && word_is_hit(i_grp_word);
  assign entry_taken = live && entry_seq_known_r && i_grp_valid && i_grp_ready
      && i_grp_word.seq == entry_seq_r && word_is_entry(i_grp_word);
  assign hit_drain = hit_taken && i_drain_hit;
  assign entry_drain = entry_taken && i_drain_hit;

  assign out_hit = i_word;
  assign out_header = i_word;
  assign out_take = i_word_valid && i_word_ready;
  assign hit_sent = live && out_take && out_in_frame_r && out_hit.tag == TAG_HIT
      && out_frame_r == tracked_frame_r && out_hit.channel == CHAN_W'(CHANNEL)
      && out_hit.edge_type == tracked_edge_r && out_hit.coarse == tracked_stamp_r[CYCLE_W-1:0];
  assign entry_sent = live && entry_kept_r && out_take && out_in_frame_r
      && out_frame_r == entry_frame_r && i_word == make_cluster_word(entry_word);
  assign hit_trailer_sent = live && out_take && out_in_frame_r && out_hit.tag == TAG_TRAILER
      && out_frame_r == tracked_frame_r;
  assign entry_trailer_sent = live && entry_kept_r && out_take && out_in_frame_r
      && out_hit.tag == TAG_TRAILER && out_frame_r == entry_frame_r;

  assign lost_any = group_lost_r || hit_drained_r || entry_drained_r;

  // The hit is done once it is lost and its slot, if any, released, or once
  // its word has left or been drained and the trailer of that word's frame
  // has left.
  always_comb begin
    resolved = 1'b0;
    if (tracking) begin
      if (ambiguous_r) resolved = 1'b1;
      else if (group_lost_r) resolved = decided_r && (!decision_r.member || entry_done_r);
      else if (passed_r) resolved = hit_drained_r || (hit_sent_r && trailer_sent_r);
      else if (entry_done_r) resolved = !entry_kept_r || entry_drained_r
          || (entry_sent_r && entry_trailer_sent_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_frame_r <= 1'b0;
      marker_valid_r <= 1'b0;
    end else begin
      if (out_take && out_header.tag == TAG_HEADER) begin
        out_frame_r <= out_header.number;
        out_in_frame_r <= !out_header.is_event;
      end
      if (i_push && !i_push_window && i_push_word.marker) begin
        marker_valid_r <= 1'b1;
        marker_start_r <= i_push_start;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !tracking || resolved) begin
      hit_seq_known_r <= 1'b0;
      entry_seq_known_r <= 1'b0;
      hit_sent_r <= 1'b0;
      entry_sent_r <= 1'b0;
      hit_pushed_r <= 1'b0;
      entry_pushed_r <= 1'b0;
      hit_drained_r <= 1'b0;
      entry_drained_r <= 1'b0;
      trailer_sent_r <= 1'b0;
      entry_trailer_sent_r <= 1'b0;
    end else begin
      if (hit_push || hit_marker_push) begin
        hit_seq_known_r <= 1'b1;
        hit_seq_r <= i_push_word.seq;
      end
      if (entry_push || entry_marker_push) begin
        entry_seq_known_r <= 1'b1;
        entry_seq_r <= i_push_word.seq;
      end
      if (hit_push) hit_pushed_r <= 1'b1;
      if (entry_push) entry_pushed_r <= 1'b1;
      if (hit_sent) hit_sent_r <= 1'b1;
      if (entry_sent) entry_sent_r <= 1'b1;
      if (hit_drain) hit_drained_r <= 1'b1;
      if (entry_drain) entry_drained_r <= 1'b1;
      if (hit_trailer_sent) trailer_sent_r <= 1'b1;
      if (entry_trailer_sent) entry_trailer_sent_r <= 1'b1;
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
  int followed_hits = 0;
  int followed_members = 0;
  int followed_lost = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && resolved && !ambiguous_r) begin
      if (group_lost_r || hit_drained_r || entry_drained_r) followed_lost <= followed_lost + 1;
      else if (passed_r) followed_hits <= followed_hits + 1;
      else followed_members <= followed_members + 1;
    end
  end

  final begin
    $display("CLUSTER CHECKER channel %0d: %0d hits followed to a hit word, %0d to a cluster word, %0d to a counted loss, %0d still followed",
             CHANNEL, followed_hits, followed_members, followed_lost, int'(tracking && !ambiguous_r));
  end

  // ASSERTIONS
  // Group side
  a_lost_counted :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && group_lost_now |-> i_lost_inc != '0);

  a_pass_as_decided :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && tracked_pass |-> decided_r && !decision_r.member && !passed_r && !group_lost_r);

  a_absorb_as_decided :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && tracked_absorb |-> slot_of_decision && i_hit.dec.slot == decision_r.slot && !absorbed_r
      && !entry_done_r && !group_lost_r);

  a_entry_as_arrived :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && slot_release |-> (entry_write ? entry_carries == absorbed_r : !absorbed_r));

  a_in_before_marker :
  assert property (@(posedge i_clk_group) disable iff (!i_rst_n)
      live && (tracked_pass || (slot_release && entry_write && absorbed_r))
      |-> !marker_passed(tracked_pass ? tracked_start_r : entry_start));

  // Stream side
  a_pushed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit_push |-> !hit_pushed_r) and (entry_push |-> !entry_pushed_r));

  a_read_by_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit_marker_push && passed_r |-> hit_pushed_r || hit_push)
      and (entry_marker_push |-> entry_pushed_r || entry_push));

  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_sent || entry_sent |-> !hit_sent_r && !entry_sent_r && !(hit_sent && entry_sent));

  a_not_sent_and_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_sent || entry_sent || hit_drain || entry_drain |-> !lost_any);

  a_drain_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_drain || entry_drain |-> i_drain_lost);

  a_taken_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit_taken || entry_taken) && !i_drain_hit
      |=> hit_sent || entry_sent || (i_word_valid && !i_word_ready));

endmodule
