// Testbench of the readout formatter against a trailer and CRC model.
module tb_formatter;

  import tw_pkg::*;

  // LOSS INPUT AND TRAILER LIMITS
  // The full build sums up to seven losses a cycle from each of 64 channels.
  localparam int LOSS_MAX = NUM_CHANNELS_MAX * (2 ** LOST_W - 1);
  localparam int SUM_W = $clog2(LOSS_MAX + 1);
  localparam longint COUNT_MAX = 2 ** CNT_W - 1;
  localparam logic [31:0] CRC_CHECK = 32'hCBF4_3926;  // CRC-32 of "123456789"

  // The specification leaves free how many cycles a loss takes to reach the
  // trailer, so a loss is only required in a trailer accepted at least this
  // many cycles after it. Later losses may go to this trailer or the next.
  localparam int SETTLE = 4;

  // RUN SETTINGS
  int random_frames = 100;
  int directed = 0;  // saturation cases ahead of the random frames
  int valid_pct = 80;
  int ready_pct = 70;
  int full_rate = 0;  // input never held back while tready stays high
  int cluster_pct = 0;  // share of cluster words among the body words
  longint max_cycles = 4000000;

  // DUT PORTS
  logic clk;
  logic rst_n = 1'b0;
  logic word_valid;
  logic [WORD_W-1:0] word;
  logic word_ready;
  logic [SUM_W-1:0] lost_inc;
  logic [63:0] axis_tdata;
  logic axis_tvalid;
  logic axis_tlast;
  logic axis_tready;

  tw_formatter #(
      .SUM_W(SUM_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_word_valid (word_valid),
      .i_word       (word),
      .o_word_ready (word_ready),
      .i_lost_inc   (lost_inc),
      .o_axis_tdata (axis_tdata),
      .o_axis_tvalid(axis_tvalid),
      .o_axis_tlast (axis_tlast),
      .i_axis_tready(axis_tready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // REFERENCE CRC
  // Written bytewise from the zlib definition, independent of the package.
  function automatic logic [31:0] crc_byte(logic [31:0] crc_in, logic [7:0] data);
    logic [31:0] crc;
    crc = crc_in ^ {24'h0, data};
    for (int k = 0; k < 8; k++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_word(logic [31:0] crc_in, logic [63:0] data);
    logic [31:0] crc = crc_in;
    for (int b = 0; b < 8; b++) crc = crc_byte(crc, data[8*b+:8]);
    return crc;
  endfunction

  // WORD BUILDERS
  // Bit positions as in the word tables of the interface specification.
  function automatic logic [63:0] header_word(bit is_event, logic [FRAME_W-1:0] number);
    logic        cut;
    logic [19:0] stamp;
    cut   = is_event ? 1'($urandom_range(1)) : 1'b0;
    stamp = is_event ? 20'($urandom) : 20'h0;
    return {2'b01, 1'(is_event), cut, stamp, number};
  endfunction

  function automatic logic [63:0] hit_word();
    logic [ 1:0] edge_type;
    logic [23:0] width;
    edge_type = 2'($urandom_range(2));
    width = (edge_type == 2'd2) ? {3'b000, 21'($urandom)} : 24'h0;
    return {
      2'b10, 6'($urandom), edge_type, 3'($urandom), 3'b000, 12'($urandom), 12'($urandom), width
    };
  endfunction

  // A cluster of 2 to 8 neighbours within one group of eight, with its
  // earliest member among the arrived ones
  function automatic logic [63:0] cluster_word();
    logic [5:0] first;
    logic [2:0] size_less;
    logic [2:0] offset;
    logic [7:0] mask;
    size_less = 3'($urandom_range(7, 1));
    first = {3'($urandom), 3'($urandom_range(7 - int'(size_less)))};
    mask = 8'($urandom) & 8'((16'(1) << (int'(size_less) + 1)) - 1);
    offset = 3'($urandom_range(int'(size_less)));
    mask[offset] = 1'b1;
    return {
      2'b00, first, size_less, offset, 3'($urandom), 12'($urandom), 12'($urandom), mask, 5'b00000,
      10'($urandom)
    };
  endfunction

  function automatic logic [63:0] body_word();
    if (cluster_pct != 0 && $urandom_range(99) < cluster_pct) return cluster_word();
    return hit_word();
  endfunction

  function automatic logic [63:0] trailer_skeleton(bit is_event);
    return {2'b11, 1'(is_event), 61'h0};
  endfunction

  // FRAME PLANS
  // An isolated frame gets its losses only after the previous trailer has
  // left the port and has them all in before its own trailer is offered, so
  // its trailer total is exact. Ordinary frames keep losses flowing across
  // trailers and are checked against the bounds of each trailer.
  typedef struct {
    bit     isolated;
    longint amount;    // isolated: trailer total, ordinary: losses added
    int     hits;
    int     inc_max;   // largest loss increment of one cycle
    int     loss_pct;  // chance of an increment per cycle
  } plan_t;

  typedef struct {
    bit          isolated;
    longint      target;
    bit          is_event;
    int          hits;
    logic [31:0] crc;
    longint      accept;
  } trailer_t;

  plan_t plans[$];

  function automatic int pick_inc_max();
    case ($urandom_range(
        3
    ))
      0: return 1;
      1: return 8;
      2: return 64;
      default: return LOSS_MAX;
    endcase
  endfunction

  function automatic void add_isolated(longint total, int inc_max);
    plan_t plan;
    plan.isolated = 1'b1;
    plan.amount = total;
    plan.hits = $urandom_range(20);
    plan.inc_max = inc_max;
    plan.loss_pct = 100;
    plans.push_back(plan);
  endfunction

  function automatic void add_ordinary();
    plan_t plan;
    plan.isolated = 1'b0;
    plan.amount = ($urandom_range(9) < 3) ? 0 : longint'($urandom_range(3000));
    plan.hits = ($urandom_range(19) == 0) ? $urandom_range(1500, 200) : $urandom_range(60);
    plan.inc_max = pick_inc_max();
    plan.loss_pct = $urandom_range(40, 5);
    plans.push_back(plan);
  endfunction

  // Totals around the saturation point and far past it, with small totals
  // after them so that a saturated count must not carry into the next trailer
  function automatic void add_directed();
    add_ordinary();
    add_isolated(COUNT_MAX - 1, LOSS_MAX);
    add_ordinary();
    add_isolated(COUNT_MAX, LOSS_MAX);
    add_isolated(COUNT_MAX + 1, LOSS_MAX);
    add_ordinary();
    add_isolated(1_000_003, LOSS_MAX);
    add_isolated(3, 1);
    add_isolated(COUNT_MAX, 1);
    add_isolated(COUNT_MAX, 64);
    add_isolated(COUNT_MAX - 1, 7);
    add_ordinary();
    add_ordinary();
    add_isolated(32_770, LOSS_MAX);
    add_isolated(65_537, 300);
    add_isolated(0, 1);
    add_isolated(COUNT_MAX + 2, 2);
    add_isolated(COUNT_MAX, 255);
    add_isolated(1, 1);
  endfunction

  function automatic void add_random();
    if ($urandom_range(9) == 0) begin
      if ($urandom_range(7) == 0) add_isolated(longint'($urandom_range(200000, 16384)), LOSS_MAX);
      else add_isolated(COUNT_MAX - 4 + longint'($urandom_range(8)), pick_inc_max());
    end else begin
      add_ordinary();
    end
  endfunction

  // MODEL STATE
  longint now;  // cycles since reset ended
  longint cum_q[$];  // losses driven in cycles 0 to index
  longint assigned;  // losses counted in trailers already checked
  longint pool;  // losses still to drive
  int quiet;  // cycles since the last loss increment
  logic [63:0] expected_q[$];
  bit expected_trailer_q[$];
  trailer_t trailer_q[$];  // trailers accepted, not yet out
  trailer_t frame_info_q[$];  // frames started, trailers not yet accepted
  logic [31:0] crc_run;
  int hit_run;
  int trailers_in;
  int trailers_out;
  int clusters_in;
  int words_out;
  int isolated_checked;
  int errors;
  int stall_errors;
  longint last_progress;
  bit seen_below;  // a total of 2^14 - 2
  bit seen_limit;  // a total of exactly 2^14 - 1
  bit seen_above;  // a total of 2^14
  bit seen_far;  // a total past 2^16

  // DRIVER STATE
  bit word_taken;  // set by the monitor, cleared by the driver
  logic [63:0] word_q[$];  // words of the frame being sent
  int plan_index;
  bit last_isolated;
  bit current_isolated;
  int inc_max;
  int loss_pct;
  longint frame_number;

  function automatic longint cum_at(longint cycle);
    if (cycle < 0) return 0;
    if (cycle >= longint'(cum_q.size())) return cum_q[$];
    return cum_q[cycle];
  endfunction

  // A trailer counts every loss of the cycles before its window and some
  // prefix, by whole cycles, of the losses inside it.
  function automatic bit prefix_in_window(longint value, longint first, longint last);
    for (longint c = first; c <= last; c++) begin
      if (cum_at(c) == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_trailer(logic [63:0] data, logic last, trailer_t info);
    longint low_cycle;
    longint low;
    longint high;
    longint lost;
    longint total;
    bit sat;

    if (data[63:62] !== 2'b11) begin
      $error("word %0d is %016h, expected a trailer", words_out, data);
      errors++;
      return;
    end
    if (!last) begin
      $error("trailer %0d without tlast", trailers_out);
      errors++;
    end
    if (data[61] !== info.is_event) begin
      $error("trailer %0d frame/event bit %0b, expected %0b", trailers_out, data[61],
             info.is_event);
      errors++;
    end
    if (data[59:46] !== CNT_W'(info.hits)) begin
      $error("trailer %0d hit count %0d, expected %0d", trailers_out, data[59:46], info.hits);
      errors++;
    end
    if (data[31:0] !== info.crc) begin
      $error("trailer %0d CRC %08h, expected %08h", trailers_out, data[31:0], info.crc);
      errors++;
    end

    // Lost count and LOST_SAT
    sat = data[60];
    lost = longint'(data[45:32]);
    low_cycle = info.accept - longint'(SETTLE) - 1;
    low = cum_at(low_cycle);
    high = cum_at(now);
    if (!sat) begin
      total = lost;
      if (!prefix_in_window(assigned + lost, low_cycle, now)) begin
        $error("trailer %0d lost count %0d without LOST_SAT, due between %0d and %0d",
               trailers_out, lost, low - assigned, high - assigned);
        errors++;
        total = (assigned + lost < low) ? low - assigned : high - assigned;
      end
    end else begin
      // Only isolated frames may saturate, and their windows hold no loss
      if (low != high && high - assigned <= COUNT_MAX) begin
        $error("trailer %0d LOST_SAT set with at most %0d hits lost", trailers_out,
               high - assigned);
        errors++;
      end else if (low != high) begin
        $fatal(1, "trailer %0d saturated with losses inside its window, stimulus error",
               trailers_out);
      end
      total = low - assigned;
      if (lost != COUNT_MAX) begin
        $error("trailer %0d LOST_SAT with lost count %0d", trailers_out, lost);
        errors++;
      end
      if (total <= COUNT_MAX) begin
        $error("trailer %0d LOST_SAT set with %0d hits lost, at most %0d fit the count",
               trailers_out, total, COUNT_MAX);
        errors++;
      end
    end

    // Isolated frames carry an exact total
    if (info.isolated) begin
      if (low != high || low - assigned != info.target) begin
        $fatal(1, "trailer %0d isolated total %0d..%0d, planned %0d, stimulus error", trailers_out,
               low - assigned, high - assigned, info.target);
      end
      isolated_checked++;
      if (info.target == COUNT_MAX - 1) seen_below = 1'b1;
      if (info.target == COUNT_MAX) seen_limit = 1'b1;
      if (info.target == COUNT_MAX + 1) seen_above = 1'b1;
      if (info.target > 65536) seen_far = 1'b1;
    end
    assigned += total;
  endtask

  // MONITOR
  // Handshakes are taken at the rising edge, before the design updates.
  task automatic monitor_cycle();
    if (rst_n) begin
      cum_q.push_back(cum_at(now - 1) + longint'(lost_inc));
      quiet = (lost_inc != '0) ? 0 : quiet + 1;

      // Input side
      if (word_valid && word_ready) begin
        case (word[63:62])
          2'b01: begin
            crc_run = crc_word(32'hFFFF_FFFF, word);
            hit_run = 0;
            expected_q.push_back(word);
            expected_trailer_q.push_back(1'b0);
          end
          2'b10, 2'b00: begin
            crc_run = crc_word(crc_run, word);
            hit_run++;
            if (word[63:62] == 2'b00) clusters_in++;
            expected_q.push_back(word);
            expected_trailer_q.push_back(1'b0);
          end
          default: begin
            trailer_t info;
            info = frame_info_q.pop_front();
            info.hits = hit_run;
            info.crc = ~crc_run;
            info.accept = now;
            trailer_q.push_back(info);
            expected_q.push_back(word);
            expected_trailer_q.push_back(1'b1);
            trailers_in++;
          end
        endcase
        word_taken = 1'b1;
      end

      // Output side
      if (axis_tvalid && axis_tready) begin
        if (expected_q.size() == 0) begin
          $error("unexpected word %016h", axis_tdata);
          errors++;
        end else begin
          logic [63:0] expected;
          expected = expected_q.pop_front();
          if (expected_trailer_q.pop_front()) begin
            check_trailer(axis_tdata, axis_tlast, trailer_q.pop_front());
            trailers_out++;
          end else if (axis_tdata !== expected || axis_tlast !== 1'b0) begin
            $error("word %0d is %016h tlast %0b, expected %016h tlast 0", words_out, axis_tdata,
                   axis_tlast, expected);
            errors++;
          end
        end
        words_out++;
        last_progress = now;
      end

      if (full_rate != 0 && now > 4 && word_valid && !word_ready) stall_errors++;
      now++;
    end
  endtask

  always @(posedge clk) monitor_cycle();

  // DRIVER
  // Inputs change at the falling edge. A word stays on the port until it is
  // taken, as the merger holds it.
  function automatic bit start_frame();
    plan_t plan;
    trailer_t info;
    bit is_event;
    logic [FRAME_W-1:0] number;
    longint carry;

    plan = plans[plan_index];
    if (plan.isolated || last_isolated) begin
      if (pool != 0 || lost_inc != '0 || quiet < SETTLE || trailers_out != trailers_in) begin
        return 1'b0;
      end
    end
    carry = cum_at(now - 1) - assigned;
    info = '{default: 0};
    info.isolated = plan.isolated;
    if (plan.isolated) begin
      // Losses left over from the trailer before count here too
      info.target = (plan.amount > carry) ? plan.amount : carry;
      pool = info.target - carry;
    end else begin
      // A pool capped at 6,000 keeps every ordinary trailer below saturation
      pool += (pool + plan.amount > 6000) ? 0 : plan.amount;
    end
    is_event = 1'($urandom_range(1));
    info.is_event = is_event;
    frame_info_q.push_back(info);
    number = is_event ? FRAME_W'({$urandom, $urandom}) : FRAME_W'(frame_number);
    word_q.push_back(header_word(is_event, number));
    repeat (plan.hits) word_q.push_back(body_word());
    word_q.push_back(trailer_skeleton(is_event));
    frame_number++;
    last_isolated = plan.isolated;
    current_isolated = plan.isolated;
    inc_max = plan.inc_max;
    loss_pct = plan.loss_pct;
    plan_index++;
    return 1'b1;
  endfunction

  task automatic drive_cycle();
    // Losses
    lost_inc = '0;
    if (pool > 0 && $urandom_range(99) < loss_pct) begin
      longint step = longint'($urandom_range(inc_max, 1));
      if (step > pool) step = pool;
      lost_inc = SUM_W'(step);
      pool -= step;
    end

    // Words
    if (word_taken) begin
      void'(word_q.pop_front());
      word_valid = 1'b0;
      word_taken = 1'b0;
    end
    if (!word_valid) begin
      if (word_q.size() == 0 && plan_index < plans.size()) void'(start_frame());
      if (word_q.size() != 0) begin
        bit hold;
        hold = current_isolated && (word_q[0][63:62] == 2'b11) && (pool != 0 || lost_inc != '0 || quiet < SETTLE);
        if (!hold && $urandom_range(99) < valid_pct) begin
          word_valid = 1'b1;
          word = word_q[0];
        end
      end
    end
    if (!word_valid) word = {$urandom, $urandom};

    axis_tready = ($urandom_range(99) < ready_pct);
  endtask

  // STIMULUS
  initial begin
    void'($value$plusargs("frames=%d", random_frames));
    void'($value$plusargs("directed=%d", directed));
    void'($value$plusargs("valid=%d", valid_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("full_rate=%d", full_rate));
    void'($value$plusargs("cluster=%d", cluster_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // Reference CRC against the standard check value
    begin
      static string text = "123456789";
      static logic [31:0] crc = 32'hFFFF_FFFF;
      for (int i = 0; i < text.len(); i++) crc = crc_byte(crc, text[i]);
      if (~crc !== CRC_CHECK) $fatal(1, "reference CRC gives %08h for the check string", ~crc);
    end

    // Model and driver state
    now = 0;
    assigned = 0;
    pool = 0;
    quiet = 0;
    trailers_in = 0;
    trailers_out = 0;
    clusters_in = 0;
    words_out = 0;
    isolated_checked = 0;
    errors = 0;
    stall_errors = 0;
    last_progress = 0;
    seen_below = 0;
    seen_limit = 0;
    seen_above = 0;
    seen_far = 0;
    word_taken = 1'b0;
    plan_index = 0;
    last_isolated = 1'b0;
    current_isolated = 1'b0;
    inc_max = 1;
    loss_pct = 0;
    frame_number = 0;

    if (directed != 0) add_directed();
    repeat (random_frames) add_random();
    add_isolated(longint'($urandom_range(50)), 8);

    word_valid = 1'b0;
    word = '0;
    lost_inc = '0;
    axis_tready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (plan_index < plans.size() || word_q.size() != 0 || expected_q.size() != 0 || pool != 0)
    begin
      drive_cycle();
      @(negedge clk);
      if (now > max_cycles || now - last_progress > 200000) begin
        $fatal(1, "watchdog: %0d cycles, %0d of %0d frames started, %0d words out", now,
               plan_index, plans.size(), words_out);
      end
    end
    repeat (20) @(negedge clk);

    // Final checks
    if (assigned != cum_at(now - 1)) begin
      $error("%0d losses driven, %0d counted in trailers", cum_at(now - 1), assigned);
      errors++;
    end
    if (axis_tvalid !== 1'b0) begin
      $error("words left after the last trailer");
      errors++;
    end
    if (stall_errors != 0) begin
      $error("input held back in %0d cycles with tready high", stall_errors);
      errors++;
    end
    if (cluster_pct != 0 && clusters_in == 0) begin
      $error("no cluster word was sent");
      errors++;
    end
    if (directed != 0 && !(seen_below && seen_limit && seen_above && seen_far)) begin
      $error("saturation cases missed: %0b%0b%0b%0b", seen_below, seen_limit, seen_above, seen_far);
      errors++;
    end
    $display("%0d frames, %0d words, %0d cluster words, %0d isolated totals, %0d losses, %0d cycles",
             trailers_out, words_out, clusters_in, isolated_checked, assigned, now);
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    if (trailers_out != plans.size())
      $fatal(1, "TB FAIL: %0d of %0d trailers", trailers_out, plans.size());
    $display("TB PASS");
    $finish;
  end

  // STREAM ASSERTIONS
  assert property (@(posedge clk) !rst_n |-> !axis_tvalid)
  else begin
    $error("tvalid during reset");
    errors++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) axis_tvalid && !axis_tready |=>
      axis_tvalid && $stable(
      axis_tdata
  ) && $stable(
      axis_tlast
  ))
  else begin
    $error("stream word changed or withdrawn while stalled");
    errors++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) axis_tvalid |->
      (axis_tlast == (axis_tdata[63:62] == 2'b11)))
  else begin
    $error("tlast does not mark exactly the trailers");
    errors++;
  end

endmodule
