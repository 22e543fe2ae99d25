// Busy state of the two time-walk banks, as the host sees it in WALK_STAT.
module tw_walk_busy (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [   tw_pkg::FRAME_W-1:0] i_frame,        // current frame number
    input  logic                          i_bank,         // active MODE.walk_bank
    input  logic                          i_clearing,
    // words taken in by the time-walk unit
    input  logic                          i_word_accept,
    input  logic [    tw_pkg::WORD_W-1:0] i_word,
    // readout state
    input  logic [   tw_pkg::EVENT_W-1:0] i_next_number,
    input  logic                          i_queue_empty,
    input  logic                          i_emit_events,
    output logic [tw_pkg::WALK_BANKS-1:0] o_busy
);

  import tw_pkg::*;

  // A trigger at t takes its number at the end of cycle t + 2, so the count
  // read in cycle B + NUMBER_CYCLE is the number of the first trigger at or
  // after B + TRIG_LAT_MAX + 1. Every window of such a trigger starts after B.
  localparam int TRIG_LAT_MAX = 2 ** TRIG_LAT_W - 1;
  localparam int NUMBER_CYCLE = TRIG_LAT_MAX + TRIG_STAMP_LATENCY + 1;
  localparam int QUIET_CYCLE = TRIG_LAT_MAX + 1 + 16;  // every trigger before is in the queue
  localparam int SINCE_W = $clog2(QUIET_CYCLE + 1);

  // SWITCH
  logic bank_r;
  logic switch_now;

  assign switch_now = (i_bank != bank_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_r <= 1'b0;
    else if (switch_now) bank_r <= i_bank;
  end

  // DRAIN STATE
  // The bank left at the last switch stays busy until no word from before
  // that switch can reach the unit.
  logic draining_r;
  logic [FRAME_W-1:0] switch_frame_r;
  logic [SINCE_W-1:0] since_r;
  logic number_ready_r;
  logic [EVENT_W-1:0] first_number_r;  // first trigger whose window starts after the switch
  logic drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
    end else if (switch_now) begin
      draining_r <= 1'b1;
    end else if (drained) begin
      draining_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (switch_now) switch_frame_r <= i_frame;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
      number_ready_r <= 1'b0;
    end else if (switch_now) begin
      since_r <= SINCE_W'(1);
      number_ready_r <= 1'b0;
    end else if (draining_r && since_r != SINCE_W'(QUIET_CYCLE)) begin
      since_r <= since_r + 1'b1;
      if (since_r == SINCE_W'(NUMBER_CYCLE)) number_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (draining_r && since_r == SINCE_W'(NUMBER_CYCLE)) first_number_r <= i_next_number;
  end

  // HEADERS TAKEN IN
  // verilator lint_off UNUSEDSIGNAL
  header_word_t in_header;  // only the kind and number are read
  // verilator lint_on UNUSEDSIGNAL
  logic header_r;
  logic header_event_r;
  logic [FRAME_W-1:0] header_number_r;

  assign in_header = i_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) header_r <= 1'b0;
    else header_r <= draining_r && i_word_accept && (in_header.tag == TAG_HEADER);
  end

  always_ff @(posedge i_clk) begin
    if (draining_r && i_word_accept && (in_header.tag == TAG_HEADER)) begin
      header_event_r  <= in_header.is_event;
      header_number_r <= in_header.number;
    end
  end

  // RELEASE
  // Numbers are compared modulo 2^40, so a header is fresh when its number
  // is the newer one (the difference has its top bit clear). Both numbers
  // wrap after about 90 days of frames.
  logic [FRAME_W-1:0] frame_since;
  logic [EVENT_W-1:0] event_since;
  logic fresh_frame;
  logic fresh_event;
  logic quiet;

  assign frame_since = header_number_r - switch_frame_r;
  assign event_since = EVENT_W'(header_number_r) - first_number_r;
  assign fresh_frame = header_r && !header_event_r && !frame_since[FRAME_W-1];
  assign fresh_event = header_r && header_event_r && number_ready_r && !event_since[EVENT_W-1];
  assign quiet = (since_r == SINCE_W'(QUIET_CYCLE)) && i_emit_events && i_queue_empty;
  assign drained = draining_r && (fresh_frame || fresh_event || quiet);

  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      o_busy[bank] = i_clearing || (i_bank == 1'(bank))
          || ((draining_r || switch_now) && (i_bank != 1'(bank)));
    end
  end

  // ASSERTIONS
  in_force_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy[i_bank]);

  switch_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_now |=> draining_r && since_r == SINCE_W'(1) && !number_ready_r);

  number_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      number_ready_r |-> since_r > SINCE_W'(NUMBER_CYCLE));

endmodule
