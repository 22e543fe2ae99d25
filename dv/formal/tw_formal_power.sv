// Proof wrapper of the power controller of a two-channel group.
module tw_formal_power (
    input logic i_clk,
    input logic i_rst_n,
    input tw_pkg::fe_cfg_t i_fe_cfg,
    input logic [1:0] i_ch_en,
    input logic i_idle_gate,
    input logic [tw_pkg::IDLE_W-1:0] i_idle_cycles,
    input logic [1:0] i_activity,
    input logic [1:0] i_tot_open,
    input logic [1:0] i_front_busy,
    input logic i_group_busy
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;
  // A snapshot is captured at the end of its cycle on the port and leaves
  // the assembler's record register this many edges later.
  localparam int FLUSH_CYCLES = ENC_LATENCY + ASM_LATENCY;

  // RESET
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // DESIGN
  fe_cfg_t [CHANNELS-1:0] fe_cfg;
  logic [CHANNELS-1:0] channel_clk;
  logic group_clk;
  logic [CHANNELS-1:0] gated;
  logic [CHANNELS-1:0] gate_open;

  tw_power_ctrl #(
      .CHANNELS(CHANNELS)
  ) u_power (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (1'b0),
      .i_fe_cfg     (i_fe_cfg),
      .i_ch_en      (i_ch_en),
      .i_idle_gate  (i_idle_gate),
      .i_idle_cycles(i_idle_cycles),
      .i_activity   (i_activity),
      .o_fe_cfg     (fe_cfg),
      .i_tot_open   (i_tot_open),
      .i_front_busy (i_front_busy),
      .i_group_busy (i_group_busy),
      .o_channel_clk(channel_clk),
      .o_group_clk  (group_clk),
      .o_gated      (gated)
  );

  // The gate wrapper's enable is what the latch passes on the next clock
  // high phase.
  assign gate_open[0] = u_power.g_channel_gate[0].u_gate.i_enable;
  assign gate_open[1] = u_power.g_channel_gate[1].u_gate.i_enable;

  // ANNOUNCED SNAPSHOTS
  // The activity flag for the snapshot of cycle e is on the port two cycles
  // before the snapshot, and the channel enable of cycle e decides.
  logic [1:0][CHANNELS-1:0] ch_en_r;
  logic [FLUSH_CYCLES:0][CHANNELS-1:0] announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_en_r <= '0;
      announced_r <= '0;
    end else begin
      ch_en_r <= {ch_en_r[0], i_ch_en};
      announced_r <= {announced_r[FLUSH_CYCLES-1:0], i_activity & ch_en_r[1]};
    end
  end

  // FRONT-END RULES
  // Only an announced snapshot can start a record or open a TOT pulse, and
  // its record leaves the front end within the flush.
  logic [CHANNELS-1:0] in_flight;
  logic [CHANNELS-1:0] tot_open_r;

  always_ff @(posedge i_clk) begin
    tot_open_r <= i_rst_n ? i_tot_open : '0;
  end

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      in_flight[ch] = 1'b0;
      for (int stage = 0; stage <= FLUSH_CYCLES; stage++) begin
        in_flight[ch] |= announced_r[stage][ch];
      end
    end
  end

  always_comb begin
    assume (i_rst_n == !start_r);
    if (!start_r) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (i_front_busy[ch]) assume (in_flight[ch]);
        if (i_tot_open[ch] && !tot_open_r[ch]) assume (in_flight[ch]);
      end
    end
  end

  // PROPERTIES
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_check

    a_open_for_announced_edge :
    assert property (@(posedge i_clk) start_r || !in_flight[ch] || gate_open[ch]);

    a_open_while_front_end_busy :
    assert property (@(posedge i_clk) start_r || gate_open[ch] || !(i_tot_open[ch] || i_front_busy[ch]));

    a_group_open_with_channel :
    assert property (@(posedge i_clk) start_r || !gate_open[ch] || u_power.u_group_gate.i_enable);
  end

endmodule
