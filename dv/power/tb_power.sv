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
  localparam logic [11:0] CAL_CTRL = 12'h038;
  localparam logic [11:0] PWR_CTRL = 12'h040;
  localparam logic [11:0] WALK_CTRL1 = 12'h04C;
  localparam logic [11:0] CAL_STAT = 12'h058;
  localparam logic [11:0] GATED_LO = 12'h05C;
  localparam logic [11:0] WALK_ADDR = 12'h080;
  localparam logic [11:0] WALK_DATA = 12'h084;
  localparam logic [11:0] WALK_STAT = 12'h088;
  localparam logic [11:0] CLUSTER_CTRL = 12'h090;
  localparam logic [11:0] CLUSTER_COUNT = 12'h09C;
  localparam logic [11:0] CLUSTER_MISSED = 12'h0A0;

  // FIELDS
  localparam logic [1:0] EDGES_LEAD = 2'd0;
  localparam logic [1:0] EDGES_TOT = 2'd2;
  localparam logic [1:0] CAL_COLLECT = 2'd2;
  localparam int CAL_LOG2 = 12;  // the smallest collection, 4,096 codes
  localparam int WALK_SEGMENTS = 32;
  localparam int WALK_BASE = 4096;  // output LSBs, about 1.7 ns
  localparam int WALK_SHIFT = 11;
  localparam int CLUSTER_WINDOW = 2;  // cycles
  localparam int SHOWER_MIN_SIZE = 2;
  localparam int SHOWER_MAX_SIZE = 4;

  // WORD TAGS
  localparam logic [1:0] TAG_CLUSTER = 2'b00;
  localparam logic [1:0] TAG_HEADER = 2'b01;
  localparam logic [1:0] TAG_HIT = 2'b10;
  localparam int RAW_BIT = 53;
  localparam int WALK_BIT = 50;
  localparam int MASK_LSB = 15;  // members of a cluster word, 22:15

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
  // Hit words count once the run's traffic is placed, from the frame in
  // which it starts, so that the TOT runs leave their calibration hits out.
  bit counting;
  longint traffic_frame;
  longint frame_out;
  int hits_out;
  int headers_out;
  int unknown_words;
  int raw_hits;
  int walk_hits;
  int clusters_out;
  int members_out;

  always @(posedge clk) begin
    if (rst_n && axis_tvalid === 1'b1) begin
      if (^axis_tdata === 1'bx) unknown_words++;
      else if (axis_tdata[63:62] == TAG_HEADER) begin
        headers_out++;
        frame_out = longint'(axis_tdata[39:0]);
      end else if (axis_tdata[63:62] == TAG_HIT && counting && frame_out >= traffic_frame) begin
        hits_out++;
        if (axis_tdata[RAW_BIT]) raw_hits++;
        if (axis_tdata[WALK_BIT]) walk_hits++;
      end else if (axis_tdata[63:62] == TAG_CLUSTER && counting && frame_out >= traffic_frame) begin
        clusters_out++;
        members_out += $countones(axis_tdata[MASK_LSB+:NUM_CHANNELS]);
      end
    end
  end

  // CONFIGURATION
  task automatic write_reg(tw_apb_bfm bfm, logic [11:0] addr, logic [31:0] data);
    logic slverr;
    bfm.write(addr, data, slverr);
    if (slverr !== 1'b0) $fatal(1, "write 0x%03h: PSLVERR is %b", addr, slverr);
  endtask

  task automatic read_reg(tw_apb_bfm bfm, logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    bfm.read(addr, data, slverr);
    if (slverr !== 1'b0) $fatal(1, "read 0x%03h: PSLVERR is %b", addr, slverr);
  endtask

  // CALIBRATION
  // Polls CAL_STAT until the engine collects codes of the channel named
  // next. Meanwhile the fed channel gets a pulse of about one period every
  // three cycles, close to one code a cycle, which its group's lookup can
  // take. The pulses are drawn in this process, so that the other runs keep
  // their random traffic.
  task automatic wait_collect(tw_apb_bfm bfm, int next, int fed, int limit);
    logic [31:0] value;
    longint stop = count + limit;
    longint cycle = count + 8;
    forever begin
      if (fed >= 0) begin
        if (cycle < count + 8) cycle = count + 8;
        while (cycle < count + 48) begin
          real phase = 1739.0 * real'($urandom_range(9999)) / 10000.0;
          real rise = gen.guard(gen.cycle_start(cycle) + phase);
          real fall = gen.guard(rise + 1739.0 * (1.0 + 0.5 * real'($urandom_range(999)) / 1000.0));
          void'(gen.pulse(fed, rise, fall));
          cycle += 3;
        end
      end
      read_reg(bfm, CAL_STAT, value);
      if (value[9:8] == CAL_COLLECT && int'(value[5:0]) == next) break;
      if (count > stop) $fatal(1, "channel %0d not collecting (CAL_STAT 0x%08h)", next, value);
      repeat (16) @(negedge clk);
    end
  endtask

  // TIME-WALK TABLE
  // Bank 1 gets a falling correction per channel, from about 3,200 LSBs
  // at the base down the segments, as a discriminator's walk would need.
  function automatic int walk_offset(int channel, int segment);
    return int'(3200.0 * $exp(-real'(segment) / 8.0)) + 40 * channel;
  endfunction

  task automatic load_walk_table(tw_apb_bfm bfm);
    logic [31:0] value;
    do begin
      read_reg(bfm, WALK_STAT, value);
      if (count > FRAME) $fatal(1, "time-walk clearing pass still running (WALK_STAT 0x%08h)", value);
    end while (value[2]);
    write_reg(bfm, WALK_CTRL1, {3'd0, 5'(WALK_SHIFT), 3'd0, 21'(WALK_BASE)});
    write_reg(bfm, WALK_ADDR, 32'h0001_0000);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int segment = 0; segment < WALK_SEGMENTS; segment++) begin
        int offset = walk_offset(channel, segment);
        int slope = walk_offset(channel, segment + 1) - offset;
        write_reg(bfm, WALK_DATA, {3'd0, 13'(slope), 4'd0, 12'(offset)});
      end
    end
  endtask

  // SHOWERS
  // Each shower fires a run of two to four neighbouring channels, every
  // edge within the cluster window of the shower's time, so that the
  // edges close as one cluster. The shower rate is set so that the
  // channels average the rate asked for.
  function automatic int showers(longint first_cycle, longint last_cycle, real rate_mhz);
    real mean_size = real'(SHOWER_MIN_SIZE + SHOWER_MAX_SIZE) / 2.0;
    real mean_ps = 1.0e6 * mean_size / (rate_mhz * real'(NUM_CHANNELS));
    real now = gen.cycle_start(first_cycle);
    real stop = gen.cycle_start(last_cycle);
    int  placed = 0;
    forever begin
      real uniform = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
      int  size = $urandom_range(SHOWER_MAX_SIZE, SHOWER_MIN_SIZE);
      int  first = $urandom_range(NUM_CHANNELS - size);
      now += -mean_ps * $ln(uniform);
      if (now >= stop) break;
      for (int member = 0; member < size; member++) begin
        real delay = real'($urandom_range(999)) / 1000.0 * real'(CLUSTER_WINDOW) * gen.period_ps;
        real rise = gen.guard(now + delay);
        real fall = gen.guard(rise + 2000.0 + 18000.0 * real'($urandom_range(10000)) / 10000.0);
        if (fall < stop && gen.pulse(first + member, rise, fall)) placed++;
      end
    end
    return placed;
  endfunction

  // MAIN SEQUENCE
  // Runs: full and half (Poisson hits on every channel), idle (every channel
  // enabled, no hits), off (every channel disabled, no hits), and tot and
  // walk (the full run's hits in TOT mode, calibrated, with the time-walk
  // correction off and on), and cluster (showers over neighbouring
  // channels with clustering on).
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
    bit tot;
    bit walk;
    bit cluster;
    int pulses;
    logic [31:0] gated;
    logic slverr;
    logic [31:0] formed;
    logic [31:0] missed;

    if (!$value$plusargs("run=%s", run)) run = "full";
    if (!$value$plusargs("vcd=%s", vcd_file)) vcd_file = "power.vcd";
    if (!$value$plusargs("rate_mhz=%f", rate_mhz)) rate_mhz = 8.0;
    if (!$value$plusargs("warm=%d", warm_cycles)) warm_cycles = 600;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 1500;

    case (run)
      "full": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b01000};
      "half": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b11000};
      "idle": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b00000};
      "off": {channels, half, hits, tot, walk, cluster} = {8'h00, 5'b00000};
      "tot": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b01100};
      "walk": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b01110};
      "cluster": {channels, half, hits, tot, walk, cluster} = {8'hFF, 5'b01001};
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
    if (tot) begin
      load_walk_table(bfm);
      write_reg(bfm, CAL_CTRL, {19'd0, 5'(CAL_LOG2), 8'd0});
    end
    write_reg(bfm, CH_EN_LO, 32'(channels));
    write_reg(bfm, MODE, {18'd0, tot, walk, 3'd0, half, 2'd0, tot ? EDGES_TOT : EDGES_LEAD, 4'd0});
    write_reg(bfm, APPLY, 32'd1);
    write_reg(bfm, PWR_CTRL, {8'd0, IDLE_CYCLES, 7'd0, 1'b1});
    if (cluster) write_reg(bfm, CLUSTER_CTRL, {25'd0, 3'(CLUSTER_WINDOW), 3'd0, 1'b1});

    // The TOT runs first give every channel its table, so that their hits
    // leave calibrated and the walk run's hits are corrected. The engine
    // takes the channels in order and then starts again at channel 0. The
    // traffic starts at the first frame boundary after that, as in the
    // other runs.
    traffic_start = FRAME + 8;
    if (tot) begin
      wait_collect(bfm, 0, -1, 4 * FRAME);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        wait_collect(bfm, (channel + 1) % NUM_CHANNELS, channel, 4 * FRAME);
      end
      traffic_start = (count / FRAME + 1) * FRAME + 8;
    end
    traffic_frame = traffic_start / FRAME;
    counting = 1'b1;
    window_start = traffic_start + warm_cycles;
    pulses = 0;
    if (cluster) begin
      pulses = showers(traffic_start, window_start + window_cycles, rate_mhz);
    end else if (hits) begin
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
    read_reg(bfm, CLUSTER_COUNT, formed);
    read_reg(bfm, CLUSTER_MISSED, missed);

    // SANITY
    // The stream must carry headers in every run and hits only where
    // there was traffic, so that the activity belongs to the run named.
    $display("power run %s: %0d pulses placed, %0d hit words, %0d headers, window %0d cycles",
             run, pulses, hits_out, headers_out, window_cycles);
    $display("power run %s: GATED_LO 0x%02h at the window start", run, gated[NUM_CHANNELS-1:0]);
    $display("power run %s: %0d raw hit words, %0d corrected for time walk", run, raw_hits,
             walk_hits);
    $display(
        "power run %s: %0d cluster words with %0d members, CLUSTER_COUNT %0d, CLUSTER_MISSED %0d",
        run, clusters_out, members_out, formed, missed);
    if (unknown_words > 0) $fatal(1, "%0d stream words hold unknown bits", unknown_words);
    if (headers_out == 0) $fatal(1, "no frame header left the block");
    if (hits && hits_out + members_out < pulses / 4) begin
      $fatal(1, "only %0d hits and %0d members for %0d pulses", hits_out, members_out, pulses);
    end
    if (!hits && hits_out != 0) $fatal(1, "%0d hit words without traffic", hits_out);
    if (tot && raw_hits != 0) $fatal(1, "%0d raw hit words after calibration", raw_hits);
    if (walk && walk_hits < hits_out / 2) begin
      $fatal(1, "only %0d of %0d hit words corrected", walk_hits, hits_out);
    end
    if (!walk && walk_hits != 0) $fatal(1, "%0d corrected hit words with walk off", walk_hits);
    if (cluster && members_out < hits_out) begin
      $fatal(1, "only %0d of %0d hits sent as cluster members", members_out,
             members_out + hits_out);
    end
    if (!cluster && (clusters_out != 0 || formed != 0)) begin
      $fatal(1, "%0d cluster words and %0d clusters with clustering off", clusters_out, formed);
    end
    $display("TB PASS");
    $finish;
  end

endmodule
