// Testbench of the clock gate wrapper with gated and free-running registers side by side.
module tb_clock_gate;

  // RUN SETTINGS
  int cycles = 20000;
  int open_percent = 50;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic test_mode = 1'b0;
  logic enable_r;  // from a free-running register, as in the design
  logic enable_override = 1'b0;  // drives the enable from the testbench instead
  logic enable_forced = 1'b0;
  logic enable;
  logic gated_clk;

  always #5 clk = !clk;

  assign enable = enable_override ? enable_forced : enable_r;

  tw_clock_gate u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_mode(test_mode),
      .i_enable   (enable),
      .o_clk      (gated_clk)
  );

  // REGISTERS ON BOTH CLOCKS
  // The gated register takes the free counter, and the free register takes
  // the gated one. Both must see the value from before the shared edge.
  int free_count;
  int gated_copy;
  int free_copy;
  int gated_edges;
  logic next_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= 0;
      enable_r   <= 1'b0;
    end else begin
      free_count <= free_count + 1;
      enable_r   <= next_enable;
    end
    free_copy <= gated_copy;
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) gated_copy <= -1;
    else gated_copy <= free_count;
  end

  always @(posedge gated_clk) gated_edges++;

  // REFERENCE
  // The gate passes the rising edge that ends a cycle exactly when the enable
  // (or test mode, or reset) was high during the low phase before it.
  int errors;
  int checks;
  int expected_copy = 0;
  int expected_edges = 0;
  int prior_copy = 0;
  logic open_seen = 1'b1;  // reset is low from the start

  function void fail(string text);
    errors++;
    $error("TB %s", text);
  endfunction

  always @(negedge clk) begin
    #2 open_seen = enable || test_mode || !rst_n;
  end

  always @(posedge clk) begin
    automatic int free_before = free_count;
    automatic int gated_before = gated_copy;
    automatic logic open_now = open_seen;
    #1;
    checks++;
    if (open_now) begin
      expected_edges++;
      expected_copy = rst_n ? free_before : -1;
    end else begin
      expected_copy = gated_before;
    end
    if (gated_copy !== expected_copy)
      fail($sformatf("gated register %0d, expected %0d (open %b)", gated_copy, expected_copy,
                     open_now));
    if (free_copy !== gated_before)
      fail($sformatf("free register %0d, expected the gated value %0d from before the edge",
                     free_copy, gated_before));
    if (gated_edges != expected_edges)
      fail($sformatf("%0d gated edges, expected %0d", gated_edges, expected_edges));
  end

  // Glitch watch: the gated clock may only rise with the clock and fall with it.
  always @(gated_clk) begin
    if (gated_clk === 1'b1 && clk !== 1'b1) fail("gated clock rose while the clock was low");
    if (gated_clk === 1'b0 && clk !== 1'b0 && $time > 0)
      fail("gated clock fell while the clock was high");
  end

  always @(posedge clk) begin
    #3;
    if (gated_clk !== (clk && open_seen)) fail("gated clock does not follow the clock");
  end

  // STIMULUS
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("open=%d", open_percent));
    next_enable = 1'b0;

    // Reset opens the gate whatever the enable says
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random enables from a register
    repeat (cycles) begin
      @(negedge clk);
      next_enable = ($urandom_range(99) < open_percent);
    end

    // Test mode holds the gate open
    @(negedge clk);
    next_enable = 1'b0;
    test_mode = 1'b1;
    repeat (20) @(negedge clk);
    test_mode = 1'b0;
    repeat (20) @(negedge clk);

    // Enable pulses inside the high phase must not reach the clock
    enable_override = 1'b1;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      #1 enable_forced = 1'b1;
      #2 enable_forced = 1'b0;
    end

    // Enable dropped in the high phase keeps that pulse whole
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      enable_forced = 1'b1;
      @(posedge clk);
      #2 enable_forced = ($urandom_range(1) == 1);
    end
    enable_override = 1'b0;

    // Reset in the middle of a closed spell
    @(negedge clk);
    next_enable = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    if (checks < cycles) fail($sformatf("only %0d checks", checks));
    if (gated_edges == 0 || gated_edges == checks) fail("the gate never closed or never opened");
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS: %0d edges checked, %0d passed the gate", checks, gated_edges);
    $finish;
  end

endmodule
