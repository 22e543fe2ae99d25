// Frame merger: merges the group streams into one ordered word stream.
module tw_frame_merger #(
    parameter int NUM_GROUPS   = 8,
    parameter int NUM_CHANNELS = 64
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic              [tw_pkg::COUNT_W-1:0] i_count,
    input  logic              [     NUM_GROUPS-1:0] i_grp_valid,
    input  tw_pkg::grp_word_t [     NUM_GROUPS-1:0] i_grp_word,
    output logic              [     NUM_GROUPS-1:0] o_grp_ready,
    output logic                                    o_word_valid,
    output logic              [ tw_pkg::WORD_W-1:0] o_word,
    output tw_pkg::walk_sel_t                       o_word_walk,  // walk selection of a hit word, 0 for a cluster
    input  logic                                    i_word_ready,
    output logic                                    o_emit_events,  // the output is in triggered readout
    output logic              [   NUM_CHANNELS-1:0] o_drain_lost,
    // readout queue, one port for closing and one for sending
    input  logic                                    i_close_item_valid,
    input  tw_pkg::item_t                           i_close_item,
    output logic                                    o_close_item_pop,
    input  logic                                    i_emit_item_valid,
    input  tw_pkg::item_t                           i_emit_item,
    output logic                                    o_emit_item_pop
);

  import tw_pkg::*;

  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam logic [CYCLE_W-1:0] DEADLINE_CYCLE = CYCLE_W'(FRAME_DEADLINE);
  localparam int ITEM_SEQ_W = 16;  // frames and events, wide enough for a long stall

  typedef logic [BUF_STAMP_W-1:0] stamp_t;

  typedef enum logic {
    PHASE_HEADER,
    PHASE_BODY
  } phase_e;

  // STATE
  logic [ITEM_SEQ_W-1:0] close_seq_r;  // oldest frame or event not yet closed
  logic [ITEM_SEQ_W-1:0] emit_seq_r;  // frame or event whose words are being sent
  logic [NUM_GROUPS-1:0] marker_seen_r;
  logic [GROUP_W-1:0] rr_next_r;  // first group in round-robin order
  phase_e phase_r;
  logic word_valid_r;
  logic [WORD_W-1:0] word_r;
  walk_sel_t word_walk_r;

  // GROUP HEAD CLASSIFICATION
  logic [NUM_GROUPS-1:0] head_old;
  logic [NUM_GROUPS-1:0] head_current;
  logic [NUM_GROUPS-1:0] marker_take;
  logic [NUM_GROUPS-1:0] hit_waiting;
  logic [NUM_GROUPS-1:0] drain_hit;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [SEQ_W-1:0] seq_diff;
      seq_diff = i_grp_word[g].seq - close_seq_r[SEQ_W-1:0];
      head_old[g] = i_grp_valid[g] && seq_diff[SEQ_W-1];
      head_current[g] = i_grp_valid[g] && (seq_diff == '0);
      marker_take[g] = head_current[g] && i_grp_word[g].marker;
      hit_waiting[g] = head_current[g] && !i_grp_word[g].marker;
      drain_hit[g] = head_old[g] && !i_grp_word[g].marker;
    end
  end

  // CLOSE
  // A frame is never ahead of the count, so equalities on the frame field
  // find its deadline without a 40-bit magnitude compare. A frame that
  // follows events may already be past it when it becomes current.
  logic [FRAME_W-1:0] count_frame;
  logic [CYCLE_W-1:0] count_cycle;
  stamp_t count20;
  logic close_valid;
  logic close_event;
  logic [FRAME_W-1:0] close_frame;
  logic [FRAME_W-1:0] close_frame_next;
  logic frame_deadline;
  logic event_deadline;
  logic deadline;
  logic markers_done;
  logic close_now;
  logic armed_r;
  stamp_t deadline_r;

  assign count_frame = i_count[COUNT_W-1:CYCLE_W];
  assign count_cycle = i_count[CYCLE_W-1:0];
  assign count20 = i_count[BUF_STAMP_W-1:0];

  tw_item_cursor u_close_cursor (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_count     (i_count),
      .i_item_valid(i_close_item_valid),
      .i_item      (i_close_item),
      .o_item_pop  (o_close_item_pop),
      .o_valid     (close_valid),
      .o_is_event  (close_event),
      .o_frame     (close_frame),
      .o_frame_next(close_frame_next),
      .i_done      (close_now)
  );

  // An event's deadline runs from the cycle it becomes the oldest open item,
  // which is the latest of its release after the window end and the
  // previous close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (close_now) begin
      armed_r <= 1'b0;
    end else if (close_valid && close_event) begin
      armed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_valid && close_event && !armed_r) begin
      deadline_r <= count20 + stamp_t'(i_close_item.trig_win) + stamp_t'(EVENT_DEADLINE);
    end
  end

  always_comb begin
    stamp_t remaining;
    remaining = deadline_r - count20;
    event_deadline = armed_r && (remaining == '0 || remaining[BUF_STAMP_W-1]);
  end

  assign frame_deadline = ((count_frame == close_frame_next) && (count_cycle >= DEADLINE_CYCLE))
      || ((count_frame != close_frame) && (count_frame != close_frame_next));
  assign deadline = close_event ? event_deadline : frame_deadline;
  assign markers_done = &(marker_seen_r | marker_take);
  assign close_now = close_valid && (markers_done || deadline);

  // SEQUENCE NUMBERING
  logic send_trailer;
  logic emit_valid;
  logic seq_is_event;
  logic [FRAME_W-1:0] emit_frame;
  // verilator lint_off UNUSEDSIGNAL
  logic [FRAME_W-1:0] emit_frame_next;  // the emit side has no deadline
  // verilator lint_on UNUSEDSIGNAL
  logic [FRAME_W-1:0] seq_number;
  logic [WORD_W-1:0] header_word;
  trailer_word_t trailer_skeleton;

  tw_item_cursor u_emit_cursor (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_count     (i_count),
      .i_item_valid(i_emit_item_valid),
      .i_item      (i_emit_item),
      .o_item_pop  (o_emit_item_pop),
      .o_valid     (emit_valid),
      .o_is_event  (seq_is_event),
      .o_frame     (emit_frame),
      .o_frame_next(emit_frame_next),
      .i_done      (send_trailer)
  );

  assign seq_number = seq_is_event ? i_emit_item.number : emit_frame;
  assign header_word = seq_is_event ? make_header_word(
      1'b1, i_emit_item.cut, i_emit_item.trig_stamp, seq_number
  ) : make_header_word(
      1'b0, 1'b0, '0, seq_number
  );

  always_comb begin
    trailer_skeleton = '0;
    trailer_skeleton.tag = TAG_TRAILER;
    trailer_skeleton.is_event = seq_is_event;
  end

  // OUTPUT SELECTION
  logic emit_open;
  logic advance;
  logic [NUM_GROUPS-1:0] hit_eligible;
  logic [NUM_GROUPS-1:0] grant;
  logic [GROUP_W-1:0] grant_index;
  logic send_header;
  logic send_hit;

  assign emit_open = (emit_seq_r == close_seq_r);
  assign advance = !word_valid_r || i_word_ready;
  assign hit_eligible = (phase_r == PHASE_BODY && emit_open) ? hit_waiting : '0;

  // Round robin as two priority passes: groups at or above the pointer
  // first, then all, so that no index is computed at run time.
  logic [NUM_GROUPS-1:0] upper_groups;
  logic [NUM_GROUPS-1:0] upper_eligible;
  logic [NUM_GROUPS-1:0] pick;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      upper_groups[g] = (GROUP_W'(unsigned'(g)) >= rr_next_r);
    end
    upper_eligible = hit_eligible & upper_groups;
    pick = (|upper_eligible) ? upper_eligible : hit_eligible;
    grant = pick & ~(pick - 1'b1);
    grant_index = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (grant[g]) grant_index = GROUP_W'(unsigned'(g));
    end
  end

  assign send_header = advance && (phase_r == PHASE_HEADER) && emit_valid;
  assign send_hit = advance && (|hit_eligible);
  assign send_trailer = advance && (phase_r == PHASE_BODY) && !(|hit_eligible)
      && (!emit_open || close_now);

  logic [WORD_W-1:0] hit_word;
  walk_sel_t hit_walk;
  logic grant_cluster;

  always_comb begin
    grp_word_t granted;
    granted = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (grant[g]) granted = granted | i_grp_word[g];
    end
    grant_cluster = (granted.edge_type == EDGE_CLUSTER);
    if (grant_cluster) begin
      hit_word = make_cluster_word(granted);
      hit_walk = '0;
    end else begin
      hit_word = make_hit_word(granted);
      hit_walk = granted.walk;
    end
  end

  // GROUP READY AND DRAIN
  // Drains and markers need no output slot, so they go ahead while the
  // output is stalled.
  assign o_grp_ready = i_rst_n ? (head_old | marker_take | (send_hit ? grant : '0)) : '0;

  // A drained cluster costs one hit for each member that arrived. Its mask
  // counts from the first channel, and bits past the group's last channel
  // are dropped.
  // verilator lint_off UNUSEDSIGNAL
  cluster_info_t [NUM_GROUPS-1:0] head_info;  // the width sum only travels in the word
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_GROUPS-1:0] drain_cluster;
  logic [NUM_GROUPS-1:0][GROUP_CHANNELS-1:0] drain_members;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      head_info[g] = i_grp_word[g].width;
      drain_cluster[g] = drain_hit[g] && (i_grp_word[g].edge_type == EDGE_CLUSTER);
      drain_members[g] = GROUP_CHANNELS'(head_info[g].mask) << head_info[g].first;
    end
  end

  always_comb begin
    o_drain_lost = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int g;
      g = c / GROUP_CHANNELS;
      if (g < NUM_GROUPS) begin
        o_drain_lost[c] = i_rst_n && (drain_cluster[g] ? drain_members[g][c%GROUP_CHANNELS]
            : drain_hit[g] && (i_grp_word[g].channel == CHAN_W'(unsigned'(c))));
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_seq_r   <= '0;
      marker_seen_r <= '0;
    end else if (close_now) begin
      close_seq_r   <= close_seq_r + 1'b1;
      marker_seen_r <= '0;
    end else if (|marker_take) begin
      marker_seen_r <= marker_seen_r | marker_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_seq_r <= '0;
      phase_r <= PHASE_HEADER;
    end else if (send_trailer) begin
      emit_seq_r <= emit_seq_r + 1'b1;
      phase_r <= PHASE_HEADER;
    end else if (send_header) begin
      phase_r <= PHASE_BODY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_next_r <= '0;
    end else if (send_hit) begin
      rr_next_r <= (grant_index == GROUP_W'(unsigned'(NUM_GROUPS - 1))) ? '0 : grant_index + 1'b1;
    end
  end

  // OUTPUT REGISTER
  logic load_word;

  assign load_word = send_header || send_hit || send_trailer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else if (advance) begin
      word_valid_r <= load_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_word) begin
      if (send_header) word_r <= header_word;
      else if (send_hit) word_r <= hit_word;
      else word_r <= trailer_skeleton;
      word_walk_r <= send_hit ? hit_walk : '0;
    end
  end

  assign o_word_valid = word_valid_r;
  assign o_word = word_r;
  assign o_word_walk = word_walk_r;
  assign o_emit_events = seq_is_event;

  // ASSERTIONS
  logic [FRAME_W-1:0] last_number_r;
  logic last_was_event_r;
  logic header_seen_r;
  logic [ITEM_SEQ_W-1:0] emit_lag;
  logic [FRAME_W-1:0] last_frame_r;
  logic [FRAME_W-1:0] skipped_frames_r;  // frames of triggered periods since the last frame header
  logic [FRAME_W-1:0] events_from_r;  // boundary of the last switch to events

  assign emit_lag = close_seq_r - emit_seq_r;

  // Frame number bookkeeping
  // The last frame starts at all ones, so frame 0 after reset is one step on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_frame_r <= '1;
      skipped_frames_r <= '0;
      events_from_r <= '0;
    end else if (send_header && !seq_is_event) begin
      last_frame_r <= seq_number;
      skipped_frames_r <= '0;
    end else if (o_emit_item_pop && !seq_is_event) begin
      events_from_r <= i_emit_item.number;
    end else if (o_emit_item_pop && (i_emit_item.kind == ITEM_TO_FRAMES)) begin
      skipped_frames_r <= skipped_frames_r + (i_emit_item.number - events_from_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) header_seen_r <= 1'b0;
    else if (send_header) header_seen_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (send_header) begin
      last_number_r <= seq_number;
      last_was_event_r <= seq_is_event;
    end
  end

  output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));

  one_send_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_header, send_hit, send_trailer}
  ));

  one_hit_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  grant_is_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~hit_eligible) == '0);

  emit_not_ahead_of_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !emit_lag[ITEM_SEQ_W-1]);

  // Frames of a triggered period are not sent, so a frame header after a
  // switch back to frames steps over them as well.
  frame_numbers_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_header && !seq_is_event |->
      header_word[FRAME_W-1:0] == last_frame_r + FRAME_W'(1) + skipped_frames_r);

  event_numbers_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_header && header_seen_r && seq_is_event && last_was_event_r |->
      header_word[FRAME_W-1:0] != last_number_r);

  // Markers of an item
  // A group can read the item behind a readout switch before the close
  // cursor gets there, so its markers may be taken while the cursor pops
  // that switch. At most a switch to events and then one to frames stand in
  // front of the item, and the cursor shows the item next.
  close_item_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|marker_take) || (|marker_seen_r)) |-> close_valid || o_close_item_pop);

  close_item_after_switch_to_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|marker_take) || (|marker_seen_r)) && o_close_item_pop && !close_valid && close_event
      |=> close_valid);

  first_header_is_frame_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_header && !header_seen_r |-> header_word[FRAME_W-1:0] == '0);

  no_hit_sent_from_closed_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_hit |-> emit_open && phase_r == PHASE_BODY);

  ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_grp_ready == '0 && o_drain_lost == '0);

  valid_low_after_reset :
  assert property (@(posedge i_clk) $past(!i_rst_n) |-> !o_word_valid);

  // Clusters
  hit_tag_follows_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_hit |=> tag_e'(o_word[WORD_W-1-:2]) == ($past(grant_cluster) ? TAG_CLUSTER : TAG_HIT));

  cluster_without_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && tag_e'(o_word[WORD_W-1-:2]) == TAG_CLUSTER |-> o_word_walk == '0);

  // The earliest member has arrived, and every arrived member lies in the
  // group and is counted once.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_drain_assertions
    localparam int FIRST = g * GROUP_CHANNELS;
    localparam int SIZE = (NUM_CHANNELS - FIRST < GROUP_CHANNELS) ? NUM_CHANNELS - FIRST
        : GROUP_CHANNELS;

    drain_counts_members :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain_cluster[g] |-> $countones(o_drain_lost[FIRST+:SIZE]) == $countones(head_info[g].mask));

    drain_counts_earliest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain_cluster[g] |-> (o_drain_lost & (NUM_CHANNELS'(1) << i_grp_word[g].channel)) != '0);

    drain_hit_counts_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain_hit[g] && !drain_cluster[g] |-> $countones(o_drain_lost[FIRST+:SIZE]) == 1);
  end

endmodule
