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
