// Readout formatter: trailer fields, CRC-32 and the AXI4-Stream master.
module tw_formatter #(
    parameter int SUM_W = 9
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_word_valid,
    input  logic [tw_pkg::WORD_W-1:0] i_word,
    output logic                      o_word_ready,
    input  logic [         SUM_W-1:0] i_lost_inc,
    output logic [              63:0] o_axis_tdata,
    output logic                      o_axis_tvalid,
    output logic                      o_axis_tlast,
    input  logic                      i_axis_tready
);

  import tw_pkg::*;

  localparam int LOST_SUM_W = ((SUM_W > CNT_W) ? SUM_W : CNT_W) + 1;
  localparam logic [LOST_SUM_W-1:0] LOST_LIMIT = LOST_SUM_W'(2 ** CNT_W - 1);

  // INPUT DECODE
  logic accept;
  tag_e in_tag;
  logic in_header;
  logic in_hit;
  logic in_cluster;
  logic in_trailer;
  logic in_body;  // hit or cluster word, counted and in the CRC

  assign accept = i_word_valid && o_word_ready;
  assign in_tag = tag_e'(i_word[WORD_W-1-:2]);
  assign in_header = (in_tag == TAG_HEADER);
  assign in_hit = (in_tag == TAG_HIT);
  assign in_cluster = (in_tag == TAG_CLUSTER);
  assign in_trailer = (in_tag == TAG_TRAILER);
  assign in_body = in_hit || in_cluster;

  // CRC AND HIT COUNT
  logic [31:0] crc_r;  // running value, before the final inversion
  logic [CNT_W-1:0] hit_count_r;
  logic [31:0] crc_nxt;

  // The CRC step is linear, so the word's term and the state's term are
  // built apart and only their sum waits for the tag decode.
  logic [31:0] crc_data_term;
  logic [31:0] crc_state_term;
  logic [31:0] crc_state_step;

  // Both terms are taken from constant matrices, one parity per bit,
  // because the bit-serial form leaves synthesis deep XOR chains into crc_r.
  function automatic logic [31:0][31:0] crc_state_rows();
    logic [31:0][31:0] rows;
    logic [31:0] image;
    rows = '0;
    for (int column = 0; column < 32; column++) begin
      image = crc32_word(32'h1 << column, 64'h0);
      for (int row = 0; row < 32; row++) begin
        rows[row][column] = image[row];
      end
    end
    return rows;
  endfunction

  function automatic logic [31:0][63:0] crc_data_rows();
    logic [31:0][63:0] rows;
    logic [31:0] image;
    rows = '0;
    for (int column = 0; column < 64; column++) begin
      image = crc32_word(32'h0, 64'h1 << column);
      for (int row = 0; row < 32; row++) begin
        rows[row][column] = image[row];
      end
    end
    return rows;
  endfunction

  localparam logic [31:0][31:0] CRC_STATE_ROWS = crc_state_rows();
  localparam logic [31:0][63:0] CRC_DATA_ROWS = crc_data_rows();

  always_comb begin
    for (int row = 0; row < 32; row++) begin
      crc_state_step[row] = ^(crc_r & CRC_STATE_ROWS[row]);
      crc_data_term[row]  = ^(i_word & CRC_DATA_ROWS[row]);
    end
  end
  assign crc_state_term = in_header ? crc32_word(CRC_INIT, 64'h0) : crc_state_step;
  assign crc_nxt = crc_state_term ^ crc_data_term;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_r <= CRC_INIT;
    else if (accept && (in_header || in_body)) crc_r <= crc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hit_count_r <= '0;
    else if (accept && in_header) hit_count_r <= '0;
    else if (accept && in_body) hit_count_r <= hit_count_r + 1'b1;
  end

  // LOST COUNT
  // A loss that arrives in the cycle a trailer is formed goes into that
  // trailer, so the accumulator restarts from zero rather than from the input.
  logic [CNT_W-1:0] lost_r;
  logic lost_sat_r;
  logic [LOST_SUM_W-1:0] lost_total;
  logic lost_over;
  logic [CNT_W-1:0] lost_value;
  logic form_trailer;

  assign lost_total = LOST_SUM_W'(lost_r) + LOST_SUM_W'(i_lost_inc);
  assign lost_over = lost_sat_r || (lost_total > LOST_LIMIT);
  assign lost_value = lost_over ? CNT_W'(LOST_LIMIT) : lost_total[CNT_W-1:0];
  assign form_trailer = accept && in_trailer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
      lost_sat_r <= 1'b0;
    end else if (form_trailer) begin
      lost_r <= '0;
      lost_sat_r <= 1'b0;
    end else if (|i_lost_inc) begin
      lost_r <= lost_value;
      lost_sat_r <= lost_over;
    end
  end

  // WORD FORMATTING
  logic [WORD_W-1:0] out_word;

  always_comb begin
    trailer_word_t trailer;
    trailer = i_word;
    trailer.lost_sat = lost_over;
    trailer.hit_count = hit_count_r;
    trailer.lost_count = lost_value;
    trailer.crc = ~crc_r;
    out_word = in_trailer ? trailer : i_word;
  end

  // SKID BUFFER
  // The input ready comes from the skid register alone, and i_axis_tready
  // only steers the load enables of the two output registers.
  logic main_valid_r;
  logic [WORD_W-1:0] main_word_r;
  logic main_last_r;
  logic skid_valid_r;
  logic [WORD_W-1:0] skid_word_r;
  logic skid_last_r;
  logic main_free;

  assign main_free = !main_valid_r || i_axis_tready;
  assign o_word_ready = i_rst_n && !skid_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
    end else if (main_free) begin
      main_valid_r <= skid_valid_r || accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (main_free && skid_valid_r) begin
      main_word_r <= skid_word_r;
      main_last_r <= skid_last_r;
    end else if (main_free && accept) begin
      main_word_r <= out_word;
      main_last_r <= in_trailer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (main_free) begin
      skid_valid_r <= 1'b0;
    end else if (accept) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_free && accept) begin
      skid_word_r <= out_word;
      skid_last_r <= in_trailer;
    end
  end

  // The reset is synchronous, so the valid register still holds its value in
  // the first cycle of a reset. The mask keeps the stream quiet in that cycle.
  // The last flag has no reset of its own and follows the valid.
  assign o_axis_tdata  = main_word_r;
  assign o_axis_tvalid = main_valid_r && i_rst_n;
  assign o_axis_tlast  = main_last_r && o_axis_tvalid;

  // ASSERTIONS
  axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid && !i_axis_tready |=>
      o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));

  axis_tlast_on_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid |-> o_axis_tlast == (tag_e'(o_axis_tdata[WORD_W-1-:2]) == TAG_TRAILER));

  axis_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axis_tvalid);

  input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !o_word_ready |=> i_word_valid && $stable(
      i_word
  ));

  // Every tag is a word type, so the check is on the order of the types.
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_frame_r <= 1'b0;
    else if (accept && in_header) in_frame_r <= 1'b1;
    else if (accept && in_trailer) in_frame_r <= 1'b0;
  end

  input_header_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && in_header |-> !in_frame_r);

  input_body_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (in_body || in_trailer) |-> in_frame_r);

  // verilator lint_off UNUSEDSIGNAL
  cluster_word_t in_cluster_word;  // only the zero field is checked
  // verilator lint_on UNUSEDSIGNAL
  assign in_cluster_word = i_word;

  input_cluster_zero_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && in_cluster |-> in_cluster_word.zero == '0);

  crc_restarts_at_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && in_header |=> crc_r == crc32_word(
      CRC_INIT, $past(i_word)
  ) && hit_count_r == '0);

  hit_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && in_body |-> hit_count_r != '1);

  skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);

endmodule
