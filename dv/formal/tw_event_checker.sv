// Checks that the merger closes each event by its deadline.
module tw_event_checker (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_close_item_valid,
    input tw_pkg::item_t i_close_item,
    input logic          o_close_item_pop
);

  import tw_pkg::*;

  typedef logic [TRIG_WIN_W+11:0] wait_t;

  // The queue head's switches tell the readout mode.
  logic  in_events_r;
  logic  event_waiting;
  wait_t wait_r;
  wait_t bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_events_r <= 1'b0;
    end else if (o_close_item_pop && i_close_item.kind == ITEM_TO_EVENTS) begin
      in_events_r <= 1'b1;
    end else if (o_close_item_pop && i_close_item.kind == ITEM_TO_FRAMES) begin
      in_events_r <= 1'b0;
    end
  end

  assign event_waiting = in_events_r && i_close_item_valid && i_close_item.kind == ITEM_EVENT;
  assign bound = wait_t'(i_close_item.trig_win) + wait_t'(EVENT_DEADLINE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !event_waiting || o_close_item_pop) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // ASSERTIONS
  a_event_closed_by_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_waiting && wait_r == bound |-> o_close_item_pop);

  a_event_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_waiting && !o_close_item_pop |=> i_close_item_valid && i_close_item == $past(
      i_close_item
  ));

endmodule
