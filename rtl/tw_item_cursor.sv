// Walks the readout sequence of frames and events for one reader of the readout queue.
module tw_item_cursor (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [tw_pkg::COUNT_W-1:0] i_count,
    // readout queue head
    input  logic                                i_item_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The window and trigger fields are read by the cursor's owner.
    input  tw_pkg::item_t                       i_item,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                o_item_pop,
    // current frame or event
    output logic                                o_valid,
    output logic                                o_is_event,
    output logic          [tw_pkg::FRAME_W-1:0] o_frame,
    output logic          [tw_pkg::FRAME_W-1:0] o_frame_next,
    input  logic                                i_done
);

  import tw_pkg::*;

  // The queue shows a switch to events a few cycles after its boundary, so a
  // frame counts as decided only after this many cycles of it.
  localparam logic [CYCLE_W-1:0] DECIDE_CYCLE = CYCLE_W'(2 * TRIG_PUSH_LATENCY);
  localparam int LOW_W = FRAME_W / 2;
  localparam int HIGH_W = FRAME_W - LOW_W;

  // The 40-bit increments are split in halves, and the high half is chosen
  // after both halves are ready, so that no carry ripples across all bits.
  function automatic logic [FRAME_W-1:0] frame_plus_one(input logic [FRAME_W-1:0] frame);
    logic [ LOW_W-1:0] low;
    logic [HIGH_W-1:0] high;
    {high, low} = frame;
    return {(&low) ? high + HIGH_W'(1) : high, low + LOW_W'(1)};
  endfunction

  function automatic logic [FRAME_W-1:0] frame_plus_two(input logic [FRAME_W-1:0] frame);
    logic [ LOW_W-1:0] low;
    logic [HIGH_W-1:0] high;
    {high, low} = frame;
    return {(&low[LOW_W-1:1]) ? high + HIGH_W'(1) : high, low + LOW_W'(2)};
  endfunction

  logic in_events_r;
  logic [FRAME_W-1:0] frame_r;
  logic [FRAME_W-1:0] frame_next_r;
  logic [FRAME_W-1:0] frame_after_r;  // frame_r + 2
  logic [FRAME_W-1:0] item_next;
  logic [FRAME_W-1:0] item_after;
  logic [FRAME_W-1:0] after_next;
  logic [FRAME_W-1:0] count_frame;
  logic decided;
  logic switch_here;
  logic frame_valid;
  logic event_valid;
  logic to_frames;

  assign count_frame = i_count[COUNT_W-1:CYCLE_W];
  assign decided = (count_frame != frame_r) || (i_count[CYCLE_W-1:0] >= DECIDE_CYCLE);
  assign switch_here = i_item_valid && (i_item.kind == ITEM_TO_EVENTS) && (i_item.number == frame_r);
  assign frame_valid = !in_events_r && decided && !switch_here;
  assign event_valid = in_events_r && i_item_valid && (i_item.kind == ITEM_EVENT);
  assign to_frames = in_events_r && i_item_valid && (i_item.kind == ITEM_TO_FRAMES);

  assign o_valid = frame_valid || event_valid;
  assign o_is_event = in_events_r;
  assign o_frame = frame_r;
  assign o_frame_next = frame_next_r;
  assign o_item_pop = (!in_events_r && switch_here) || to_frames || (event_valid && i_done);

  // NEXT FRAME NUMBERS
  // The frame after next is kept ready, so that a close only selects. The
  // increments of an item's number start at the item register and share no
  // adder with the close.
  assign item_next = frame_plus_one(i_item.number);
  assign item_after = frame_plus_two(i_item.number);
  assign after_next = frame_plus_one(frame_after_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_events_r <= 1'b0;
      frame_r <= '0;
      frame_next_r <= FRAME_W'(1);
      frame_after_r <= FRAME_W'(2);
    end else if (!in_events_r && switch_here) begin
      in_events_r <= 1'b1;
    end else if (to_frames) begin
      in_events_r <= 1'b0;
      frame_r <= i_item.number;
      frame_next_r <= item_next;
      frame_after_r <= item_after;
    end else if (frame_valid && i_done) begin
      frame_r <= frame_next_r;
      frame_next_r <= frame_after_r;
      frame_after_r <= after_next;
    end
  end

  // ASSERTIONS
  a_done_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> o_valid);

  a_no_switch_to_frames_in_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_events_r && i_item_valid |-> i_item.kind == ITEM_TO_EVENTS);

  a_no_switch_to_events_in_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_events_r && i_item_valid |-> i_item.kind != ITEM_TO_EVENTS);

  a_frame_next_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_next_r == frame_r + 1'b1);

  a_frame_after_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_after_r == frame_r + FRAME_W'(2));

endmodule
