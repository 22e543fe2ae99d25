// Trigger input, event numbering and the readout queue shared by the groups and the merger.
module tw_trigger #(
    parameter int NUM_GROUPS = 8,
    parameter int CONSUMERS  = NUM_GROUPS + 2  // groups, then merger close and merger emit
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_test_mode,
    input  logic             [    tw_pkg::COUNT_W-1:0] i_count,
    input  logic                                       i_trigger,
    input  logic                                       i_internal,  // coincidence, stamped like a pin edge
    // active configuration
    input  tw_pkg::readout_e                           i_readout,
    input  tw_pkg::source_e                            i_source,
    input  logic             [ tw_pkg::TRIG_LAT_W-1:0] i_trig_lat,
    input  logic             [ tw_pkg::TRIG_WIN_W-1:0] i_trig_win,
    // status
    output logic                                       o_trig_seen,
    output logic                                       o_trig_lost,
    // readout queue, one read port per consumer
    output logic             [          CONSUMERS-1:0] o_item_valid,
    output tw_pkg::item_t    [          CONSUMERS-1:0] o_item,
    input  logic             [          CONSUMERS-1:0] i_item_pop,
    // stale horizon for the group buffers
    output logic             [         NUM_GROUPS-1:0] o_stale_valid,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_stale_stamp,
    // windows as they are released, for the group buffers to take in
    output logic                                       o_window_valid,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_window_start,
    output logic             [tw_pkg::BUF_STAMP_W-1:0] o_window_stop,
    // readout mode of the records, for the full-buffer policy
    output tw_pkg::readout_e                           o_readout,
    output logic             [    tw_pkg::STAMP_W-1:0] o_switch_stamp,
    output logic                                       o_switch_recent,
    output logic                                       o_switch_room,
    // for the time-walk bank tracking
    output logic             [    tw_pkg::EVENT_W-1:0] o_next_number,
    output logic                                       o_queue_empty
);

  import tw_pkg::*;

  localparam int ADDR_W = $clog2(ITEM_DEPTH);
  localparam int PTR_W = ITEM_PTR_W;
  localparam int SPAN_W = TRIG_LAT_W + 1;
  localparam int CUT_AGE_W = TRIG_LAT_W + 1;
  localparam int SWITCH_AGE_W = 15;
  localparam logic [CYCLE_W-1:0] EVENTS_CYCLE = CYCLE_W'(TRIG_PUSH_LATENCY - 1);
  localparam logic [CYCLE_W-1:0] FRAMES_CYCLE = CYCLE_W'(TRIG_PUSH_LATENCY);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(FRAME_CYCLES - 1);

  typedef logic [BUF_STAMP_W-1:0] stamp_t;
  typedef logic [PTR_W-1:0] ptr_t;

  function automatic logic at_or_after(input stamp_t stamp, input stamp_t mark);
    stamp_t difference;
    difference = stamp - mark;
    return !difference[BUF_STAMP_W-1];
  endfunction

  stamp_t count20;
  logic [CYCLE_W-1:0] count_cycle;
  logic [FRAME_W-1:0] count_frame;
  stamp_t boundary_stamp;

  assign count20 = i_count[BUF_STAMP_W-1:0];
  assign count_cycle = i_count[CYCLE_W-1:0];
  assign count_frame = i_count[COUNT_W-1:CYCLE_W];
  assign boundary_stamp = {count20[BUF_STAMP_W-1:CYCLE_W], {CYCLE_W{1'b0}}};

  // EDGE DETECT
  // The synchronizer and the previous level run through reset, so the level
  // on the pin at the end of reset counts as old. The edge is masked for the
  // first TRIG_STAMP_LATENCY cycles after reset, whose stamps would lie
  // before cycle 0 and whose compare still sees samples taken in reset.
  logic sync;
  logic sync_r;
  logic [TRIG_STAMP_LATENCY-1:0] armed_r;

  tw_sync #(
      .STAGES(TRIG_STAMP_LATENCY)
  ) u_sync (
      .i_clk  (i_clk),
      .i_async(i_trigger),
      .o_sync (sync)
  );

  always_ff @(posedge i_clk) begin
    sync_r <= sync;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      armed_r <= {armed_r[TRIG_STAMP_LATENCY-2:0], 1'b1};
    end
  end

  // PREVIOUS FRAME CONFIGURATION
  // A trigger detected in the first cycles of a frame belongs to the frame
  // before, so its latency, window and source come from here.
  logic [TRIG_LAT_W-1:0] prev_lat_r;
  logic [TRIG_WIN_W-1:0] prev_win_r;
  source_e prev_source_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_lat_r <= '0;
      prev_win_r <= '0;
      prev_source_r <= SOURCE_EXTERNAL;
    end else if (count_cycle == LAST_CYCLE) begin
      prev_lat_r <= i_trig_lat;
      prev_win_r <= i_trig_win;
      prev_source_r <= i_source;
    end
  end

  // TRIGGER TAKEN
  // The internal trigger enters here, in the free-clock part of the unit, so
  // it is numbered in every mode. A pin edge and an internal trigger in one
  // cycle share one stamp and make one trigger.
  logic pin_edge;
  logic in_prev_frame_r;
  source_e source_at_trigger;
  logic pin_taken;

  assign pin_edge = armed_r[TRIG_STAMP_LATENCY-1] && sync && !sync_r;

  // The frame test is taken a cycle ahead, like the cycle flags, because the
  // trigger it qualifies is the enable of the event number's increment. The
  // count is zero in the first cycle after reset, which lies in the frame
  // before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_prev_frame_r <= 1'b1;
    end else begin
      in_prev_frame_r <= (count_cycle == LAST_CYCLE) || (count_cycle < CYCLE_W'(TRIG_STAMP_LATENCY - 1));
    end
  end

  assign source_at_trigger = in_prev_frame_r ? prev_source_r : i_source;
  assign pin_taken = pin_edge && (source_at_trigger != SOURCE_COINCIDENCE);
  assign o_trig_seen = pin_taken || i_internal;

  // STAGE 1: STAMP AND NUMBER
  logic                    s1_valid_r;
  stamp_t                  s1_stamp_r;
  logic   [   EVENT_W-1:0] s1_number_r;
  logic   [TRIG_LAT_W-1:0] s1_lat_r;
  logic   [TRIG_WIN_W-1:0] s1_win_r;
  logic   [    SPAN_W-1:0] s1_span_r;  // window end minus trigger, two's complement
  logic   [   EVENT_W-1:0] number_r;
  logic   [TRIG_LAT_W-1:0] lat_at_trigger;
  logic   [TRIG_WIN_W-1:0] win_at_trigger;

  // Event number increment
  // The high half takes its carry from an AND of the low half rather than
  // from a 40-bit carry chain.
  localparam int NUMBER_LOW_W = EVENT_W / 2;
  localparam int NUMBER_HIGH_W = EVENT_W - NUMBER_LOW_W;

  logic [NUMBER_HIGH_W-1:0] number_high_next;

  assign number_high_next = (&number_r[NUMBER_LOW_W-1:0])
      ? number_r[EVENT_W-1:NUMBER_LOW_W] + NUMBER_HIGH_W'(1) : number_r[EVENT_W-1:NUMBER_LOW_W];

  assign lat_at_trigger = in_prev_frame_r ? prev_lat_r : i_trig_lat;
  assign win_at_trigger = in_prev_frame_r ? prev_win_r : i_trig_win;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= o_trig_seen;
    end
  end

  // Synthesis folds the trigger into the increment of the number's low half
  // and leaves that half on the free clock, so the number has a gate here.
  logic number_clk;

  tw_clock_gate u_number_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (o_trig_seen),
      .o_clk      (number_clk)
  );

  always_ff @(posedge number_clk) begin
    if (!i_rst_n) begin
      number_r <= '0;
    end else if (o_trig_seen) begin
      number_r <= {number_high_next, number_r[NUMBER_LOW_W-1:0] + NUMBER_LOW_W'(1)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_trig_seen) begin
      s1_stamp_r  <= count20 - stamp_t'(TRIG_STAMP_LATENCY);
      s1_number_r <= number_r;
      s1_lat_r    <= lat_at_trigger;
      s1_win_r    <= win_at_trigger;
      s1_span_r   <= SPAN_W'(win_at_trigger) - SPAN_W'(lat_at_trigger);
    end
  end

  // STAGE 2: RAW WINDOW
  logic                    s2_valid_r;
  stamp_t                  s2_stamp_r;
  logic   [   EVENT_W-1:0] s2_number_r;
  logic   [TRIG_WIN_W-1:0] s2_win_r;
  stamp_t                  s2_start_r;
  stamp_t                  s2_stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_stamp_r  <= s1_stamp_r;
      s2_number_r <= s1_number_r;
      s2_win_r    <= s1_win_r;
      s2_start_r  <= s1_stamp_r - stamp_t'(s1_lat_r);
      s2_stop_r   <= s1_stamp_r + {{(BUF_STAMP_W - SPAN_W) {s1_span_r[SPAN_W-1]}}, s1_span_r};
    end
  end

  // CYCLE FLAGS
  // The count steps by one, so the decodes of the frame cycle are taken a
  // cycle ahead. They fan out to every queue entry and the release check.
  logic at_events_cycle_r;
  logic at_frames_cycle_r;
  logic release_open_r;  // after the switches of this frame are in the queue

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_events_cycle_r <= 1'b0;
      at_frames_cycle_r <= 1'b0;
      release_open_r <= 1'b0;
    end else begin
      at_events_cycle_r <= (count_cycle == EVENTS_CYCLE - 1'b1);
      at_frames_cycle_r <= (count_cycle == FRAMES_CYCLE - 1'b1);
      release_open_r <= (count_cycle >= FRAMES_CYCLE) && (count_cycle != LAST_CYCLE);
    end
  end

  // READOUT MODE AND CUTS
  // The queue sees a boundary TRIG_PUSH_LATENCY cycles late, in step with
  // the trigger pipeline: a switch to events goes in just before the first
  // trigger of the boundary, a switch to frames just after the last one.
  // Reset leaves neither a cut nor a switch recent, so both ages hold from
  // the start. The readout starts triggerless, and the first switch to
  // events loads both.
  readout_e                    mode_r;
  stamp_t                      cut_r;
  logic     [   CUT_AGE_W-1:0] cut_age_r;
  logic                        lat_changed_r;
  logic     [SWITCH_AGE_W-1:0] switch_age_r;
  logic     [     STAMP_W-1:0] switch_stamp_r;
  logic                        lat_changed;
  logic                        to_events;
  logic                        to_frames;
  logic                        cut_load;
  logic                        clip;
  ptr_t                        wr_ptr_r;
  logic                        push_r;
  logic                        push_r2;
  logic                        item_room_r;
  logic                        trig_room_r;

  assign lat_changed = (i_trig_lat != prev_lat_r);
  assign to_events = at_events_cycle_r && (mode_r == READOUT_TRIGGERLESS)
      && (i_readout == READOUT_TRIGGERED) && item_room_r;
  assign to_frames = at_frames_cycle_r && (mode_r == READOUT_TRIGGERED)
      && (i_readout == READOUT_TRIGGERLESS) && item_room_r;
  assign cut_load = at_events_cycle_r && (lat_changed || to_events);
  assign clip = at_frames_cycle_r && (lat_changed_r || to_frames);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= READOUT_TRIGGERLESS;
      cut_r <= '0;
      cut_age_r <= {1'b1, (CUT_AGE_W - 1)'(0)};
      lat_changed_r <= 1'b0;
      switch_age_r <= {1'b1, (SWITCH_AGE_W - 1)'(0)};
      switch_stamp_r <= '0;
    end else begin
      if (to_events) begin
        mode_r <= READOUT_TRIGGERED;
      end else if (to_frames) begin
        mode_r <= READOUT_TRIGGERLESS;
      end
      if (cut_load) begin
        cut_r <= boundary_stamp;
        cut_age_r <= '0;
      end else if (!cut_age_r[CUT_AGE_W-1]) begin
        cut_age_r <= cut_age_r + 1'b1;
      end
      if (at_events_cycle_r) begin
        lat_changed_r <= lat_changed;
      end
      if (to_events || to_frames) begin
        switch_stamp_r <= boundary_stamp[STAMP_W-1:0];
        switch_age_r   <= '0;
      end else if (!switch_age_r[SWITCH_AGE_W-1]) begin
        switch_age_r <= switch_age_r + 1'b1;
      end
    end
  end

  assign o_readout = mode_r;
  assign o_switch_room = item_room_r;
  assign o_switch_stamp = switch_stamp_r;
  assign o_switch_recent = !switch_age_r[SWITCH_AGE_W-1];

  // STAGE 2: CUT WINDOW AND PUSH
  logic   cut_recent;
  logic   cut_start;
  stamp_t start;
  stamp_t stop;
  logic   trig_take;
  logic   trig_push;
  logic   push;
  item_t  push_item;

  assign cut_recent = !cut_age_r[CUT_AGE_W-1];
  assign cut_start = cut_recent && !at_or_after(s2_start_r, cut_r);
  assign start = cut_start ? cut_r : s2_start_r;
  assign stop = at_or_after(s2_stop_r, start) ? s2_stop_r : start;
  assign trig_take = s2_valid_r && (mode_r == READOUT_TRIGGERED) && !to_frames;
  assign trig_push = trig_take && trig_room_r;
  assign o_trig_lost = trig_take && !trig_room_r;
  assign push = trig_push || to_events || to_frames;

  always_comb begin
    push_item = '0;
    if (trig_push) begin
      push_item.kind = ITEM_EVENT;
      push_item.cut = cut_start;
      push_item.start = start;
      push_item.stop = stop;
      push_item.trig_stamp = s2_stamp_r;
      push_item.trig_win = s2_win_r;
      push_item.number = s2_number_r;
    end else begin
      push_item.kind   = to_events ? ITEM_TO_EVENTS : ITEM_TO_FRAMES;
      push_item.start  = boundary_stamp;
      push_item.stop   = boundary_stamp;
      push_item.number = count_frame;
    end
  end

  // QUEUE
  // An event is released to the readers once its window has ended, so a cut
  // at a later boundary can still shorten it. Nothing is released in the
  // first cycles of a frame, before that frame's cut is known.
  item_t mem_r[ITEM_DEPTH];
  logic [ITEM_DEPTH-1:0] pending_r;
  logic [ITEM_DEPTH-1:0] clip_entry;
  ptr_t rel_ptr_r;
  ptr_t rd_ptr_r[CONSUMERS];
  item_kind_e rel_kind_r;  // kind and window of the entry at rel_ptr_r
  stamp_t rel_start_r;
  stamp_t rel_stop_r;
  logic release_now;

  always_comb begin
    for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
      clip_entry[entry] = clip && pending_r[entry] &&
          !at_or_after(boundary_stamp, mem_r[entry].stop);
    end
  end

  assign release_now = (rel_ptr_r != wr_ptr_r) && release_open_r
      && ((rel_kind_r != ITEM_EVENT) || at_or_after(
      count20, rel_stop_r
  ));

  // IDLE
  // Triggerless with every item read, the queue, its readers and the stale
  // horizon hold. The active readout mode changes only at a frame boundary,
  // so the unit wakes in the first cycle of every frame and has left idle
  // before a switch to events can be pushed. The synchronizer, the edge
  // detector and the event number do not hold, because a trigger in
  // triggerless mode still uses up its number.
  logic quiet;
  logic quiet_r;
  logic idle_r;

  always_comb begin
    quiet = (mode_r == READOUT_TRIGGERLESS) && (i_readout == READOUT_TRIGGERLESS)
        && (rel_ptr_r == wr_ptr_r);
    for (int reader = 0; reader < CONSUMERS; reader++) begin
      quiet &= (rd_ptr_r[reader] == wr_ptr_r);
    end
  end

  // Two quiet cycles let the occupancy and the read-ahead registers settle
  // before they hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
      idle_r  <= 1'b0;
    end else begin
      quiet_r <= quiet;
      idle_r  <= quiet && quiet_r && (count_cycle != LAST_CYCLE);
    end
  end

  // The queue, its readers, the occupancy and the stale horizon take their
  // clock through one gate that closes while the unit is idle. Their own
  // enables hold them just as well, but the many bank gates that synthesis
  // puts behind those enables would still toggle on the free clock.
  logic queue_clk;

  tw_clock_gate u_queue_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (!idle_r),
      .o_clk      (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
      if (push && (wr_ptr_r[ADDR_W-1:0] == ADDR_W'(entry))) begin
        mem_r[entry] <= push_item;
      end else if (clip_entry[entry]) begin
        mem_r[entry].stop <= boundary_stamp;
        mem_r[entry].cut  <= 1'b1;
      end
    end
  end

  always_ff @(posedge queue_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rel_ptr_r <= '0;
      pending_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (release_now) begin
        rel_ptr_r <= rel_ptr_r + 1'b1;
      end
      for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
        if (push && (wr_ptr_r[ADDR_W-1:0] == ADDR_W'(entry))) begin
          pending_r[entry] <= (push_item.kind == ITEM_EVENT);
        end else if (release_now && (rel_ptr_r[ADDR_W-1:0] == ADDR_W'(entry))) begin
          pending_r[entry] <= 1'b0;
        end
      end
    end
  end

  // Release head
  // The entry at the release pointer is read a cycle ahead at both places
  // the pointer can take, with this cycle's push and clip applied, so that
  // the release compare starts at a register rather than behind the queue's
  // read mux. The copy matches the queue whenever an entry waits for release.
  logic   [ADDR_W-1:0] rel_stay;
  logic   [ADDR_W-1:0] rel_step;
  // verilator lint_off UNUSEDSIGNAL
  item_t               rel_stay_item;  // only its kind and window are kept
  item_t               rel_step_item;
  // verilator lint_on UNUSEDSIGNAL
  logic                push_at_stay;
  logic                push_at_step;
  stamp_t              rel_stay_stop;
  stamp_t              rel_step_stop;

  assign rel_stay = rel_ptr_r[ADDR_W-1:0];
  assign rel_step = rel_stay + 1'b1;
  assign rel_stay_item = mem_r[rel_stay];
  assign rel_step_item = mem_r[rel_step];
  assign push_at_stay = push && (wr_ptr_r[ADDR_W-1:0] == rel_stay);
  assign push_at_step = push && (wr_ptr_r[ADDR_W-1:0] == rel_step);
  assign rel_stay_stop = clip_entry[rel_stay] ? boundary_stamp : rel_stay_item.stop;
  assign rel_step_stop = clip_entry[rel_step] ? boundary_stamp : rel_step_item.stop;

  always_ff @(posedge queue_clk) begin
    if (release_now) begin
      rel_kind_r  <= push_at_step ? push_item.kind : rel_step_item.kind;
      rel_start_r <= push_at_step ? push_item.start : rel_step_item.start;
      rel_stop_r  <= push_at_step ? push_item.stop : rel_step_stop;
    end else begin
      rel_kind_r  <= push_at_stay ? push_item.kind : rel_stay_item.kind;
      rel_start_r <= push_at_stay ? push_item.start : rel_stay_item.start;
      rel_stop_r  <= push_at_stay ? push_item.stop : rel_stay_stop;
    end
  end

  // Released windows
  logic   window_valid_r;
  stamp_t window_start_r;
  stamp_t window_stop_r;

  always_ff @(posedge queue_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= 1'b0;
    end else begin
      window_valid_r <= release_now && (rel_kind_r == ITEM_EVENT);
    end
  end

  always_ff @(posedge queue_clk) begin
    if (release_now) begin
      window_start_r <= rel_start_r;
      window_stop_r  <= rel_stop_r;
    end
  end

  assign o_window_valid = window_valid_r;
  assign o_window_start = window_start_r;
  assign o_window_stop  = window_stop_r;

  // OCCUPANCY
  // Occupancy is set by the reader furthest behind. Every distance is
  // compared with each room limit less zero, one and two, and the room flags
  // pick one of the registered results by the pushes of this and the last
  // cycle, which the distances do not show yet. Pops of those cycles are
  // not seen either, which can only refuse an entry early. The flags are
  // registered because the push fans out to every queue entry.
  localparam int AHEAD = 3;  // pushes not yet counted, 0 to 2

  logic [AHEAD-1:0] item_fit;
  logic [AHEAD-1:0] trig_fit;
  logic             drained;
  logic [AHEAD-1:0] item_fit_r;
  logic [AHEAD-1:0] trig_fit_r;
  logic             drained_r;
  logic             drained_r2;
  ptr_t             used_now;

  always_comb begin
    ptr_t distance;
    item_fit = '1;
    trig_fit = '1;
    drained  = 1'b1;
    for (int reader = 0; reader < CONSUMERS; reader++) begin
      distance = wr_ptr_r - rd_ptr_r[reader];
      for (int pushes = 0; pushes < AHEAD; pushes++) begin
        item_fit[pushes] &= (distance < ptr_t'(ITEM_DEPTH - pushes));
        trig_fit[pushes] &= (distance < ptr_t'(TRIG_DEPTH - pushes));
      end
      drained &= (distance == '0);
    end
  end

  always_ff @(posedge queue_clk) begin
    if (!i_rst_n) begin
      item_fit_r <= '1;
      trig_fit_r <= '1;
      drained_r <= 1'b1;
      drained_r2 <= 1'b1;
      push_r <= 1'b0;
      push_r2 <= 1'b0;
      item_room_r <= 1'b1;
      trig_room_r <= 1'b1;
    end else if (!idle_r) begin
      item_fit_r <= item_fit;
      trig_fit_r <= trig_fit;
      drained_r <= drained;
      drained_r2 <= drained_r;
      push_r <= push;
      push_r2 <= push_r;
      if (push && push_r) begin
        item_room_r <= item_fit_r[2];
        trig_room_r <= trig_fit_r[2];
      end else if (push || push_r) begin
        item_room_r <= item_fit_r[1];
        trig_room_r <= trig_fit_r[1];
      end else begin
        item_room_r <= item_fit_r[0];
        trig_room_r <= trig_fit_r[0];
      end
    end
  end

  // The queue counts as empty only when no push of the last two cycles can
  // still be missing from the occupancy.
  assign o_queue_empty = drained_r2 && !push && !push_r && !push_r2;
  assign o_next_number = number_r;

  // Exact occupancy for the assertions
  always_comb begin
    used_now = '0;
    for (int reader = 0; reader < CONSUMERS; reader++) begin
      if (ptr_t'(wr_ptr_r - rd_ptr_r[reader]) > used_now) begin
        used_now = wr_ptr_r - rd_ptr_r[reader];
      end
    end
  end

  // READ PORTS
  // Both possible next heads are read ahead, so a reader's pop only steers
  // the last mux.
  logic  [CONSUMERS-1:0] item_valid_r;
  item_t [CONSUMERS-1:0] item_r;

  for (genvar reader = 0; reader < CONSUMERS; reader++) begin : g_reader
    ptr_t  rd_next;
    item_t stay_item;
    item_t next_item;

    assign rd_next   = rd_ptr_r[reader] + 1'b1;
    assign stay_item = mem_r[rd_ptr_r[reader][ADDR_W-1:0]];
    assign next_item = mem_r[rd_next[ADDR_W-1:0]];

    always_ff @(posedge queue_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r[reader] <= '0;
        item_valid_r[reader] <= 1'b0;
      end else if (i_item_pop[reader]) begin
        rd_ptr_r[reader] <= rd_next;
        item_valid_r[reader] <= (rd_next != rel_ptr_r);
      end else if (!idle_r) begin
        item_valid_r[reader] <= (rd_ptr_r[reader] != rel_ptr_r);
      end
    end

    always_ff @(posedge queue_clk) begin
      if (!idle_r) begin
        item_r[reader] <= i_item_pop[reader] ? next_item : stay_item;
      end
    end
  end

  assign o_item_valid = item_valid_r;
  assign o_item = item_r;

  // STALE HORIZON
  // A group that has read every released item may free every hit older than
  // this stamp. Any trigger still in the pipeline has a window start after
  // it, and a latency that changed at the boundary is covered by the larger
  // one. Windows not yet released start no earlier than the oldest of them.
  logic   [TRIG_LAT_W-1:0] stale_lat;
  logic   [  TRIG_LAT_W:0] stale_span_r;  // latency plus margin, a cycle ahead
  stamp_t                  stale_base_r;
  stamp_t                  stale_stamp_r;
  logic   [NUM_GROUPS-1:0] stale_valid_r;
  logic                    held;

  assign stale_lat = ((count_cycle < CYCLE_W'(2 * TRIG_PUSH_LATENCY)) && (prev_lat_r > i_trig_lat))
      ? prev_lat_r : i_trig_lat;
  assign held = (rel_ptr_r != wr_ptr_r) && !at_or_after(rel_start_r, stale_base_r);

  always_ff @(posedge queue_clk) begin
    if (!i_rst_n) begin
      stale_span_r  <= '0;
      stale_base_r  <= '0;
      stale_stamp_r <= '0;
      stale_valid_r <= '0;
    end else if (!idle_r) begin
      stale_span_r  <= (TRIG_LAT_W + 1)'(stale_lat) + (TRIG_LAT_W + 1)'(STALE_MARGIN);
      stale_base_r  <= count20 - stamp_t'(stale_span_r);
      stale_stamp_r <= held ? rel_start_r : stale_base_r;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        stale_valid_r[group] <= (mode_r == READOUT_TRIGGERED) && !push
            && (rd_ptr_r[group] == rel_ptr_r);
      end
    end
  end

  assign o_stale_valid = stale_valid_r;
  assign o_stale_stamp = stale_stamp_r;

  // ASSERTIONS
  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_item_pop & ~item_valid_r) == '0);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> used_now < ptr_t'(ITEM_DEPTH));

  a_pin_ignored_at_coincidence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pin_edge && !i_internal && (source_at_trigger == SOURCE_COINCIDENCE) |=> !s1_valid_r);

  a_pin_taken_otherwise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pin_edge && (source_at_trigger != SOURCE_COINCIDENCE) |=> s1_valid_r);

  a_triggers_limited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_push |-> used_now < ptr_t'(TRIG_DEPTH));

  a_release_head_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel_ptr_r != wr_ptr_r) |->
      (rel_kind_r == mem_r[rel_ptr_r[ADDR_W-1:0]].kind)
      && (rel_start_r == mem_r[rel_ptr_r[ADDR_W-1:0]].start)
      && (rel_stop_r == mem_r[rel_ptr_r[ADDR_W-1:0]].stop));

  a_release_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(rel_ptr_r - rd_ptr_r[0]) <= ptr_t'(wr_ptr_r - rd_ptr_r[0]));

  a_one_switch_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(to_events && to_frames));

  a_no_trigger_with_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trig_push && (to_events || to_frames)));

  // The register block applies a readout change only with room in the
  // frame's last cycle. The room holds until the switch, because only
  // triggers push meanwhile and they stop at 16 places.
  a_switch_finds_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (at_events_cycle_r && (mode_r == READOUT_TRIGGERLESS) && (i_readout == READOUT_TRIGGERED))
      || (at_frames_cycle_r && (mode_r == READOUT_TRIGGERED) && (i_readout == READOUT_TRIGGERLESS))
      |-> item_room_r);

  a_room_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_r && !$past(
      idle_r
  ) |=> item_room_r == ($past(
      used_now, 2
  ) + ptr_t'(push_r) + ptr_t'(push_r2) < ptr_t'(ITEM_DEPTH)) && trig_room_r == ($past(
      used_now, 2
  ) + ptr_t'(push_r) + ptr_t'(push_r2) < ptr_t'(TRIG_DEPTH)));

  a_idle_triggerless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r |-> (mode_r == READOUT_TRIGGERLESS) && (i_readout == READOUT_TRIGGERLESS));

  a_idle_no_queue_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r |-> !push && !release_now && (i_item_pop == '0));

  a_idle_nothing_to_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r |-> (item_valid_r == '0) && drained_r2 && (stale_valid_r == '0));

  a_idle_nothing_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_r |-> pending_r == '0);

  a_awake_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_cycle == '0) |-> !idle_r);

  a_prev_frame_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_prev_frame_r == (count_cycle < CYCLE_W'(TRIG_STAMP_LATENCY)));

  a_edge_masked_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !pin_edge [* TRIG_STAMP_LATENCY]);

  a_edge_armed_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* TRIG_STAMP_LATENCY + 1] |-> pin_edge == (sync && !sync_r));

  a_edge_seen_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r && o_trig_seen |=> number_r == $past(
      number_r
  ) + 1'b1);

endmodule
