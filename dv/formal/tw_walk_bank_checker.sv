// Simulation twin of the walk_bank proof: bank accesses against a model of the busy rule.
module tw_walk_bank_checker #(
    parameter int NUM_CHANNELS = 8
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic               [   tw_pkg::COUNT_W-1:0] i_count,
    input logic                                        i_bank,         // active MODE.walk_bank
    input logic               [tw_pkg::WALK_BANKS-1:0] i_busy,
    input logic                                        i_clearing,
    input logic               [   tw_pkg::EVENT_W-1:0] i_next_number,
    input logic                                        i_queue_empty,
    input logic                                        i_emit_events,
    input logic                                        i_word_valid,
    input logic               [    tw_pkg::WORD_W-1:0] i_word,
    input logic                                        i_word_walk,
    input logic                                        i_word_bank,
    input logic                                        i_word_ready,
    input logic               [tw_pkg::WALK_BANKS-1:0] i_hit_read,
    input logic               [tw_pkg::WALK_BANKS-1:0] i_host_en,
    input logic               [tw_pkg::WALK_BANKS-1:0] i_host_we,
    input tw_pkg::walk_ctrl_t [tw_pkg::WALK_BANKS-1:0] i_walk_ctrl
);

  import tw_pkg::*;

  localparam int WORDS = NUM_CHANNELS * WALK_SEGMENTS;
  localparam int CLEAR_W = $clog2(WORDS) + 1;
  localparam int NUMBER_SINCE = 2 ** TRIG_LAT_W + TRIG_STAMP_LATENCY;
  localparam int QUIET_SINCE = 2 ** TRIG_LAT_W + 16;
  localparam int SINCE_W = $clog2(QUIET_SINCE + 1);
  localparam int FREE_CYCLES = 4;
  localparam int AGE_W = 3;

  logic [FRAME_W-1:0] frame;
  logic frame_first;

  assign frame = i_count[COUNT_W-1:CYCLE_W];
  assign frame_first = (i_count[CYCLE_W-1:0] == '0);

  // CLEARING PASS
  logic [CLEAR_W-1:0] cleared_r;
  logic clear_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cleared_r <= '0;
    else if (clear_running) cleared_r <= cleared_r + 1'b1;
  end

  assign clear_running = (cleared_r < CLEAR_W'(WORDS));

  // NUMBER ORDER
  // Of two numbers less than 2^39 apart, the newer one lies less than 2^39
  // ahead of the other, modulo 2^40.
  function automatic logic newer(input logic [FRAME_W-1:0] number, input logic [FRAME_W-1:0] than);
    logic [FRAME_W-1:0] distance;
    distance = number - than;
    return !distance[FRAME_W-1];
  endfunction

  // BANK IN FORCE AND BANK LEFT
  logic in_force_prev_r;
  logic switch_now;
  logic left_r;
  logic left;
  logic [FRAME_W-1:0] left_frame_r;
  logic [FRAME_W-1:0] left_frame;
  logic [SINCE_W-1:0] since_r;
  logic [SINCE_W-1:0] since;
  logic late_valid_r;
  logic [EVENT_W-1:0] late_number_r;
  logic accept;
  header_word_t in_header;
  logic header_in;
  logic release_frame;
  logic release_event;
  logic release_quiet;
  logic released;
  logic [AGE_W-1:0] free_age_r;

  assign switch_now = (i_bank != in_force_prev_r);
  assign left = switch_now || left_r;
  assign left_frame = switch_now ? frame : left_frame_r;
  assign since = switch_now ? '0 : since_r;

  assign accept = i_word_valid && i_word_ready;
  assign in_header = i_word;
  assign header_in = accept && (in_header.tag == TAG_HEADER);
  assign release_frame = header_in && !in_header.is_event && newer(in_header.number, left_frame);
  assign release_event = header_in && in_header.is_event && !switch_now && late_valid_r && newer(
      in_header.number, late_number_r
  );
  assign release_quiet = (since == SINCE_W'(QUIET_SINCE)) && i_emit_events && i_queue_empty;
  assign released = left && (release_frame || release_event || release_quiet);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_force_prev_r <= 1'b0;
      left_r <= 1'b0;
      since_r <= '0;
      late_valid_r <= 1'b0;
      free_age_r <= '1;
    end else begin
      in_force_prev_r <= i_bank;
      left_r <= left && !released;
      if (left && since != SINCE_W'(QUIET_SINCE)) since_r <= since + 1'b1;
      if (switch_now) late_valid_r <= 1'b0;
      else if (left && since == SINCE_W'(NUMBER_SINCE)) late_valid_r <= 1'b1;
      if (released) free_age_r <= '0;
      else if (free_age_r != '1) free_age_r <= free_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (switch_now) left_frame_r <= frame;
    if (left && !switch_now && since == SINCE_W'(NUMBER_SINCE)) late_number_r <= i_next_number;
  end

  logic [WALK_BANKS-1:0] model_busy;
  logic [WALK_BANKS-1:0] model_left;
  logic [WALK_BANKS-1:0] holds_hits;
  logic [WALK_BANKS-1:0] barred;
  logic [WALK_BANKS-1:0] holds_hits_r;

  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      model_left[bank] = left && (i_bank != 1'(bank));
      holds_hits[bank] = (i_bank == 1'(bank)) || model_left[bank];
      model_busy[bank] = !i_rst_n || clear_running || holds_hits[bank];
      barred[bank] = !i_rst_n || clear_running || model_left[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    holds_hits_r <= i_rst_n ? holds_hits : '0;
  end

  // WORDS INTO THE UNIT
  // The proof assumes these of the readout, so they are checked here.
  hit_word_t in_hit;
  logic in_correct;

  assign in_hit = i_word;
  assign in_correct = (in_hit.tag == TAG_HIT) && (in_hit.edge_type == EDGE_TOT) && i_word_walk
      && !in_hit.flags.raw && !in_hit.flags.tot_ovf;

  a_hit_bank_holds_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && in_correct |->
      !clear_running && holds_hits[i_word_bank] && holds_hits_r[i_word_bank]);

  a_frame_header_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_in && !in_header.is_event |->
      newer(
      frame, in_header.number
  ) && !(frame_first && in_header.number == frame));

  a_event_header_numbered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_in && in_header.is_event |->
      newer(
      i_next_number, in_header.number
  ) && in_header.number != i_next_number);

  // PROPERTIES
  a_clearing_as_specified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clearing == clear_running);

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_bank
    a_busy_as_specified :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) model_busy[bank] |-> i_busy[bank]);

    a_free_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_busy[bank] && !model_busy[bank] |-> free_age_r < AGE_W'(FREE_CYCLES));

    a_access_free_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_en[bank] |-> $past(
        !model_busy[bank]
    ));

    a_write_not_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_host_en[bank] && i_host_we[bank] |-> !barred[bank]);

    a_no_access_clearing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clearing && i_host_en[bank]));

    a_no_hit_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hit_read[bank] && i_host_en[bank]));

    a_ctrl_free_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && i_walk_ctrl[bank] != $past(
        i_walk_ctrl[bank]
    ) |-> $past(
        !barred[bank]
    ) && $past(
        !model_busy[bank], 2
    ));
  end

  // Accesses seen, for the end of the run
  int switches = 0;
  int releases = 0;
  int host_writes = 0;
  int host_reads = 0;
  int hit_reads = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      switches <= switches + int'(switch_now);
      releases <= releases + int'(released);
      host_writes <= host_writes + $countones(i_host_en & i_host_we);
      host_reads <= host_reads + $countones(i_host_en & ~i_host_we);
      hit_reads <= hit_reads + $countones(i_hit_read);
    end
  end

  final begin
    $display(
        "WALK BANK CHECKER: %0d switches, %0d freed, %0d host writes, %0d host reads, %0d hit reads",
        switches, releases, host_writes, host_reads, hit_reads);
  end

endmodule
