// Proof wrapper of the frame merger's close side in triggered readout.
module tw_formal_event (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_grp_valid,
    input tw_pkg::grp_word_t i_grp_word,
    input logic i_word_ready,
    input logic i_item_valid,
    input tw_pkg::item_t i_item
);

  import tw_pkg::*;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TRIG_WIN_W+11:0] wait_t;

  // RESET AND COUNT
  logic   start_r = 1'b1;
  count_t count_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + count_t'(1);
    end
  end

  // DESIGN
  logic item_pop;
  logic [1:0] drain_lost;
  logic grp_ready;
  logic word_valid;
  logic [WORD_W-1:0] word;
  walk_sel_t word_walk;
  logic emit_events;

  tw_frame_merger #(
      .NUM_GROUPS  (1),
      .NUM_CHANNELS(2)
  ) u_merger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count           (count_r),
      .i_grp_valid       (i_grp_valid),
      .i_grp_word        (i_grp_word),
      .o_grp_ready       (grp_ready),
      .o_word_valid      (word_valid),
      .o_word            (word),
      .o_word_walk       (word_walk),
      .i_word_ready      (i_word_ready),
      .o_emit_events     (emit_events),
      .o_drain_lost      (drain_lost),
      .i_close_item_valid(i_item_valid),
      .i_close_item      (i_item),
      .o_close_item_pop  (item_pop),
      .i_emit_item_valid (1'b0),
      .i_emit_item       ('0),
      .o_emit_item_pop   ()
  );

  // The walk selection and the readout flag only feed the time-walk unit,
  // which these proofs leave out.
  logic merger_unused;
  assign merger_unused = ^{word_walk, emit_events};

  // READOUT MODE SEEN AT THE QUEUE
  logic  in_events_r;
  logic  event_waiting;
  wait_t wait_r;
  item_t item_r;
  logic  item_valid_r;
  logic  pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_events_r <= 1'b0;
    end else if (item_pop && i_item.kind == ITEM_TO_EVENTS) begin
      in_events_r <= 1'b1;
    end else if (item_pop && i_item.kind == ITEM_TO_FRAMES) begin
      in_events_r <= 1'b0;
    end
  end

  assign event_waiting = in_events_r && i_item_valid && i_item.kind == ITEM_EVENT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !event_waiting || item_pop) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_r + wait_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    item_r <= i_item;
    item_valid_r <= i_item_valid && i_rst_n;
    pop_r <= item_pop;
  end

  // QUEUE RULES
  // The head of the readout queue stays until the merger pops it. A switch
  // is never queued behind another switch of the same direction.
  always_comb begin
    assume (i_rst_n == !start_r);
    if (!start_r && item_valid_r && !pop_r) begin
      assume (i_item_valid && i_item == item_r);
    end
    if (!start_r && i_item_valid) begin
      assume (i_item.kind != 2'd3);
      assume (in_events_r ? i_item.kind != ITEM_TO_EVENTS : i_item.kind == ITEM_TO_EVENTS);
    end
  end

  // INDUCTION INVARIANTS
  // The deadline register counts down from the window length plus the
  // deadline, which k-induction cannot find by itself.
  logic [BUF_STAMP_W-1:0] remaining;

  assign remaining = u_merger.deadline_r - count_r[BUF_STAMP_W-1:0];

  always_comb begin
    if (!start_r) begin
      a_cursor_mode : assert (u_merger.u_close_cursor.in_events_r == in_events_r);
      a_armed_while_waiting : assert (u_merger.armed_r == (event_waiting && wait_r != '0));
      if (u_merger.armed_r) begin
        a_deadline_counts_down :
        assert (wait_t'(remaining) + wait_r == wait_t'(i_item.trig_win) + wait_t'(EVENT_DEADLINE));
      end
    end
  end

  // PROPERTIES
  a_event_closed_by_deadline :
  assert property (@(posedge i_clk) start_r || !event_waiting
      || wait_r <= wait_t'(i_item.trig_win) + wait_t'(EVENT_DEADLINE));

endmodule
