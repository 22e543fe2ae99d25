// Bank busy state against the release rule, with frame and trigger numbers started near their wrap.
module tw_walk_busy_bench (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int NUMBER_W = 40;
  localparam longint EVENT_GAP = 8192;  // a freeing event's trigger is at least B + this
  localparam longint QUIET_FROM = 8208;  // the idle readout queue frees from B + this
  localparam longint FREE_CYCLES = 4;  // freeing event to a free bank
  localparam int NUMBER_DELAY = 2;  // a trigger at t takes its number at the end of t + 2
  localparam logic [NUMBER_W-1:0] LAST = '1;  // the number before the wrap

  // DEVICE UNDER TEST
  logic rst_n;
  logic [NUMBER_W-1:0] frame;
  logic bank;
  logic clearing;
  logic word_accept;
  logic [63:0] word;
  logic [NUMBER_W-1:0] next_number;
  logic queue_empty;
  logic emit_events;
  logic [1:0] busy;

  tw_walk_busy u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_frame      (frame),
      .i_bank       (bank),
      .i_clearing   (clearing),
      .i_word_accept(word_accept),
      .i_word       (word),
      .i_next_number(next_number),
      .i_queue_empty(queue_empty),
      .i_emit_events(emit_events),
      .o_busy       (busy)
  );

  // MODEL
  longint cycle;
  bit bank_prev;
  bit left;
  logic [NUMBER_W-1:0] left_frame;
  longint left_cycle;
  longint release_cycle;
  longint trigger_cycle[logic [NUMBER_W-1:0]];
  longint numbering[$];  // trigger cycles waiting for their number

  int count_releases;
  int count_kept;  // headers that must not free the bank

  // The newer of two numbers less than 2^39 apart lies less than 2^39
  // ahead of the other, modulo 2^40.
  function automatic bit newer_or_equal(logic [NUMBER_W-1:0] number, logic [NUMBER_W-1:0] than);
    logic [NUMBER_W-1:0] distance;
    distance = number - than;
    return !distance[NUMBER_W-1];
  endfunction

  function automatic bit frees(bit switch_now);
    logic [NUMBER_W-1:0] number;
    bit is_header;
    number = word[NUMBER_W-1:0];
    is_header = word_accept && word[63:62] == 2'b01 && !switch_now;
    if (is_header && !word[61] && newer_or_equal(number, left_frame)) return 1'b1;
    if (is_header && word[61] && trigger_cycle.exists(
            number
        ) && trigger_cycle[number] >= left_cycle + EVENT_GAP) begin
      return 1'b1;
    end
    return cycle >= left_cycle + QUIET_FROM && emit_events && queue_empty;
  endfunction

  // ONE CYCLE
  // Inputs change just after the rising edge and hold for the cycle. The
  // busy output is checked against the rule, and the model then takes the
  // cycle's end.
  task automatic step();
    bit switch_now;
    bit held_left;
    @(negedge clk);
    #10;
    switch_now = rst_n && (bank != bank_prev);
    held_left  = left || switch_now;
    if (switch_now) begin
      left_frame = frame;
      left_cycle = cycle;
    end
    if (rst_n) begin
      for (int index = 0; index < 2; index++) begin
        bit model_busy;
        bit late;
        model_busy = clearing || bank == 1'(index) || (held_left && bank != 1'(index));
        late = release_cycle >= 0 && cycle < release_cycle + FREE_CYCLES && bank != 1'(index);
        if (model_busy && busy[index] !== 1'b1) begin
          errors++;
          $error("TB busy cycle %0d: bank %0d free, the rule holds it busy (left at %0d)", cycle,
                 index, left_cycle);
        end
        if (!model_busy && busy[index] !== 1'b0 && !late) begin
          errors++;
          $error("TB busy cycle %0d: bank %0d busy, the rule freed it at %0d", cycle, index,
                 release_cycle);
        end
      end
    end

    if (!rst_n) begin
      bank_prev = 1'b0;
      left = 1'b0;
      release_cycle = -1;
    end else begin
      bank_prev = bank;
      left = held_left;
      if (held_left && frees(switch_now)) begin
        left = 1'b0;
        release_cycle = cycle;
        count_releases++;
      end
    end

    if (numbering.size() > 0 && numbering[0] + NUMBER_DELAY == cycle) begin
      trigger_cycle[next_number] = numbering.pop_front();
    end
    @(posedge clk);
    #1;
    if (trigger_cycle.exists(next_number)) next_number = next_number + 1'b1;
    cycle++;
    word_accept = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic header(bit is_event, logic [NUMBER_W-1:0] number);
    word = '0;
    word[63:62] = 2'b01;
    word[61] = is_event;
    word[NUMBER_W-1:0] = number;
    word_accept = 1'b1;
    step();
  endtask

  // A header that the rule says must not free the bank
  task automatic stale_header(bit is_event, logic [NUMBER_W-1:0] number);
    int releases;
    releases = count_releases;
    header(is_event, number);
    idle($urandom_range(12, 6));
    if (count_releases != releases || !left) begin
      errors++;
      $error("TB busy: the stale header %0d freed the bank in the model", number);
    end
    count_kept++;
  endtask

  // A header that frees the bank, and the bank then free
  task automatic fresh_header(bit is_event, logic [NUMBER_W-1:0] number);
    int releases;
    releases = count_releases;
    header(is_event, number);
    idle(FREE_CYCLES + 2);
    if (count_releases != releases + 1) begin
      errors++;
      $error("TB busy: the fresh header %0d did not free the bank in the model", number);
    end
  endtask

  task automatic trigger();
    numbering.push_back(cycle);
    step();
  endtask

  // Reset with the numbers preset, then the clearing pass
  task automatic restart(logic [NUMBER_W-1:0] first_frame, logic [NUMBER_W-1:0] first_number);
    rst_n = 1'b0;
    bank = 1'b0;
    clearing = 1'b1;
    word_accept = 1'b0;
    emit_events = 1'b0;
    queue_empty = 1'b0;
    frame = first_frame;
    next_number = first_number;
    numbering.delete();
    trigger_cycle.delete();
    idle(3);
    rst_n = 1'b1;
    idle($urandom_range(20, 8));
    clearing = 1'b0;
    idle($urandom_range(10, 2));
  endtask

  task automatic boundary(bit switch_bank);
    frame = frame + 1'b1;
    if (switch_bank) bank = !bank;
    step();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    cycle = 0;
    count_releases = 0;
    count_kept = 0;
    release_cycle = -1;
    word = '0;

    // Switch in the last frame before the wrap, freed by frame 0
    restart(LAST - 1, 0);
    boundary(1'b1);
    idle($urandom_range(8, 2));
    stale_header(1'b0, LAST - 1);
    boundary(1'b0);
    idle($urandom_range(8, 2));
    fresh_header(1'b0, 0);

    // Switch in frame 0, a header of the frame before the wrap keeps it
    restart(LAST, 0);
    boundary(1'b1);
    idle($urandom_range(8, 2));
    stale_header(1'b0, LAST);
    fresh_header(1'b0, 0);
    boundary(1'b1);
    idle($urandom_range(8, 2));
    stale_header(1'b0, 0);
    fresh_header(1'b0, 1);

    // Event numbers: the first trigger at B + 8192 or later takes number 0
    restart(LAST - 6, LAST - 1);
    emit_events = 1'b1;
    boundary(1'b1);
    idle($urandom_range(30, 5));
    trigger();
    idle(int'(EVENT_GAP) - 50);
    trigger();
    while (cycle < left_cycle + EVENT_GAP) step();
    trigger();
    idle(20);
    stale_header(1'b1, LAST - 1);
    stale_header(1'b1, LAST);
    fresh_header(1'b1, 0);

    // Event numbers: the first such trigger takes the last number, and an
    // event after the wrap frees the bank
    restart(17, LAST - 1);
    emit_events = 1'b1;
    boundary(1'b1);
    idle($urandom_range(30, 5));
    trigger();
    while (cycle < left_cycle + EVENT_GAP + 40) step();
    trigger();
    idle($urandom_range(20, 5));
    trigger();
    idle(20);
    stale_header(1'b1, LAST - 1);
    fresh_header(1'b1, 0);

    // Idle readout queue
    restart(2, 3);
    emit_events = 1'b1;
    queue_empty = 1'b1;
    boundary(1'b1);
    stale_header(1'b0, 1);
    while (cycle < left_cycle + QUIET_FROM + FREE_CYCLES + 2) step();
    if (count_releases != 6) begin
      errors++;
      $error("TB busy: %0d banks freed, expected 6", count_releases);
    end

    $display("RESULT walk busy: %0d cycles, %0d banks freed, %0d stale headers kept them busy",
             cycle, count_releases, count_kept);
    done = 1'b1;
  end

endmodule
