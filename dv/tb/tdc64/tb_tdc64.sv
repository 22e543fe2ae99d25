// Hit-loss measurement at 64 channels with Poisson hits and a random-ready stream.
module tb_tdc64;

  import tw_env_pkg::*;
  import tw_model_pkg::*;

  localparam int NUM_CHANNELS = 64;
  localparam int NUM_TAPS = 384;
  localparam longint FRAME = 4096;

  localparam logic [11:0] CH_EN_LO = 12'h010;
  localparam logic [11:0] CH_EN_HI = 12'h014;
  localparam logic [11:0] MODE = 12'h018;
  localparam logic [11:0] APPLY = 12'h024;
  localparam logic [11:0] STAT_LOST = 12'h100;

  // CLOCK, RESET AND BLOCK UNDER TEST
  logic clk;
  logic rst_n = 1'b0;
  longint count;
  longint max_cycles = 200000;
  logic test_mode = 1'b0;
  logic trigger = 1'b0;

  tw_apb_if apb (.clk(clk));
  tw_axis_if axis (.clk(clk));

  logic [NUM_CHANNELS*NUM_TAPS-1:0] tdl_snapshot;
  logic [NUM_CHANNELS-1:0] tdl_activity;
  logic [NUM_CHANNELS-1:0] tdl_enable;
  logic tdl_half_res;
  logic irq;

  tw_tdc_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(NUM_TAPS)
  ) harness (
      .clk(clk),
      .rst_n(rst_n),
      .count(count),
      .max_cycles(max_cycles),
      .test_mode(test_mode),
      .trigger(trigger),
      .tdl_snapshot(tdl_snapshot),
      .tdl_activity(tdl_activity),
      .tdl_enable(tdl_enable),
      .tdl_half_res(tdl_half_res),
      .irq(irq),
      .apb(apb),
      .axis(axis)
  );

  // ENVIRONMENT
  tw_apb_bfm bfm;
  tw_axis_sink sink;
  tw_stream_checker stream;
  tw_tdl_model line;
  tw_ref_model model;
  tw_scoreboard board;
  tw_hit_gen gen;
  int errors;

  function void fail(string text);
    errors++;
    $error("TB %s", text);
  endfunction

  // DELAY-LINE DRIVER
  always @(negedge clk) begin
    if (line != null && rst_n) begin
      line.set_controls(count, tdl_enable, tdl_half_res);
      line.sample(count);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        tdl_snapshot[channel*NUM_TAPS+:NUM_TAPS] = line.snapshot_of(count - 3, channel);
        tdl_activity[channel] = line.activity_of(count - 2, channel);
      end
      while (line.seen_queue.size() > 0) model.process_edge(line.seen_queue.pop_front());
      model.tick(count - 1);
    end else begin
      tdl_snapshot = '0;
      tdl_activity = '0;
    end
  end

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic slverr;
    bfm.write(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("write 0x%03h: PSLVERR", addr));
    model.apb_write(addr, data, 4'hF, count);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    bfm.read(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read 0x%03h: PSLVERR", addr));
  endtask

  // HIT-LOSS RUN
  // The pass criteria are the specification's: at 4 MHz no hit is lost, at
  // 8 MHz the loss ratio stays below 1e-3, and every loss is counted.
  initial begin
    real rate_mhz;
    int edge_mode;
    int frames;
    int ready_percent;
    longint last_frame;
    logic [31:0] value;
    int stat_lost_sum;
    real ratio;
    string mode_name;

    rate_mhz = 8.0;
    edge_mode = 0;
    frames = 8;
    ready_percent = 90;
    void'($value$plusargs("RATE=%f", rate_mhz));
    void'($value$plusargs("EDGES=%d", edge_mode));
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("READY=%d", ready_percent));
    mode_name = edge_mode == 2 ? "TOT" : edge_mode == 1 ? "LEAD_TRAIL" : "LEAD";

    bfm = new(apb);
    sink = new(axis);
    stream = new(sink);
    line = new(NUM_CHANNELS, NUM_TAPS);
    model = new(NUM_CHANNELS);
    board = new(model, stream);
    gen = new(line);
    board.max_reports = 10;
    sink.ready_percent = ready_percent;
    fork
      sink.run();
      stream.run();
    join_none

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    write_reg(CH_EN_LO, 32'hFFFF_FFFF);
    write_reg(CH_EN_HI, 32'hFFFF_FFFF);
    write_reg(MODE, {26'd0, 2'(edge_mode), 4'd0});
    write_reg(APPLY, 32'd1);

    // Pulses from 3 to 30 ns, within the default TOT_MAX
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      void'(gen.poisson(channel, FRAME, FRAME * longint'(frames + 1), rate_mhz, 3000.0, 30000.0));
    end

    last_frame = longint'(frames + 3);
    while (!(stream.frames.size() > 0 && longint'(stream.frames[$].number) >= last_frame)) begin
      @(negedge clk);
    end
    stream.poll();
    board.check(model.epoch, model.epoch);

    stat_lost_sum = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      read_reg(STAT_LOST + 12'(4 * channel), value);
      stat_lost_sum += int'(value);
      if (int'(value) != board.missing_of[channel]) begin
        fail($sformatf(
             "STAT_LOST[%0d] reads %0d, %0d hits of the channel are missing",
             channel,
             value,
             board.missing_of[channel]
             ));
      end
    end

    ratio = real'(board.missing) / real'(board.matched + board.missing);
    $display(
        "MEASURE hit_loss rate=%0.1fMHz mode=%s ready=%0d%% hits=%0d lost=%0d counted=%0d stat_lost=%0d ratio=%0.3e",
        rate_mhz, mode_name, ready_percent, board.matched + board.missing, board.missing,
        board.trailer_lost, stat_lost_sum, ratio);

    if (board.matched == 0) fail("no hit was checked");
    if (edge_mode == 0 && rate_mhz <= 4.0 && board.missing != 0) begin
      fail($sformatf("%0d hits lost at %0.1f MHz", board.missing, rate_mhz));
    end
    if (edge_mode == 0 && ratio >= 1.0e-3) begin
      fail($sformatf("loss ratio %0.3e at %0.1f MHz", ratio, rate_mhz));
    end
    errors += board.errors + stream.errors + sink.errors;
    if (errors != 0) $fatal(1, "TB FAIL hit_loss: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

endmodule
