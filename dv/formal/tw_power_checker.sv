// Checks that a channel's clock runs for every announced snapshot until its records have left.
module tw_power_checker #(
    parameter int CHANNELS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_test_mode,
    input logic [CHANNELS-1:0] i_ch_en,
    input logic [CHANNELS-1:0] i_activity,
    input logic [CHANNELS-1:0] i_tot_open,
    input logic [CHANNELS-1:0] channel_open
);

  import tw_pkg::*;

  localparam int FLUSH_CYCLES = ENC_LATENCY + ASM_LATENCY;

  // The activity flag of the snapshot of cycle e comes two cycles before it,
  // and the channel enable of cycle e decides.
  logic [1:0][CHANNELS-1:0] ch_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_en_r <= '0;
    end else begin
      ch_en_r <= {ch_en_r[0], i_ch_en};
    end
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    a_open_for_announced_edge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_test_mode)
        i_activity[ch] && ch_en_r[1][ch] |=> channel_open[ch] [* FLUSH_CYCLES + 1]);

    a_open_with_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_test_mode)
        i_tot_open[ch] |-> channel_open[ch]);
  end

endmodule
