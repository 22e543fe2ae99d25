// Proof wrapper of the table store against a model of one table entry.
module tw_formal_table (
    input logic i_clk,
    input logic i_rst_n,
    input tw_pkg::tbl_req_t i_req,
    input logic i_cal_wr_en,
    input logic [tw_pkg::TABLE_ADDR_W-1:0] i_cal_wr_addr,
    input logic [tw_pkg::TABLE_DATA_W-1:0] i_cal_wr_data,
    input logic i_cal_swap,
    input logic [tw_pkg::CHAN_W-1:0] i_cal_swap_channel,
    input logic i_invalidate
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;
  localparam int LANE_W = $clog2(TABLE_LANES);

  typedef logic [F_W-1:0] entry_t;

  // RESET
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // DESIGN
  tbl_rsp_t rsp;
  logic spare_ready;
  logic [CHANNELS-1:0] table_valid;

  tw_table_store #(
      .NUM_CHANNELS(CHANNELS)
  ) u_store (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req             (i_req),
      .o_rsp             (rsp),
      .i_cal_wr_en       (i_cal_wr_en),
      .i_cal_wr_addr     (i_cal_wr_addr),
      .i_cal_wr_data     (i_cal_wr_data),
      .i_cal_swap        (i_cal_swap),
      .i_cal_swap_channel(i_cal_swap_channel),
      .o_spare_ready     (spare_ready),
      .i_invalidate      (i_invalidate),
      .o_table_valid     (table_valid)
  );

  // TRACKED ENTRY
  // The model keeps one entry, at a word and lane that hold their start
  // value, of the spare and of each channel's table.
  logic [TABLE_ADDR_W-1:0] tracked_word;
  logic [LANE_W-1:0] tracked_lane;

  always_ff @(posedge i_clk) begin
    tracked_word <= tracked_word;
    tracked_lane <= tracked_lane;
  end

  // ENGINE PORT STAGE
  logic wr_en_r;
  logic [TABLE_ADDR_W-1:0] wr_addr_r;
  entry_t wr_entry_r;
  logic swap_r;
  logic swap_channel_r;
  logic invalidate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      swap_r <= 1'b0;
      invalidate_r <= 1'b0;
    end else begin
      wr_en_r <= i_cal_wr_en;
      swap_r <= i_cal_swap;
      invalidate_r <= i_invalidate;
    end
    wr_addr_r <= i_cal_wr_addr;
    wr_entry_r <= i_cal_wr_data[tracked_lane*F_W+:F_W];
    swap_channel_r <= i_cal_swap_channel[0];
  end

  // TABLE MODEL
  logic spare_known_r;
  entry_t spare_entry_r;
  logic [CHANNELS-1:0] known_r;
  entry_t [CHANNELS-1:0] entry_r;
  logic [CHANNELS-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_known_r <= 1'b0;
      known_r <= '0;
      valid_r <= '0;
    end else begin
      if (swap_r) begin
        known_r[swap_channel_r] <= spare_known_r;
        entry_r[swap_channel_r] <= spare_entry_r;
        spare_known_r <= known_r[swap_channel_r];
        spare_entry_r <= entry_r[swap_channel_r];
      end else if (wr_en_r && wr_addr_r == tracked_word) begin
        spare_known_r <= 1'b1;
        spare_entry_r <= wr_entry_r;
      end

      if (invalidate_r) begin
        valid_r <= '0;
      end else if (swap_r) begin
        valid_r[swap_channel_r] <= 1'b1;
      end
    end
  end

  // EXPECTED RESPONSES
  // A trailing read takes the table of the read before it.
  logic req_channel;
  logic expect_valid;
  logic expect_cal;
  logic expect_check;
  entry_t expect_entry;
  logic lead_cal_r;
  logic lead_check_r;
  entry_t lead_entry_r;
  logic [TBL_LATENCY-1:0] pipe_valid_r;
  logic [TBL_LATENCY-1:0] pipe_cal_r;
  logic [TBL_LATENCY-1:0] pipe_check_r;
  entry_t [TBL_LATENCY-1:0] pipe_entry_r;

  assign req_channel = i_req.channel[0];

  always_comb begin
    expect_valid = i_req.valid;
    if (i_req.second) begin
      expect_cal = lead_cal_r;
      expect_check = lead_check_r && i_req.code[CODE_W-1:LANE_W] == tracked_word
          && i_req.code[LANE_W-1:0] == tracked_lane;
      expect_entry = lead_entry_r;
    end else begin
      expect_cal = valid_r[req_channel];
      expect_check = known_r[req_channel] && i_req.code[CODE_W-1:LANE_W] == tracked_word
          && i_req.code[LANE_W-1:0] == tracked_lane;
      expect_entry = entry_r[req_channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.valid && !i_req.second) begin
      lead_cal_r   <= valid_r[req_channel];
      lead_check_r <= known_r[req_channel];
      lead_entry_r <= entry_r[req_channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[TBL_LATENCY-2:0], expect_valid};
    end
    pipe_cal_r   <= {pipe_cal_r[TBL_LATENCY-2:0], expect_cal};
    pipe_check_r <= {pipe_check_r[TBL_LATENCY-2:0], expect_check};
    pipe_entry_r <= {pipe_entry_r[TBL_LATENCY-2:0], expect_entry};
  end

  // ENGINE AND LOOKUP RULES
  logic req_lead_r;

  always_ff @(posedge i_clk) begin
    req_lead_r <= i_rst_n && i_req.valid && !i_req.second;
  end

  always_comb begin
    assume (i_rst_n == !start_r);
    if (!start_r) begin
      if (i_cal_wr_en || i_cal_swap) assume (spare_ready);
      if (i_cal_swap) assume (!i_cal_wr_en && i_cal_swap_channel < CHAN_W'(CHANNELS));
      if (i_req.valid) begin
        assume (i_req.channel < CHAN_W'(CHANNELS));
        assume (int'(i_req.code) < TABLE_WORDS * TABLE_LANES);
        if (i_req.second) assume (req_lead_r);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The stored entry of each table RAM and its read register, at the
  // tracked word and lane, tie the store to the model. The store's
  // registers are copied to local names first, because the prover's front
  // end fails on hierarchical names inside the checks.
  localparam int TABLES = CHANNELS + 1;

  typedef logic [TABLE_PTR_W-1:0] table_t;

  entry_t [TABLES-1:0] stored;
  entry_t [TABLES-1:0] read_out;
  logic [TABLES-1:0] engine_owned;
  logic [TABLES-1:0] group_owned;
  logic [TABLES-1:0] store_read;
  logic [TABLES-1:0][LANE_W-1:0] store_lane;
  entry_t [TABLES-1:0] store_entry;
  table_t [CHANNELS-1:0] store_ptr;
  table_t store_spare;
  logic [2:0] store_guard;
  logic store_spare_ready;
  logic store_wr_en;
  logic store_swap;
  logic store_invalidate;
  logic [TABLE_ADDR_W-1:0] store_wr_addr;
  entry_t store_wr_entry;
  logic [CHAN_W-1:0] store_swap_channel;
  logic [2:0] stage_valid;
  logic [2:0] stage_cal;
  table_t [2:0] stage_ptr;
  logic [TABLE_ADDR_W-1:0] stage1_word;
  logic [LANE_W-1:0] stage1_lane;

  for (genvar t = 0; t < TABLES; t++) begin : g_table_copy
    assign stored[t] = u_store.g_table[t].u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[tracked_word][tracked_lane*F_W+:F_W];
    assign read_out[t] = u_store.g_table[t].u_ram.g_macro.g_row[0].g_col[0].u_macro.rd_out[tracked_lane*F_W+:F_W];
    assign engine_owned[t] = u_store.owner_r[t].engine;
    assign group_owned[t] = u_store.owner_r[t].group == '0;
    assign store_read[t] = u_store.read_r[t];
    assign store_lane[t] = u_store.lane_r[t];
    assign store_entry[t] = u_store.entry_r[t];
  end

  assign store_ptr = u_store.ptr_r;
  assign store_spare = u_store.spare_r;
  assign store_guard = 3'(u_store.guard_r);
  assign store_spare_ready = u_store.spare_ready_r;
  assign store_wr_en = u_store.wr_en_r;
  assign store_swap = u_store.swap_r;
  assign store_invalidate = u_store.invalidate_r;
  assign store_wr_addr = u_store.wr_addr_r;
  assign store_wr_entry = u_store.wr_data_r[tracked_lane*F_W+:F_W];
  assign store_swap_channel = u_store.swap_channel_r;
  assign stage_valid = {u_store.s3_valid_r[0], u_store.s2_valid_r[0], u_store.s1_valid_r[0]};
  assign stage_cal = {u_store.s3_cal_r[0], u_store.s2_cal_r[0], u_store.s1_cal_r[0]};
  assign stage_ptr = {u_store.s3_ptr_r[0], u_store.s2_ptr_r[0], u_store.s1_ptr_r[0]};
  assign stage1_word = TABLE_ADDR_W'(u_store.s1_word_r[0]);
  assign stage1_lane = u_store.s1_lane_r[0];

  function automatic logic free_for_reads(input table_t table_index, input logic [TABLES-1:0] engine);
    return int'(table_index) < TABLES && !engine[table_index];
  endfunction

  always_comb begin
    if (!start_r) begin
      // pointers, owners and the guard
      a_pointers_distinct :
      assert (store_ptr[0] != store_ptr[1] && store_spare != store_ptr[0]
          && store_spare != store_ptr[1] && int'(store_spare) < TABLES);
      a_channel_tables_read_only :
      assert (free_for_reads(store_ptr[0], engine_owned) && free_for_reads(store_ptr[1], engine_owned));
      a_one_group : assert (group_owned == '1);
      a_spare_owner : assert (engine_owned[store_spare] == (store_guard == '0));
      a_spare_ready : assert (store_spare_ready == (store_guard == '0 && !store_swap));
      a_guard_range : assert (int'(store_guard) <= TBL_LATENCY + 2);

      // engine port copies
      a_port_copy : assert (store_wr_en == wr_en_r && store_swap == swap_r
          && store_invalidate == invalidate_r);
      if (wr_en_r) a_write_copy : assert (store_wr_addr == wr_addr_r && store_wr_entry == wr_entry_r);
      if (swap_r) a_swap_channel_copy : assert (store_swap_channel == CHAN_W'(swap_channel_r));

      // table contents
      if (spare_known_r) a_spare_stored : assert (stored[store_spare] == spare_entry_r);
      if (known_r[0]) a_table0_stored : assert (stored[store_ptr[0]] == entry_r[0]);
      if (known_r[1]) a_table1_stored : assert (stored[store_ptr[1]] == entry_r[1]);

      // reads in flight
      a_stage_valid : assert (stage_valid == pipe_valid_r[2:0]);
      a_stage_cal : assert (((stage_cal ^ pipe_cal_r[2:0]) & stage_valid) == '0);
      a_stage_owned :
      assert ((!(stage_valid[0] && stage_cal[0]) || free_for_reads(stage_ptr[0], engine_owned))
          && (!(stage_valid[1] && stage_cal[1]) || free_for_reads(stage_ptr[1], engine_owned))
          && (!(stage_valid[2] && stage_cal[2]) || free_for_reads(stage_ptr[2], engine_owned)));
      if (pipe_valid_r[0] && pipe_cal_r[0] && pipe_check_r[0]) begin
        a_stage1_entry : assert (stage1_word == tracked_word && stage1_lane == tracked_lane
            && stored[stage_ptr[0]] == pipe_entry_r[0]);
      end
      a_stage_guarded :
      assert ((!(stage_valid[0] && stage_cal[0] && stage_ptr[0] == store_spare)
              || int'(store_guard) >= TBL_LATENCY + 1)
          && (!(stage_valid[1] && stage_cal[1] && stage_ptr[1] == store_spare)
              || int'(store_guard) >= TBL_LATENCY)
          && (!(stage_valid[2] && stage_cal[2] && stage_ptr[2] == store_spare)
              || int'(store_guard) >= TBL_LATENCY - 1));
      if (req_lead_r) begin
        if (lead_cal_r && stage_ptr[0] == store_spare) begin
          a_lead_guarded : assert (int'(store_guard) == TBL_LATENCY + 2);
        end
        a_lead_cal : assert (stage_cal[0] == lead_cal_r);
        if (lead_cal_r) a_lead_owned : assert (free_for_reads(stage_ptr[0], engine_owned));
        if (lead_cal_r && lead_check_r) a_lead_entry : assert (stored[stage_ptr[0]] == lead_entry_r);
      end
      if (pipe_valid_r[1] && pipe_cal_r[1]) begin
        a_stage2_read : assert (store_read[stage_ptr[1]]);
        if (pipe_check_r[1]) begin
          a_stage2_entry : assert (store_lane[stage_ptr[1]] == tracked_lane
              && read_out[stage_ptr[1]] == pipe_entry_r[1]);
        end
      end
      if (pipe_valid_r[2] && pipe_cal_r[2] && pipe_check_r[2]) begin
        a_stage3_entry : assert (store_entry[stage_ptr[2]] == pipe_entry_r[2]);
      end
    end
  end

  // PROPERTIES
  logic response_ok;

  always_comb begin
    response_ok = rsp.valid == pipe_valid_r[TBL_LATENCY-1];
    if (rsp.valid) begin
      response_ok &= rsp.calibrated == pipe_cal_r[TBL_LATENCY-1];
      if (rsp.calibrated && pipe_check_r[TBL_LATENCY-1]) begin
        response_ok &= rsp.f == pipe_entry_r[TBL_LATENCY-1];
      end
    end
  end

  a_response_from_complete_table :
  assert property (@(posedge i_clk) start_r || response_ok);

  a_valid_bits_match :
  assert property (@(posedge i_clk) start_r || table_valid == valid_r);

endmodule
