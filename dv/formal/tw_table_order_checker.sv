// Checks that every table the engine writes rises with the raw code.
module tw_table_order_checker (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            o_wr_en,
    input logic [tw_pkg::TABLE_ADDR_W-1:0] o_wr_addr,
    input logic [tw_pkg::TABLE_DATA_W-1:0] o_wr_data
);

  import tw_pkg::*;

  typedef logic [F_W-1:0] entry_t;

  logic [TABLE_ADDR_W-1:0] last_addr_r;
  entry_t last_entry_r;
  logic lanes_rise;

  always_comb begin
    lanes_rise = 1'b1;
    for (int lane = 1; lane < TABLE_LANES; lane++) begin
      if (o_wr_data[lane*F_W+:F_W] < o_wr_data[(lane-1)*F_W+:F_W]) lanes_rise = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_en) begin
      last_addr_r  <= o_wr_addr;
      last_entry_r <= o_wr_data[(TABLE_LANES-1)*F_W+:F_W];
    end
  end

  // ASSERTIONS
  a_word_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> lanes_rise);

  a_table_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_en && o_wr_addr != '0 |-> last_addr_r == o_wr_addr - 1'b1
      && o_wr_data[F_W-1:0] >= last_entry_r);

  a_entries_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_en |-> o_wr_data[F_W-1:0] >= entry_t'(F_MIN));

endmodule
