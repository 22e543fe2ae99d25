// Proof wrapper of the group and merger with a tracked hit and event in triggered readout.
module tw_formal_events #(
    parameter int INDEX_STEP = 1024,
    parameter bit SLOT_STEPS = 1'b0   // the count steps by one or to the next slot start
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [   $clog2(INDEX_STEP):0] i_step,
    input logic                           i_word_ready,
    // readout queue
    input logic                           i_release,
    input logic [tw_pkg::BUF_STAMP_W-1:0] i_release_start,
    input logic [tw_pkg::BUF_STAMP_W-1:0] i_release_stop,
    input logic [ tw_pkg::TRIG_WIN_W-1:0] i_release_win,
    input logic                           i_stale,
    input logic [tw_pkg::BUF_STAMP_W-1:0] i_stale_stamp
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;
  localparam int BUF_DEPTH = 16;
  localparam int INDEX_SLOTS = 4;
  localparam int STEP_W = $clog2(INDEX_STEP);
  localparam int QUEUE_DEPTH = 2;  // items released and not yet read by every reader
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int READERS = 3;  // group, merger close, merger emit
  localparam int NUMBER_W = 4;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [BUF_STAMP_W-1:0] wide_t;
  typedef logic [QUEUE_W:0] ptr_t;

  // RESET AND COUNT
  // The count moves on by a free step of 1 to INDEX_STEP cycles but stops
  // at every index slot start, as in the frames proofs.
  logic   start_r = 1'b1;
  count_t count_r;
  stamp_t count16;
  wide_t  count20;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + count_t'(i_step);
    end
  end

  assign count16 = count_r[STAMP_W-1:0];
  assign count20 = count_r[BUF_STAMP_W-1:0];

  // READOUT QUEUE
  // Every reader sees the same items in release order. The switch to events
  // at the boundary of frame 0 is released with reset, and every later item
  // is an event, made up when it is released. A released event's window goes
  // to the group a cycle later, and its item reaches the readers a cycle
  // after that, as from the trigger unit.
  item_t                item_mem_r                   [QUEUE_DEPTH];
  ptr_t                 rel_ptr_r;
  ptr_t  [ READERS-1:0] rd_ptr_r;
  logic  [ READERS-1:0] item_valid_r;
  item_t [ READERS-1:0] item_r;
  logic  [ READERS-1:0] item_pop;
  logic  [NUMBER_W-1:0] number_r;  // events released
  logic                 window_valid_r;
  wide_t                window_start_r;
  wide_t                window_stop_r;
  logic                 stale_valid_r;
  wide_t                stale_stamp_r;
  item_t                release_item;

  always_comb begin
    release_item = '0;
    release_item.kind = ITEM_EVENT;
    release_item.start = i_release_start;
    release_item.stop = i_release_stop;
    release_item.trig_win = i_release_win;
    release_item.number = EVENT_W'(number_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_mem_r[0] <= '{kind: ITEM_TO_EVENTS, default: '0};
      rel_ptr_r <= ptr_t'(1);
      number_r <= '0;
    end else if (i_release) begin
      item_mem_r[rel_ptr_r[QUEUE_W-1:0]] <= release_item;
      rel_ptr_r <= rel_ptr_r + 1'b1;
      number_r <= number_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= 1'b0;
    end else begin
      window_valid_r <= i_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release) begin
      window_start_r <= i_release_start;
      window_stop_r  <= i_release_stop;
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    ptr_t rd_next;

    assign rd_next = rd_ptr_r[reader] + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r[reader] <= '0;
        item_valid_r[reader] <= 1'b0;
      end else if (item_pop[reader]) begin
        rd_ptr_r[reader] <= rd_next;
        item_valid_r[reader] <= (rd_next != rel_ptr_r);
      end else begin
        item_valid_r[reader] <= (rd_ptr_r[reader] != rel_ptr_r);
      end
    end

    always_ff @(posedge i_clk) begin
      item_r[reader] <= item_pop[reader] ? item_mem_r[rd_next[QUEUE_W-1:0]]
          : item_mem_r[rd_ptr_r[reader][QUEUE_W-1:0]];
    end
  end

  // The stale horizon is offered while the group has read every released item.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_valid_r <= 1'b0;
    end else begin
      stale_valid_r <= i_stale && (rd_ptr_r[0] == rel_ptr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    stale_stamp_r <= i_stale_stamp;
  end

  // DESIGN
  logic grp_valid;
  grp_word_t grp_word;
  logic grp_ready;
  logic [CHANNELS-1:0][LOST_W-1:0] lost_inc;
  logic word_valid;
  logic [WORD_W-1:0] word;
  walk_sel_t word_walk;
  logic emit_events;
  logic [CHANNELS-1:0] drain_lost;
  fe_cfg_t fe_cfg;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.enable = 1'b1;
    fe_cfg.edge_mode = EMODE_LEAD_TRAIL;
  end

  tw_group #(
      .NUM_TAPS     (16),
      .CHANNELS     (CHANNELS),
      .FIRST_CHANNEL(0),
      .BUF_DEPTH    (BUF_DEPTH),
      .INDEX_STEP   (INDEX_STEP),
      .INDEX_SLOTS  (INDEX_SLOTS)
  ) u_group (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_mode     (1'b0),
      .i_count         (count_r),
      .i_snapshot      ('0),
      .i_activity      ('0),
      .i_fe_cfg        (fe_cfg),
      .i_ch_en         ('1),
      .i_idle_gate     (1'b0),
      .i_idle_cycles   ('0),
      .o_tbl_req       (),
      .i_tbl_rsp       ('0),
      .o_word_valid    (grp_valid),
      .o_word          (grp_word),
      .i_word_ready    (grp_ready),
      .i_item_valid    (item_valid_r[0]),
      .i_item          (item_r[0]),
      .o_item_pop      (item_pop[0]),
      .i_stale_valid   (stale_valid_r),
      .i_stale_stamp   (stale_stamp_r),
      .i_window_valid  (window_valid_r),
      .i_window_start  (window_start_r),
      .i_window_stop   (window_stop_r),
      .i_readout       (READOUT_TRIGGERED),
      .i_switch_stamp  ('0),
      .i_switch_recent (1'b1),
      .o_lost_inc      (lost_inc),
      .o_enc_err       (),
      .o_gated         (),
      .o_snoop_valid   (),
      .o_snoop_channel (),
      .o_snoop_code    (),
      .o_snoop_res     (),
      .i_coinc_on      (1'b0),
      .o_lead          (),
      .i_cluster_window('0),
      .i_cluster_breaks('0),
      .i_cluster_cut   (1'b0),
      .o_cluster_formed(),
      .o_cluster_missed()
  );

  // The group holds no more windows than the queue holds items, and its
  // stream queue is cut to four words. Both only bound the solver's state.
  defparam u_group.u_buffer.WINDOW_DEPTH = QUEUE_DEPTH, u_group.u_buffer.QUEUE_DEPTH = 4;

  tw_frame_merger #(
      .NUM_GROUPS  (1),
      .NUM_CHANNELS(CHANNELS)
  ) u_merger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count           (count_r),
      .i_grp_valid       (grp_valid),
      .i_grp_word        (grp_word),
      .o_grp_ready       (grp_ready),
      .o_word_valid      (word_valid),
      .o_word            (word),
      .o_word_walk       (word_walk),
      .i_word_ready      (i_word_ready),
      .o_emit_events     (emit_events),
      .o_drain_lost      (drain_lost),
      .i_close_item_valid(item_valid_r[1]),
      .i_close_item      (item_r[1]),
      .o_close_item_pop  (item_pop[1]),
      .i_emit_item_valid (item_valid_r[2]),
      .i_emit_item       (item_r[2]),
      .o_emit_item_pop   (item_pop[2])
  );

  // The walk selection and the readout flag only feed the time-walk unit,
  // which these proofs leave out.
  logic merger_unused;
  assign merger_unused = ^{word_walk, emit_events};

  // FIFO WRITE PORTS
  // The proof script cuts the assembler's outputs, so the records written
  // into the FIFOs are free values constrained below.
  logic [CHANNELS-1:0][1:0] wr_valid;
  fe_rec_t [CHANNELS-1:0][1:0] wr_rec;
  logic [CHANNELS-1:0][LOST_INC_W-1:0] fifo_drop;
  logic [CHANNELS-1:0] drop_wait;

  assign wr_valid[0] = u_group.g_channel[0].u_channel.rec_valid;
  assign wr_valid[1] = u_group.g_channel[1].u_channel.rec_valid;
  assign wr_rec[0] = u_group.g_channel[0].u_channel.rec;
  assign wr_rec[1] = u_group.g_channel[1].u_channel.rec;
  assign fifo_drop[0] = u_group.g_channel[0].u_channel.fifo_drop;
  assign fifo_drop[1] = u_group.g_channel[1].u_channel.fifo_drop;
  assign drop_wait[0] = u_group.g_channel[0].u_channel.drop_wait;
  assign drop_wait[1] = u_group.g_channel[1].u_channel.drop_wait;

  // TRACKED HIT AND EVENT
  // A hit is named by its channel, stamp and edge type, and an event by its
  // number, all of which hold their start value. The stamps of the proof's
  // depth stay below 2^16, so a buffer stamp is the FIFO stamp widened with
  // zeros.
  logic tracked_channel;
  stamp_t tracked_stamp;
  edge_e tracked_edge;
  logic [NUMBER_W-1:0] tracked_number;
  logic [CHAN_W-1:0] name_channel;
  wide_t tracked_wide;

  always_ff @(posedge i_clk) begin
    tracked_channel <= tracked_channel;
    tracked_stamp <= tracked_stamp;
    tracked_edge <= tracked_edge;
    tracked_number <= tracked_number;
  end

  assign name_channel = CHAN_W'(tracked_channel);
  assign tracked_wide = wide_t'(tracked_stamp);

  function automatic logic is_tracked(input logic [CHAN_W-1:0] channel, input stamp_t stamp,
                                      input edge_e edge_type, input logic [CHAN_W-1:0] name,
                                      input stamp_t name_stamp, input edge_e name_edge);
    return channel == name && stamp == name_stamp && edge_type == name_edge;
  endfunction

  // Window of the tracked event
  logic event_released_r;
  wide_t event_start_r;
  wide_t event_stop_r;
  logic in_window;
  logic [CYCLE_W-1:0] tracked_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_released_r <= 1'b0;
    end else if (i_release && number_r == tracked_number && !event_released_r) begin
      event_released_r <= 1'b1;
      event_start_r <= i_release_start;
      event_stop_r <= i_release_stop;
    end
  end

  assign in_window = event_released_r && tracked_wide >= event_start_r && tracked_wide < event_stop_r;
  assign tracked_offset = CYCLE_W'(tracked_wide - event_start_r);

  // Write and FIFO drop
  logic [1:0] write_match;
  logic tracked_write;
  logic tracked_fifo_drop;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = wr_valid[tracked_channel][port] && is_tracked(
        name_channel,
        wr_rec[tracked_channel][port].stamp,
        wr_rec[tracked_channel][port].edge_type,
        name_channel,
        tracked_stamp,
        tracked_edge
      );
    end
  end

  // The FIFO drops the last valid writes of a cycle.
  assign tracked_write = write_match != '0;
  assign tracked_fifo_drop = write_match[1] ? fifo_drop[tracked_channel] != '0
      : write_match[0] && fifo_drop[tracked_channel] >= LOST_INC_W'(1 + int'(wr_valid[tracked_channel][1]));

  // Age drop at the arbiter and drop at the full buffer
  logic tracked_age_drop;
  logic tracked_discard;

  assign tracked_age_drop = u_group.age_drop[tracked_channel] && u_group.head_valid[tracked_channel]
      && is_tracked(
      name_channel,
      u_group.head[tracked_channel].stamp,
      u_group.head[tracked_channel].edge_type,
      name_channel,
      tracked_stamp,
      tracked_edge
  );
  assign tracked_discard = u_group.discard && is_tracked(
      u_group.arb_rec.channel,
      u_group.arb_rec.rec.stamp,
      u_group.arb_rec.rec.edge_type,
      name_channel,
      tracked_stamp,
      tracked_edge
  );

  // Scan of the tracked event. The group reads the event at the head of its
  // port, and its request takes the sequence number that names the event's
  // words in the group stream.
  logic scan_loaded;
  logic seq_known_r;
  logic [SEQ_W-1:0] tracked_seq_r;

  assign scan_loaded = u_group.u_buffer.state_r == 3'd1
      && u_group.u_buffer.req_r.kind == 1'b1
      && item_valid_r[0] && item_r[0].kind == ITEM_EVENT
      && item_r[0].number == EVENT_W'(tracked_number);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_known_r <= 1'b0;
    end else if (scan_loaded && !seq_known_r) begin
      seq_known_r   <= 1'b1;
      tracked_seq_r <= u_group.u_buffer.req_r.seq;
    end
  end

  // Group stream
  logic push;
  grp_word_t push_word;
  buf_hit_t push_hit;
  logic tracked_push;
  logic marker_push;

  assign push = u_group.u_buffer.push;
  assign push_word = u_group.u_buffer.push_word;
  assign push_hit = u_group.u_buffer.rd1_hit_r;
  assign tracked_push = push && !push_word.marker && seq_known_r && push_word.seq == tracked_seq_r
      && push_hit.channel == name_channel && push_hit.stamp == tracked_wide
      && push_hit.edge_type == tracked_edge;
  assign marker_push = push && push_word.marker && seq_known_r && push_word.seq == tracked_seq_r;

  function automatic logic word_is_tracked(input grp_word_t group_word, input grp_word_t name);
    return !group_word.marker && group_word.seq == name.seq && group_word.channel == name.channel
        && group_word.edge_type == name.edge_type && group_word.coarse == name.coarse;
  endfunction

  grp_word_t name_word;

  always_comb begin
    name_word = '0;
    name_word.seq = tracked_seq_r;
    name_word.channel = name_channel;
    name_word.edge_type = tracked_edge;
    name_word.coarse = tracked_offset;
  end

  logic tracked_taken;
  logic tracked_drain;

  // A word names the hit by its offset in the window, so it is the tracked
  // hit only while the window holds the hit's stamp.
  assign tracked_taken = seq_known_r && in_window && grp_valid && grp_ready && word_is_tracked(
      grp_word, name_word
  );
  assign tracked_drain = tracked_taken && drain_lost[tracked_channel];

  // Output stream
  hit_word_t out_hit;
  header_word_t out_header;
  logic out_take;
  logic out_in_event_r;
  logic [NUMBER_W-1:0] out_number_r;
  logic out_tracked;
  logic tracked_sent;
  logic trailer_sent;

  assign out_hit = word;
  assign out_header = word;
  assign out_take = word_valid && i_word_ready;
  assign out_tracked = out_in_event_r && out_number_r == tracked_number;
  assign tracked_sent = out_take && out_tracked && in_window && out_hit.tag == TAG_HIT
      && out_hit.channel == name_channel && out_hit.edge_type == tracked_edge
      && out_hit.coarse == tracked_offset;
  assign trailer_sent = out_take && out_tracked && out_hit.tag == TAG_TRAILER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_event_r <= 1'b0;
    end else if (out_take && out_header.tag == TAG_HEADER) begin
      out_in_event_r <= out_header.is_event;
      out_number_r   <= NUMBER_W'(out_header.number);
    end
  end

  // History of the tracked hit in the tracked event
  logic written_r;
  logic lost_r;
  logic drained_r;
  logic [1:0] pushed_r;
  logic [1:0] taken_r;
  logic [1:0] sent_r;
  logic marker_pushed_r;
  logic granted_r;
  logic group_lost_now;

  assign group_lost_now = tracked_fifo_drop || tracked_age_drop || tracked_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      lost_r <= 1'b0;
      drained_r <= 1'b0;
      pushed_r <= '0;
      taken_r <= '0;
      sent_r <= '0;
      marker_pushed_r <= 1'b0;
      granted_r <= 1'b0;
    end else begin
      if (tracked_write) written_r <= 1'b1;
      if (group_lost_now) lost_r <= 1'b1;
      if (tracked_drain) drained_r <= 1'b1;
      if (tracked_push && pushed_r != '1) pushed_r <= pushed_r + 2'd1;
      if (tracked_taken && taken_r != '1) taken_r <= taken_r + 2'd1;
      if (tracked_sent && sent_r != '1) sent_r <= sent_r + 2'd1;
      if (marker_push) marker_pushed_r <= 1'b1;
      granted_r <= tracked_taken && !tracked_drain;
    end
  end

  // ENVIRONMENT
  // Records are written as in the frames proofs: within FE_LATENCY cycles of
  // their stamp, in stamp order per FIFO, with zero codes, no open pulse,
  // no cluster decision or flag for the finder, and the tracked hit at most
  // once.
  logic [CHANNELS-1:0][1:0] write_ok;
  logic [CHANNELS-1:0] in_order;
  stamp_t [CHANNELS-1:0] last_stamp_r;
  logic [CHANNELS-1:0] last_valid_r;

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!i_rst_n) begin
        last_valid_r[ch] <= 1'b0;
      end else if (wr_valid[ch] != '0) begin
        last_valid_r[ch] <= 1'b1;
        last_stamp_r[ch] <= wr_valid[ch][1] ? wr_rec[ch][1].stamp : wr_rec[ch][0].stamp;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      in_order[ch] = (!wr_valid[ch][0] || !last_valid_r[ch] || wr_rec[ch][0].stamp >= last_stamp_r[ch])
          && (!wr_valid[ch][1] || !last_valid_r[ch] || wr_rec[ch][1].stamp >= last_stamp_r[ch])
          && (wr_valid[ch] != 2'b11 || wr_rec[ch][1].stamp >= wr_rec[ch][0].stamp);
    end
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int port = 0; port < 2; port++) begin
        write_ok[ch][port] = !wr_valid[ch][port] || (wr_rec[ch][port].stamp <= count16
            && count16 - wr_rec[ch][port].stamp <= stamp_t'(FE_LATENCY)
            && wr_rec[ch][port].code == '0 && wr_rec[ch][port].tot_cycles == '0
            && wr_rec[ch][port].trail_code == '0 && !wr_rec[ch][port].enc_err
            && !wr_rec[ch][port].bypass && wr_rec[ch][port].res == RES_FULL
            && !wr_rec[ch][port].cluster && wr_rec[ch][port].dec == '0);
      end
    end
  end

  // Queue rules of the trigger unit. An event is released once the count
  // has reached its window end, its window is at most 4,095 cycles long, and
  // window starts do not fall in release order. No window starts before a
  // stale horizon offered at or after the cycle before its release. The
  // queue holds QUEUE_DEPTH items.
  logic  prev_valid_r;
  wide_t prev_start_r;
  logic  floor_valid_r;
  wide_t floor_r;
  logic  release_ok;
  logic  stale_ok;
  logic  cursors_in_events;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r  <= 1'b0;
      floor_valid_r <= 1'b0;
    end else begin
      if (i_release) begin
        prev_valid_r <= 1'b1;
        prev_start_r <= i_release_start;
      end
      if (stale_valid_r) begin
        floor_valid_r <= 1'b1;
        floor_r <= stale_stamp_r;
      end
    end
  end

  always_comb begin
    release_ok = i_release_start <= i_release_stop && i_release_stop <= count20
        && i_release_stop - i_release_start <= wide_t'(FRAME_CYCLES - 1)
        && (!prev_valid_r || i_release_start >= prev_start_r)
        && (!floor_valid_r || i_release_start >= floor_r)
        && (!stale_valid_r || i_release_start >= stale_stamp_r)
        && number_r != '1;
    for (int reader = 0; reader < READERS; reader++) begin
      release_ok &= (rel_ptr_r - rd_ptr_r[reader]) < ptr_t'(QUEUE_DEPTH);
    end
  end

  // A horizon offered just after a release still covers that window.
  logic released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
    end else begin
      released_r <= i_release;
    end
  end

  assign stale_ok = !stale_valid_r || (stale_stamp_r <= count20
      && (!released_r || stale_stamp_r <= prev_start_r));

  assign cursors_in_events = u_group.u_buffer.u_cursor.in_events_r
      && u_merger.u_close_cursor.in_events_r && u_merger.u_emit_cursor.in_events_r;

  always_comb begin
    assume (i_rst_n == !start_r);
    // No record carries the cluster entry's edge type.
    assume (tracked_edge != EDGE_CLUSTER);
    assume (i_step != '0 && (STEP_W + 1)'(count_r[STEP_W-1:0]) + i_step <= (STEP_W + 1)'(INDEX_STEP));
    if (SLOT_STEPS) begin
      assume (i_step == (STEP_W + 1)'(1)
          || (STEP_W + 1)'(count_r[STEP_W-1:0]) + i_step == (STEP_W + 1)'(INDEX_STEP));
    end
    if (!start_r) begin
      assume (write_ok == '1);
      assume (drop_wait == '0);
      assume (u_group.lead_cluster == '0);
      assume (in_order == '1);
      assume (u_group.tot_open == '0);
      assume (write_match != 2'b11);
      if (written_r) assume (!tracked_write);
      if (i_release) assume (release_ok);
      assume (stale_ok);
      // Frame 0 is decided in its eighth cycle, and the switch to events
      // reaches every reader before that, as from the trigger unit.
      if (!cursors_in_events) assume (count_r < count_t'(2 * TRIG_PUSH_LATENCY));
    end
  end

  // PROPERTIES
  // In the tracked event, the hit leaves at most once and only when the
  // window holds it, never both sent and counted lost. When the event's
  // marker leaves the buffer, a hit in the window is in the group stream or
  // lost, and when the event's trailer leaves, it has been sent, lost or
  // drained, or waits in the group stream to be drained.
  logic in_group_stream;
  logic lost_any;

  assign in_group_stream = pushed_r != '0 && taken_r == '0;
  assign lost_any = lost_r || drained_r;

  always_comb begin
    if (!start_r) begin
      a_pushed_once : assert (pushed_r <= 2'd1);
      a_pushed_in_window : assert (!tracked_push || in_window);
      a_sent_once : assert (sent_r <= 2'd1);
      a_not_sent_and_lost : assert (!(sent_r != '0 && lost_any));
      a_scan_window :
      assert (!scan_loaded || (u_group.u_buffer.req_r.start == event_start_r
          && u_group.u_buffer.req_r.stop == event_stop_r));
      a_lost_counted : assert (!group_lost_now || lost_inc[tracked_channel] != '0);
      a_taken_sent_or_drained :
      assert (!granted_r || (word_valid && out_hit.tag == TAG_HIT && out_hit.channel == name_channel
          && out_hit.edge_type == tracked_edge && out_hit.coarse == tracked_offset));
      a_no_write_after_marker : assert (!(tracked_write && marker_pushed_r && in_window));
      a_read_by_marker :
      assert (!(marker_push && written_r && in_window) || pushed_r != '0 || lost_r || group_lost_now);
      a_sent_by_trailer :
      assert (!(trailer_sent && written_r && marker_pushed_r && in_window) || sent_r != '0 || lost_any
          || in_group_stream);
    end
  end

endmodule
