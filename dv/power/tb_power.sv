// Gate-level testbench that records switching activity of the eight-channel netlist.
`timescale 1ps / 1ps

module tb_power;

  import tw_env_pkg::*;
  import tw_model_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam int NUM_TAPS = 384;
  localparam longint FRAME = 4096;
  localparam int RESET_CYCLES = 8;
  localparam logic [15:0] IDLE_CYCLES = 16'd64;

  // REGISTER OFFSETS
  localparam logic [11:0] CH_EN_LO = 12'h010;
  localparam logic [11:0] MODE = 12'h018;
  localparam logic [11:0] APPLY = 12'h024;
  localparam logic [11:0] PWR_CTRL = 12'h040;
  localparam logic [11:0] GATED_LO = 12'h05C;

  // WORD TAGS
  localparam logic [1:0] TAG_HEADER = 2'b01;
  localparam logic [1:0] TAG_HIT = 2'b10;

  // CLOCK AND TIME BASE
  // The period is 1,738 ps rather than 1,739 so that both clock phases are
  // whole picoseconds. The delay-line model keeps the nominal period.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint count;

  always #869 clk = !clk;

  always @(posedge clk) begin
    if (!rst_n) count <= 0;
    else count <= count + 1;
  end

  // NETLIST UNDER TEST
  tw_apb_if apb (.clk(clk));

  logic [NUM_CHANNELS*NUM_TAPS-1:0] tdl_snapshot;
  logic [NUM_CHANNELS-1:0] tdl_activity;
  logic [NUM_CHANNELS-1:0] tdl_enable;
  logic tdl_half_res;
  logic [63:0] axis_tdata;
  logic axis_tvalid;
  logic axis_tlast;
  logic irq;

  tw_tdc dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_mode(1'b0),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .i_pstrb(apb.pstrb),
      .i_pprot(apb.pprot),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .i_tdl_snapshot(tdl_snapshot),
      .i_tdl_activity(tdl_activity),
      .o_tdl_enable(tdl_enable),
      .o_tdl_half_res(tdl_half_res),
      .i_trigger(1'b0),
      .o_coinc(),
      .o_axis_tdata(axis_tdata),
      .o_axis_tvalid(axis_tvalid),
      .o_axis_tlast(axis_tlast),
      .i_axis_tready(1'b1),
      .o_irq(irq)
  );

  // DELAY-LINE DRIVER
  // The snapshot of cycle e reaches the port three cycles later, and its
  // activity flag one cycle ahead of it, as from the macro.
  tw_tdl_model line;
  tw_hit_gen gen;

  always @(negedge clk) begin
    if (line != null && rst_n) begin
      line.set_controls(count, 64'(tdl_enable), tdl_half_res);
      line.sample(count);
      line.seen_queue.delete();
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        tdl_snapshot[channel*NUM_TAPS+:NUM_TAPS] = line.snapshot_of(count - 3, channel);
        tdl_activity[channel] = line.activity_of(count - 2, channel);
      end
    end else begin
      tdl_snapshot = '0;
      tdl_activity = '0;
    end
  end

  // STREAM COUNTS
  int hits_out;
  int headers_out;
  int unknown_words;

  always @(posedge clk) begin
    if (rst_n && axis_tvalid === 1'b1) begin
      if (^axis_tdata === 1'bx) unknown_words++;
      else if (axis_tdata[63:62] == TAG_HIT) hits_out++;
      else if (axis_tdata[63:62] == TAG_HEADER) headers_out++;
    end
  end

  // CONFIGURATION
  task automatic write_reg(tw_apb_bfm bfm, logic [11:0] addr, logic [31:0] data);
    logic slverr;
    bfm.write(addr, data, slverr);
    if (slverr !== 1'b0) $fatal(1, "write 0x%03h: PSLVERR is %b", addr, slverr);
  endtask

  // MAIN SEQUENCE
  // Runs: full and half (Poisson hits on every channel), idle (every channel
  // enabled, no hits) and off (every channel disabled, no hits).
  initial begin
    tw_apb_bfm bfm;
    string run;
    string vcd_file;
    real rate_mhz;
    int warm_cycles;
    int window_cycles;
    longint traffic_start;
    longint window_start;
    logic [7:0] channels;
    bit half;
    bit hits;
    int pulses;
    logic [31:0] gated;
    logic slverr;

    if (!$value$plusargs("run=%s", run)) run = "full";
    if (!$value$plusargs("vcd=%s", vcd_file)) vcd_file = "power.vcd";
    if (!$value$plusargs("rate_mhz=%f", rate_mhz)) rate_mhz = 8.0;
    if (!$value$plusargs("warm=%d", warm_cycles)) warm_cycles = 600;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 1500;

    case (run)
      "full": {channels, half, hits} = {8'hFF, 1'b0, 1'b1};
      "half": {channels, half, hits} = {8'hFF, 1'b1, 1'b1};
      "idle": {channels, half, hits} = {8'hFF, 1'b0, 1'b0};
      "off": {channels, half, hits} = {8'h00, 1'b0, 1'b0};
      default: $fatal(1, "unknown run %s", run);
    endcase

    bfm = new(apb);
    line = new(NUM_CHANNELS, NUM_TAPS);
    line.bubble_percent = 10;
    line.meta_percent = 10;
    gen = new(line);

    // Reset, then configure. Every run gates idle channels after 64 quiet
    // cycles, as a user would. The settings take effect at the first frame
    // boundary, where the traffic starts.
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    write_reg(bfm, CH_EN_LO, 32'(channels));
    write_reg(bfm, MODE, {23'd0, half, 8'd0});
    write_reg(bfm, APPLY, 32'd1);
    write_reg(bfm, PWR_CTRL, {8'd0, IDLE_CYCLES, 7'd0, 1'b1});

    traffic_start = FRAME + 8;
    window_start = traffic_start + warm_cycles;
    pulses = 0;
    if (hits) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        pulses += gen.poisson(channel, traffic_start, window_start + window_cycles, rate_mhz,
                              2000.0, 20000.0);
      end
    end

    // ACTIVITY WINDOW
    while (count < window_start) @(negedge clk);
    if (tdl_enable !== channels || tdl_half_res !== half) begin
      $fatal(1, "line enables %b half %b, configured %b and %b", tdl_enable, tdl_half_res,
             channels, half);
    end
    bfm.read(GATED_LO, gated, slverr);
    if (slverr !== 1'b0) $fatal(1, "read GATED_LO: PSLVERR is %b", slverr);
    if (!hits && gated[NUM_CHANNELS-1:0] !== '1) begin
      $fatal(1, "channels %b still clocked without traffic", ~gated[NUM_CHANNELS-1:0]);
    end
    $dumpfile(vcd_file);
    $dumpvars(0, dut);
    repeat (window_cycles) @(negedge clk);
    $dumpoff;

    // SANITY
    // The stream must carry headers in every run and hits only where
    // there was traffic, so that the activity belongs to the run named.
    $display("power run %s: %0d pulses placed, %0d hit words, %0d headers, window %0d cycles",
             run, pulses, hits_out, headers_out, window_cycles);
    $display("power run %s: GATED_LO 0x%02h at the window start", run, gated[NUM_CHANNELS-1:0]);
    if (unknown_words > 0) $fatal(1, "%0d stream words hold unknown bits", unknown_words);
    if (headers_out == 0) $fatal(1, "no frame header left the block");
    if (hits && hits_out < pulses / 4) $fatal(1, "only %0d hit words for %0d pulses", hits_out, pulses);
    if (!hits && hits_out != 0) $fatal(1, "%0d hit words without traffic", hits_out);
    $display("TB PASS");
    $finish;
  end

endmodule
