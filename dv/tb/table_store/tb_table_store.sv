// Table store and per-group lookups against an engine model and a reference converter.
module tb_table_store #(
    parameter int NUM_CHANNELS = 16
);
  import tw_pkg::*;

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int NUM_CODES = TABLE_WORDS * TABLE_LANES;
  localparam int FRACTION = 2 ** FINE_W;
  localparam int WIDTH_MAX = 2 ** WIDTH_W - 1;
  localparam int DRAIN_CYCLES = 200;
  localparam int MAX_AGE = 64;

  typedef enum logic [2:0] {
    ENGINE_WAIT,
    ENGINE_WRITE,
    ENGINE_SWAP,
    ENGINE_RELEASE
  } engine_state_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [STAMP_W-1:0] count = '0;
  longint unsigned cycle = 0;

  bit rst_n_before = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) rst_n_before <= rst_n;

  always @(posedge clk) begin
    count <= count + STAMP_W'(1);
    cycle <= cycle + 1;
  end

  // DUT PORTS
  tbl_req_t [NUM_GROUPS-1:0] req;
  tbl_rsp_t [NUM_GROUPS-1:0] rsp;
  logic cal_wr_en;
  logic [TABLE_ADDR_W-1:0] cal_wr_addr;
  logic [TABLE_DATA_W-1:0] cal_wr_data;
  logic cal_swap;
  logic [CHAN_W-1:0] cal_swap_channel;
  logic spare_ready;
  logic invalidate;
  logic [NUM_CHANNELS-1:0] table_valid;

  logic [NUM_GROUPS-1:0] rec_valid;
  arb_rec_t [NUM_GROUPS-1:0] rec;
  logic [NUM_GROUPS-1:0] rec_ready;
  logic [NUM_GROUPS-1:0] buf_ready;
  logic [NUM_GROUPS-1:0] hit_valid;
  conv_hit_t [NUM_GROUPS-1:0] hit;
  logic [NUM_GROUPS-1:0][STAMP_W-1:0] oldest_stamp;
  logic [NUM_GROUPS-1:0] busy;
  logic [NUM_GROUPS-1:0] snoop_valid;
  logic [NUM_GROUPS-1:0][CHAN_W-1:0] snoop_channel;
  logic [NUM_GROUPS-1:0][CODE_W-1:0] snoop_code;
  res_e [NUM_GROUPS-1:0] snoop_res;

  tw_table_store #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_store (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_req             (req),
      .o_rsp             (rsp),
      .i_cal_wr_en       (cal_wr_en),
      .i_cal_wr_addr     (cal_wr_addr),
      .i_cal_wr_data     (cal_wr_data),
      .i_cal_swap        (cal_swap),
      .i_cal_swap_channel(cal_swap_channel),
      .o_spare_ready     (spare_ready),
      .i_invalidate      (invalidate),
      .o_table_valid     (table_valid)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_lookup
    tw_lookup u_lookup (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_count        (count),
        .i_rec_valid    (rec_valid[g]),
        .i_rec          (rec[g]),
        .o_rec_ready    (rec_ready[g]),
        .i_buf_ready    (buf_ready[g]),
        .o_req          (req[g]),
        .i_rsp          (rsp[g]),
        .o_hit_valid    (hit_valid[g]),
        .o_hit          (hit[g]),
        .o_oldest_stamp (oldest_stamp[g]),
        .o_busy         (busy[g]),
        .o_snoop_valid  (snoop_valid[g]),
        .o_snoop_channel(snoop_channel[g]),
        .o_snoop_code   (snoop_code[g]),
        .o_snoop_res    (snoop_res[g])
    );
  end

  // RUN KNOBS
  int unsigned traffic_cycles = 4000;
  int unsigned rec_pct = 80;
  int unsigned ready_pct = 90;
  int unsigned tot_pct = 30;
  int unsigned trail_pct = 20;
  int unsigned ovf_pct = 5;
  int unsigned bypass_pct = 0;
  int unsigned err_pct = 5;
  int unsigned zero_cycles_pct = 30;
  int unsigned engine_delay = 300;
  int unsigned engine_gap = 40;
  int unsigned engine_stall_pct = 20;
  int unsigned swap_limit = 0;
  int unsigned invalidate_every = 0;
  int unsigned invalidate_on_swap_pct = 0;
  int unsigned resets = 0;
  int unsigned min_straddles = 0;
  int unsigned min_calibrated = 1;
  int unsigned min_swap_reads = 0;
  int unsigned min_invalidates = 0;
  bit sweep = 0;
  bit chain = 0;

  initial begin
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("rec_pct=%d", rec_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("tot_pct=%d", tot_pct));
    void'($value$plusargs("trail_pct=%d", trail_pct));
    void'($value$plusargs("ovf_pct=%d", ovf_pct));
    void'($value$plusargs("bypass_pct=%d", bypass_pct));
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("engine_delay=%d", engine_delay));
    void'($value$plusargs("engine_gap=%d", engine_gap));
    void'($value$plusargs("engine_stall_pct=%d", engine_stall_pct));
    void'($value$plusargs("swaps=%d", swap_limit));
    void'($value$plusargs("invalidate_every=%d", invalidate_every));
    void'($value$plusargs("invalidate_on_swap_pct=%d", invalidate_on_swap_pct));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("min_straddles=%d", min_straddles));
    void'($value$plusargs("min_calibrated=%d", min_calibrated));
    void'($value$plusargs("min_swap_reads=%d", min_swap_reads));
    void'($value$plusargs("min_invalidates=%d", min_invalidates));
    sweep = $test$plusargs("sweep");
    chain = $test$plusargs("chain");
  end

  // TEST STATE
  bit traffic_on = 0;
  bit engine_on = 0;
  bit sweep_on = 0;
  int errors = 0;

  // REFERENCE STATE
  int model_table[NUM_CHANNELS][NUM_CODES];
  bit model_valid[NUM_CHANNELS];
  int pending_table[NUM_CODES];
  bit swap_seen;
  int swap_seen_channel;
  bit invalidate_seen;

  // SCOREBOARD
  arb_rec_t in_flight[NUM_GROUPS][$];
  arb_rec_t wait_first[NUM_GROUPS][$];
  conv_hit_t expected[NUM_GROUPS][$];
  arb_rec_t second_rec[NUM_GROUPS];
  int second_due[NUM_GROUPS];  // 0 none, 1 trailing read, 2 silent slot
  bit tot_accepted[NUM_GROUPS];
  bit covered[NUM_CHANNELS][NUM_CODES];

  int unsigned hits_checked = 0;
  int unsigned hits_calibrated = 0;
  int unsigned hits_raw = 0;
  int unsigned hits_bypass = 0;
  int unsigned hits_tot_calibrated = 0;
  int unsigned hits_tot_raw = 0;
  int unsigned hits_width_clamped = 0;
  int unsigned hits_ovf = 0;
  int unsigned straddles = 0;
  int unsigned swaps_done = 0;
  int unsigned invalidates_done = 0;
  int unsigned resets_done = 0;
  int unsigned first_cycle_accepts = 0;
  int unsigned raw_before_swap = 0;
  int unsigned snoops_offered = 0;
  int unsigned snoops_withheld = 0;
  int unsigned swap_burst_reads = 0;

  // REFERENCE CONVERTER
  function automatic conv_hit_t expect_hit(arb_rec_t record, bit table_ok, int channel);
    conv_hit_t e;
    bit calibrated;
    int width;
    calibrated = table_ok && !record.rec.bypass;
    e.stamp = record.rec.stamp;
    e.channel = record.channel;
    e.edge_type = record.rec.edge_type;
    e.flags.raw = !calibrated;
    e.flags.enc_err = record.rec.enc_err;
    e.flags.tot_ovf = record.rec.tot_ovf;
    e.walk = record.rec.walk;
    e.dec = record.rec.dec;
    e.size_less = '0;
    if (calibrated) begin
      e.fine = FINE_W'(FRACTION - model_table[channel][record.rec.code]);
    end else begin
      e.fine = FINE_W'(record.rec.code);
    end
    width = 0;
    if (record.rec.edge_type == EDGE_TOT) begin
      if (record.rec.tot_ovf) begin
        width = WIDTH_MAX;
      end else if (calibrated) begin
        width = int'(record.rec.tot_cycles) * FRACTION + model_table[channel][record.rec.code] -
            model_table[channel][record.rec.trail_code];
        if (width < 0) width = 0;
      end else begin
        width = int'(record.rec.tot_cycles) * FRACTION + int'(record.rec.trail_code);
      end
    end
    e.width = WIDTH_W'(width);
    return e;
  endfunction

  function automatic int stamp_age(logic [STAMP_W-1:0] stamp);
    return int'(STAMP_W'(count - stamp));
  endfunction

  // RECORD SOURCES
  int sweep_index[NUM_GROUPS];

  function automatic arb_rec_t make_record(int group);
    arb_rec_t r;
    int pick;
    r = '0;
    if (sweep_on) begin
      r.channel = CHAN_W'(group * GROUP_CHANNELS + sweep_index[group] / NUM_CODES);
      r.rec.edge_type = EDGE_LEAD;
      r.rec.code = CODE_W'(sweep_index[group] % NUM_CODES);
    end else begin
      if (chain) begin
        r.channel = CHAN_W'(group * GROUP_CHANNELS + (($urandom % 4 == 0) ? $urandom % 2 : 0));
      end else begin
        r.channel = CHAN_W'(group * GROUP_CHANNELS + $urandom % GROUP_CHANNELS);
      end
      pick = $urandom % 100;
      if (pick < tot_pct) begin
        r.rec.edge_type = EDGE_TOT;
      end else if (pick < tot_pct + trail_pct) begin
        r.rec.edge_type = EDGE_TRAIL;
      end else begin
        r.rec.edge_type = EDGE_LEAD;
      end
      r.rec.code = CODE_W'($urandom % NUM_CODES);
      if (r.rec.edge_type == EDGE_TOT) begin
        r.rec.trail_code = CODE_W'($urandom % NUM_CODES);
        r.rec.tot_cycles = TOT_CYC_W'(($urandom % 100 < zero_cycles_pct) ? 0 : $urandom);
        r.rec.tot_ovf = ($urandom % 100 < ovf_pct);
      end
      r.rec.enc_err = ($urandom % 100 < err_pct);
      r.rec.bypass  = ($urandom % 100 < bypass_pct);
      r.rec.res     = res_e'($urandom % 2);
      r.rec.walk    = walk_sel_t'($urandom % 4);
    end
    r.rec.stamp = count - STAMP_W'($urandom % MAX_AGE);
    // The decision only travels with the record, so it is taken from the
    // stamp rather than from a draw of its own, which keeps the stimulus.
    r.rec.dec = cluster_dec_t'(r.rec.stamp[$bits(cluster_dec_t)-1:0]);
    return r;
  endfunction

  // Every group offers a record and takes its buffer's ready through reset,
  // so each one is accessed in the first cycle after every reset.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_source
    always @(posedge clk) begin
      if (!rec_valid[g] || rec_ready[g]) begin
        if ((traffic_on || sweep_on) && (!rst_n || $urandom % 100 < rec_pct) &&
            (!sweep_on || sweep_index[g] < GROUP_CHANNELS * NUM_CODES)) begin
          rec[g] <= make_record(g);
          rec_valid[g] <= 1'b1;
          if (sweep_on) sweep_index[g] = sweep_index[g] + 1;
        end else begin
          rec_valid[g] <= 1'b0;
        end
      end
      buf_ready[g] <= !rst_n || ($urandom % 100 < ready_pct);
    end
  end

  // ENGINE MODEL
  engine_state_e engine_state;
  int engine_word;
  int engine_wait;
  int engine_rotation;
  int engine_channel;
  int engine_table[NUM_CODES];

  function automatic int rotation_channel(int index);
    int group;
    int local_channel;
    group = index % NUM_GROUPS;
    local_channel = (index / NUM_GROUPS) % GROUP_CHANNELS;
    if (chain) local_channel = (index / NUM_GROUPS) % 2;
    return group * GROUP_CHANNELS + local_channel;
  endfunction

  always @(posedge clk) begin
    invalidate <= traffic_on && (invalidate_every > 0) && ($urandom % invalidate_every == 0);
    if (!rst_n) begin
      invalidate   <= 1'b0;
      engine_state <= ENGINE_WAIT;
      engine_wait = engine_gap;
      cal_wr_en <= 1'b0;
      cal_swap  <= 1'b0;
    end else begin
      case (engine_state)
        ENGINE_WAIT: begin
          cal_wr_en <= 1'b0;
          cal_swap  <= 1'b0;
          if (engine_wait > 0) begin
            engine_wait = engine_wait - 1;
          end else if (engine_on && spare_ready &&
                       (swap_limit == 0 || swaps_done < swap_limit)) begin
            engine_channel = rotation_channel(engine_rotation);
            for (int k = 0; k < NUM_CODES; k++) begin
              engine_table[k] = 1 + $urandom % (FRACTION - 1);
            end
            engine_word = 0;
            engine_state <= ENGINE_WRITE;
          end
        end
        ENGINE_WRITE: begin
          if ($urandom % 100 < engine_stall_pct) begin
            cal_wr_en <= 1'b0;
          end else begin
            cal_wr_en   <= 1'b1;
            cal_wr_addr <= TABLE_ADDR_W'(engine_word);
            for (int lane = 0; lane < TABLE_LANES; lane++) begin
              cal_wr_data[lane*F_W+:F_W] <= F_W'(engine_table[engine_word*TABLE_LANES+lane]);
            end
            engine_word = engine_word + 1;
            if (engine_word == TABLE_WORDS) begin
              // Half the swaps come in the cycle of the last write.
              if ($urandom % 2 == 0) begin
                cal_swap <= 1'b1;
                cal_swap_channel <= CHAN_W'(engine_channel);
                if ($urandom % 100 < invalidate_on_swap_pct) invalidate <= 1'b1;
                engine_state <= ENGINE_RELEASE;
              end else begin
                engine_state <= ENGINE_SWAP;
              end
            end
          end
        end
        ENGINE_SWAP: begin
          cal_wr_en <= 1'b0;
          cal_swap <= 1'b1;
          cal_swap_channel <= CHAN_W'(engine_channel);
          if ($urandom % 100 < invalidate_on_swap_pct) invalidate <= 1'b1;
          engine_state <= ENGINE_RELEASE;
        end
        default: begin
          cal_wr_en <= 1'b0;
          cal_swap  <= 1'b0;
          engine_rotation = engine_rotation + 1;
          engine_wait = (engine_gap > 0) ? $urandom % engine_gap : 0;
          engine_state <= ENGINE_WAIT;
        end
      endcase
    end
  end

  // MONITOR AND REFERENCE UPDATE
  // Engine inputs take effect one cycle after they are presented: a request
  // in the cycle after the swap still reads the old table.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rec_ready != '0) begin
        $error("ready during reset");
        errors++;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        in_flight[g].delete();
        wait_first[g].delete();
        expected[g].delete();
        second_due[g]   = 0;
        tot_accepted[g] = 0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) model_valid[c] = 0;
      swap_seen = 0;
      invalidate_seen = 0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        check_group(g);
      end
      check_store();
      if (swap_seen) begin
        model_table[swap_seen_channel] = pending_table;
        model_valid[swap_seen_channel] = 1;
        swaps_done++;
      end
      if (invalidate_seen) begin
        for (int c = 0; c < NUM_CHANNELS; c++) model_valid[c] = 0;
        invalidates_done++;
      end
      swap_seen = cal_swap;
      swap_seen_channel = int'(cal_swap_channel);
      if (cal_swap) pending_table = engine_table;
      invalidate_seen = invalidate;
    end
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic check_store();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (table_valid[c] !== model_valid[c]) begin
        fail($sformatf("channel %0d valid bit %b, expected %b", c, table_valid[c], model_valid[c]));
      end
    end
  endtask

  task automatic check_group(int g);
    arb_rec_t r;
    arb_rec_t snoop_rec;
    logic snoop_expected;
    conv_hit_t e;
    int oldest_age;
    int next_due;
    logic [STAMP_W-1:0] oldest;

    // oldest stamp and busy
    if (busy[g] !== (in_flight[g].size() != 0)) begin
      fail($sformatf("group %0d busy %b with %0d records in flight", g, busy[g], in_flight[g].size()
           ));
    end
    if (in_flight[g].size() != 0) begin
      oldest_age = -1;
      for (int i = 0; i < in_flight[g].size(); i++) begin
        if (stamp_age(in_flight[g][i].rec.stamp) > oldest_age) begin
          oldest_age = stamp_age(in_flight[g][i].rec.stamp);
          oldest = in_flight[g][i].rec.stamp;
        end
      end
      if (oldest_stamp[g] !== oldest) begin
        fail($sformatf("group %0d oldest stamp %h, expected %h", g, oldest_stamp[g], oldest));
      end
    end else if (oldest_stamp[g] !== count) begin
      fail($sformatf(
           "group %0d idle oldest stamp %h, expected the count %h", g, oldest_stamp[g], count));
    end

    // handshake
    if (rec_ready[g] && (!buf_ready[g] || tot_accepted[g])) begin
      fail($sformatf("group %0d ready without room or during a TOT read", g));
    end

    // snoop: every table read except those of records with ENC_ERR or bypass
    snoop_expected = 1'b0;
    if (req[g].valid) begin
      snoop_rec = '0;
      if (second_due[g] == 1) snoop_rec = second_rec[g];
      else if (wait_first[g].size() != 0) snoop_rec = wait_first[g][0];
      snoop_expected = !snoop_rec.rec.enc_err && !snoop_rec.rec.bypass;
      if (snoop_expected) snoops_offered++;
      else snoops_withheld++;
    end
    if ((snoop_valid[g] !== snoop_expected) ||
        (snoop_expected && ((snoop_channel[g] !== req[g].channel) ||
                            (snoop_code[g] !== req[g].code) ||
                            (snoop_res[g] !== snoop_rec.rec.res)))) begin
      fail($sformatf(
           "group %0d snoop %b, expected %b for the table read", g, snoop_valid[g], snoop_expected
           ));
    end

    // table requests
    next_due = 0;
    if (second_due[g] == 1) begin
      if (!(req[g].valid && req[g].second)) begin
        fail($sformatf("group %0d missing trailing read", g));
      end else if (req[g].channel !== second_rec[g].channel ||
                   req[g].code !== second_rec[g].rec.trail_code) begin
        fail($sformatf(
             "group %0d trailing read of channel %0d code %0d, expected %0d %0d",
             g,
             req[g].channel,
             req[g].code,
             second_rec[g].channel,
             second_rec[g].rec.trail_code
             ));
      end
    end else if (second_due[g] == 2) begin
      if (req[g].valid) fail($sformatf("group %0d read after an overflowed TOT record", g));
    end else if (req[g].valid) begin
      if (req[g].second) begin
        fail($sformatf("group %0d unexpected trailing read", g));
      end else if (wait_first[g].size() == 0) begin
        fail($sformatf("group %0d read with no record waiting", g));
      end else begin
        r = wait_first[g].pop_front();
        if (req[g].channel !== r.channel || req[g].code !== r.rec.code) begin
          fail($sformatf(
               "group %0d read channel %0d code %0d, expected %0d %0d",
               g,
               req[g].channel,
               req[g].code,
               r.channel,
               r.rec.code
               ));
        end
        expected[g].push_back(expect_hit(r, model_valid[int'(r.channel)], int'(r.channel)));
        if (swaps_done == 0 && !model_valid[int'(r.channel)]) raw_before_swap++;
        if (swap_seen && swap_seen_channel == int'(r.channel)) begin
          swap_burst_reads++;
          if (r.rec.edge_type == EDGE_TOT && !r.rec.tot_ovf) straddles++;
        end
        if (r.rec.edge_type == EDGE_TOT) begin
          second_rec[g] = r;
          next_due = r.rec.tot_ovf ? 2 : 1;
        end
      end
    end
    second_due[g] = next_due;
    if (wait_first[g].size() != 0) begin
      fail($sformatf("group %0d record accepted but not read in the next cycle", g));
      wait_first[g].delete();
    end

    // converted hits
    if (hit_valid[g]) begin
      if (expected[g].size() == 0 || in_flight[g].size() == 0) begin
        fail($sformatf("group %0d hit with nothing expected", g));
      end else begin
        e = expected[g].pop_front();
        r = in_flight[g].pop_front();
        if (hit[g] !== e) begin
          fail($sformatf(
               "group %0d hit ch %0d edge %0d raw %b fine %0d width %0d, expected ch %0d raw %b fine %0d width %0d",
               g,
               hit[g].channel,
               hit[g].edge_type,
               hit[g].flags.raw,
               hit[g].fine,
               hit[g].width,
               e.channel,
               e.flags.raw,
               e.fine,
               e.width
               ));
        end
        if (r.rec.stamp !== hit[g].stamp) fail($sformatf("group %0d hit out of order", g));
        hits_checked++;
        if (e.flags.raw) hits_raw++;
        else hits_calibrated++;
        if (r.rec.bypass) hits_bypass++;
        if (e.edge_type == EDGE_TOT && e.flags.tot_ovf) hits_ovf++;
        else if (e.edge_type == EDGE_TOT && e.flags.raw) hits_tot_raw++;
        else if (e.edge_type == EDGE_TOT) begin
          hits_tot_calibrated++;
          if (e.width == 0) hits_width_clamped++;
        end
        if (!e.flags.raw && e.edge_type == EDGE_LEAD)
          covered[int'(e.channel)][int'(r.rec.code)] = 1;
      end
    end

    // accepted records
    tot_accepted[g] = 0;
    if (rec_valid[g] && rec_ready[g]) begin
      in_flight[g].push_back(rec[g]);
      wait_first[g].push_back(rec[g]);
      tot_accepted[g] = (rec[g].rec.edge_type == EDGE_TOT);
      if (!rst_n_before && resets_done > 0) first_cycle_accepts++;
    end
  endtask


  // SEQUENCE
  longint unsigned watchdog_limit;

  initial begin
    int unsigned next_reset;
    watchdog_limit  = 64'(traffic_cycles) * 4 + 200000;
    engine_rotation = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sweep_index[g] = 0;
      rec_valid[g]   = 1'b0;
    end
    cal_wr_en  = 1'b0;
    cal_swap   = 1'b0;
    invalidate = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (sweep) begin
      engine_on = 1;
      wait (swaps_done >= NUM_CHANNELS && spare_ready);
      @(posedge clk);
      sweep_on = 1;
      wait (sweep_index[0] >= GROUP_CHANNELS * NUM_CODES &&
            sweep_index[NUM_GROUPS-1] >= GROUP_CHANNELS * NUM_CODES);
      @(posedge clk);
      sweep_on = 0;
    end else begin
      traffic_on = 1;
      next_reset = traffic_cycles / (resets + 1);
      for (int unsigned t = 0; t < traffic_cycles; t++) begin
        @(posedge clk);
        if (t == engine_delay) engine_on = 1;
        if (resets_done < resets && t == next_reset) begin
          rst_n <= 1'b0;
          repeat (1 + $urandom % 4) @(posedge clk);
          rst_n <= 1'b1;
          resets_done++;
          next_reset = t + traffic_cycles / (resets + 1);
        end
      end
      traffic_on = 0;
      engine_on  = 0;
    end

    // drain
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (in_flight[g].size() != 0 || expected[g].size() != 0 || rec_valid[g]) begin
        fail($sformatf("group %0d did not drain: %0d in flight", g, in_flight[g].size()));
      end
    end

    $display("hits %0d calibrated %0d raw %0d bypass %0d tot calibrated %0d tot raw %0d",
             hits_checked, hits_calibrated, hits_raw, hits_bypass, hits_tot_calibrated,
             hits_tot_raw);
    $display("width clamped %0d overflow %0d swaps %0d invalidates %0d resets %0d",
             hits_width_clamped, hits_ovf, swaps_done, invalidates_done, resets_done);
    $display("raw before the first swap %0d, reads in a swap cycle %0d, TOT straddles %0d",
             raw_before_swap, swap_burst_reads, straddles);
    $display("accepts in the first cycle after reset %0d", first_cycle_accepts);
    $display("snoops offered %0d, withheld for ENC_ERR or bypass %0d", snoops_offered,
             snoops_withheld);

    if (hits_checked == 0) fail("no hit checked");
    if (hits_calibrated < min_calibrated) fail("too few calibrated hits");
    if (straddles < min_straddles) fail("too few TOT records straddling a swap");
    if (swap_burst_reads < min_swap_reads) fail("too few reads of a channel in its swap cycle");
    if (invalidates_done < min_invalidates) fail("too few invalidates");
    if (resets_done < resets) fail("resets not all applied");
    if (first_cycle_accepts != resets_done * NUM_GROUPS)
      fail($sformatf("%0d accesses in the first cycle after %0d resets, one per group expected",
                     first_cycle_accepts, resets_done));
    if (bypass_pct > 0 && hits_bypass == 0) fail("no bypass hit");
    if (!sweep && engine_delay > 0 && raw_before_swap == 0)
      fail("no raw hit before the first swap");
    if (sweep) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int k = 0; k < NUM_CODES; k++) begin
          if (!covered[c][k]) begin
            fail($sformatf("channel %0d code %0d never converted with its table", c, k));
            break;
          end
        end
      end
    end

    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "TB FAIL: watchdog after %0d cycles", cycle);
  end

endmodule
