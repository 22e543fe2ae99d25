// Checks every calibrated lookup response against a model of the tables.
module tw_table_checker #(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_GROUPS   = 8
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input tw_pkg::tbl_req_t [          NUM_GROUPS-1:0] i_req,
    input tw_pkg::tbl_rsp_t [          NUM_GROUPS-1:0] o_rsp,
    input logic                                        i_cal_wr_en,
    input logic             [tw_pkg::TABLE_ADDR_W-1:0] i_cal_wr_addr,
    input logic             [tw_pkg::TABLE_DATA_W-1:0] i_cal_wr_data,
    input logic                                        i_cal_swap,
    input logic             [      tw_pkg::CHAN_W-1:0] i_cal_swap_channel,
    input logic                                        i_invalidate,
    input logic             [        NUM_CHANNELS-1:0] o_table_valid
);

  import tw_pkg::*;

  localparam int LANE_W = $clog2(TABLE_LANES);

  typedef logic [TABLE_DATA_W-1:0] word_t;

  // TABLE MODEL
  // Entries the engine has not written since reset are unknown and skipped.
  word_t spare_word[TABLE_WORDS];
  logic [TABLE_WORDS-1:0] spare_known;
  word_t table_word[NUM_CHANNELS][TABLE_WORDS];
  logic [TABLE_WORDS-1:0] table_known[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] valid_r;

  logic wr_en_r;
  logic [TABLE_ADDR_W-1:0] wr_addr_r;
  word_t wr_data_r;
  logic swap_r;
  logic [CHAN_W-1:0] swap_channel_r;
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
    wr_data_r <= i_cal_wr_data;
    swap_channel_r <= i_cal_swap_channel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_known <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) table_known[c] <= '0;
      valid_r <= '0;
    end else begin
      if (swap_r) begin
        table_word[swap_channel_r] <= spare_word;
        table_known[swap_channel_r] <= spare_known;
        spare_word <= table_word[swap_channel_r];
        spare_known <= table_known[swap_channel_r];
      end else if (wr_en_r) begin
        spare_word[wr_addr_r]  <= wr_data_r;
        spare_known[wr_addr_r] <= 1'b1;
      end

      if (invalidate_r) begin
        valid_r <= '0;
      end else if (swap_r) begin
        valid_r[swap_channel_r] <= 1'b1;
      end
    end
  end

  // EXPECTED RESPONSES
  // A trailing read uses the table of the read before it.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [CHAN_W-1:0] table_channel;
    logic [CHAN_W-1:0] lead_channel_r;
    logic lead_valid_r;
    logic expect_cal;
    logic expect_known;
    logic [F_W-1:0] expect_f;
    logic [TBL_LATENCY-1:0] pipe_valid_r;
    logic [TBL_LATENCY-1:0] pipe_cal_r;
    logic [TBL_LATENCY-1:0] pipe_known_r;
    logic [TBL_LATENCY-1:0][F_W-1:0] pipe_f_r;
    logic [CODE_W-LANE_W-1:0] word_index;
    logic [LANE_W-1:0] lane;

    assign word_index = i_req[g].code[CODE_W-1:LANE_W];
    assign lane = i_req[g].code[LANE_W-1:0];
    assign table_channel = i_req[g].second ? lead_channel_r : i_req[g].channel;

    // Table state seen by the read, frozen for a trailing read
    logic [NUM_CHANNELS-1:0] lead_valid_bits_r;
    word_t lead_word_r[TABLE_WORDS];
    logic [TABLE_WORDS-1:0] lead_known_r;

    always_comb begin
      if (i_req[g].second) begin
        expect_cal = lead_valid_r;
        expect_known = lead_known_r[word_index];
        expect_f = lead_word_r[word_index][lane*F_W+:F_W];
      end else begin
        expect_cal = valid_r[i_req[g].channel];
        expect_known = table_known[i_req[g].channel][word_index];
        expect_f = table_word[i_req[g].channel][word_index][lane*F_W+:F_W];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_req[g].valid && !i_req[g].second) begin
        lead_channel_r <= i_req[g].channel;
        lead_valid_r <= valid_r[i_req[g].channel];
        lead_word_r <= table_word[i_req[g].channel];
        lead_known_r <= table_known[i_req[g].channel];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pipe_valid_r <= '0;
      end else begin
        pipe_valid_r <= {pipe_valid_r[TBL_LATENCY-2:0], i_req[g].valid};
      end
      pipe_cal_r <= {pipe_cal_r[TBL_LATENCY-2:0], expect_cal};
      pipe_known_r <= {pipe_known_r[TBL_LATENCY-2:0], expect_known};
      pipe_f_r <= {pipe_f_r[TBL_LATENCY-2:0], expect_f};
    end

    a_response_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp[g].valid == pipe_valid_r[TBL_LATENCY-1]);

    a_response_calibrated_as_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp[g].valid |-> o_rsp[g].calibrated == pipe_cal_r[TBL_LATENCY-1]);

    a_response_from_complete_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp[g].valid && o_rsp[g].calibrated && pipe_known_r[TBL_LATENCY-1]
        |-> o_rsp[g].f == pipe_f_r[TBL_LATENCY-1]);
  end

  a_valid_bits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_valid == valid_r);

endmodule
