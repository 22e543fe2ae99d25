// Encoder testbench at the full line, at a line that ends in a short block, and at one segment.
module tb_encoder;

  localparam int RESET_CYCLES = 4;

  logic clk;
  logic rst_n;
  logic done_full;
  logic done_part;
  logic done_short;
  int errors_full;
  int errors_part;
  int errors_short;
  int holes_full;
  int holes_part;
  int holes_short;
  int checks_full;
  int checks_part;
  int checks_short;
  int cycles;
  int resets;
  longint unsigned cycle_count;
  longint unsigned watchdog_limit;

  tb_encoder_lane #(
      .NUM_TAPS(384)
  ) lane_full (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_full),
      .o_errors(errors_full),
      .o_holes (holes_full),
      .o_checks(checks_full)
  );

  // Nine segments leave the encoder's second search block with one segment.
  tb_encoder_lane #(
      .NUM_TAPS(144)
  ) lane_part (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_part),
      .o_errors(errors_part),
      .o_holes (holes_part),
      .o_checks(checks_part)
  );

  tb_encoder_lane #(
      .NUM_TAPS(16)
  ) lane_short (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_short),
      .o_errors(errors_short),
      .o_holes (holes_short),
      .o_checks(checks_short)
  );

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > watchdog_limit)
      $fatal(1, "watchdog: no finish after %0d cycles", cycle_count);
  end

  // RESET
  // Further resets land at random points of the traffic, so every pipeline
  // stage is caught full at some reset.
  initial begin
    rst_n = 1'b0;
    cycle_count = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    watchdog_limit = 64'(cycles) * 4 + 100000;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int r = 0; r < resets; r++) begin
      repeat ($urandom_range(cycles / (resets + 1) + 20, 20)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
    end
  end

  // END OF RUN
  // Waits one clock first, because the lanes clear their done flags at
  // time zero and a random start value could otherwise end the run.
  initial begin
    @(posedge clk);
    wait (done_full === 1'b1 && done_part === 1'b1 && done_short === 1'b1);
    if (checks_full < cycles / 2 || checks_part < cycles / 2 || checks_short < cycles / 2) begin
      $fatal(1, "too few checks: %0d, %0d and %0d", checks_full, checks_part, checks_short);
    end
    if (errors_full + errors_part + errors_short > 0) begin
      $fatal(1, "%0d mismatches", errors_full + errors_part + errors_short);
    end
    if (holes_full + holes_part + holes_short > 0) begin
      $fatal(1, "%0d coverage holes", holes_full + holes_part + holes_short);
    end
    $display("TB PASS");
    $finish;
  end

endmodule
