// Clock gates of one channel group, with the front-end configuration delay.
module tw_power_ctrl #(
    parameter int CHANNELS = tw_pkg::GROUP_CHANNELS
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_mode,
    // active configuration
    // verilator lint_off UNUSEDSIGNAL
    // The enable field is replaced by each channel's own bit.
    input  tw_pkg::fe_cfg_t                      i_fe_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [      CHANNELS-1:0] i_ch_en,
    input  logic                                 i_idle_gate,
    input  logic            [tw_pkg::IDLE_W-1:0] i_idle_cycles,
    // front end
    input  logic            [      CHANNELS-1:0] i_activity,
    output tw_pkg::fe_cfg_t [      CHANNELS-1:0] o_fe_cfg,
    input  logic            [      CHANNELS-1:0] i_tot_open,
    // a stage holds a transition or a record
    input  logic            [      CHANNELS-1:0] i_front_busy,
    input  logic                                 i_group_busy,
    // clocks and status
    output logic            [      CHANNELS-1:0] o_channel_clk,
    output logic                                 o_group_clk,
    output logic            [      CHANNELS-1:0] o_gated
);

  import tw_pkg::*;

  // The snapshot on the port shows edges of the cycle CFG_DELAY back, so the
  // configuration is delayed to match and travels with it from here on.
  localparam int CFG_DELAY = SNAP_TO_CYCLE;
  // Cycles after capturing a snapshot until it and the quiet snapshot after it
  // have left the assembler's record register.
  localparam int FLUSH_CYCLES = ENC_LATENCY + ASM_LATENCY;

  if (CFG_DELAY < 2) begin : g_bad_delay
    $error("tw_power_ctrl: the configuration delay must have two stages to foresee a change");
  end
  if (FLUSH_CYCLES >= 2 ** IDLE_W) begin : g_bad_flush
    $error("tw_power_ctrl: the idle counter cannot reach the front-end flush");
  end

  // FRONT-END CONFIGURATION
  // Shared fields are delayed once for the group and the enables per channel.
  typedef struct packed {
    fe_cfg_t shared;
    logic [CHANNELS-1:0] enable;
  } cfg_stage_t;

  cfg_stage_t cfg_in;
  cfg_stage_t [CFG_DELAY-1:0] cfg_stage;
  fe_cfg_t [CFG_DELAY-1:0] shared_r;
  logic [CFG_DELAY-1:0][CHANNELS-1:0] enable_r;

  always_comb begin
    cfg_in.shared = i_fe_cfg;
    cfg_in.shared.enable = 1'b0;
    cfg_in.enable = i_ch_en;
  end

  tw_cfg_delay #(
      .T    (cfg_stage_t),
      .DEPTH(CFG_DELAY)
  ) u_cfg_delay (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_data     (cfg_in),
      .o_stages   (cfg_stage),
      // verilator lint_off PINCONNECTEMPTY
      // No copy here loads with the first stage.
      .o_clk      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  for (genvar stage = 0; stage < CFG_DELAY; stage++) begin : g_cfg_stage
    assign shared_r[stage] = cfg_stage[stage].shared;
    assign enable_r[stage] = cfg_stage[stage].enable;
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_fe_cfg
    always_comb begin
      o_fe_cfg[channel] = shared_r[CFG_DELAY-1];
      o_fe_cfg[channel].enable = enable_r[CFG_DELAY-1][channel];
    end
  end

  // WAKE-UP
  // The stage before the last holds the configuration of the next snapshot,
  // which is also the one the activity flag announces. Any change of a
  // channel's configuration wakes it like activity, so that the change passes
  // its whole front end with the clock running.
  logic shared_change;
  logic [CHANNELS-1:0] enable_next;
  logic [CHANNELS-1:0] enable_now;
  logic [CHANNELS-1:0] wake_nxt;
  logic [CHANNELS-1:0] wake_r;
  logic state_clk;  // wake-up, idle counters and status

  // The walk selection and the cluster enable only travel with the records,
  // so a change of either wakes no channel.
  always_comb begin
    fe_cfg_t next_cfg;
    fe_cfg_t now_cfg;
    next_cfg = shared_r[CFG_DELAY-2];
    now_cfg = shared_r[CFG_DELAY-1];
    {next_cfg.walk, next_cfg.cluster} = '0;
    {now_cfg.walk, now_cfg.cluster} = '0;
    shared_change = next_cfg != now_cfg;
  end
  assign enable_next = enable_r[CFG_DELAY-2];
  assign enable_now = enable_r[CFG_DELAY-1];
  assign wake_nxt = (i_activity & enable_next) | (enable_next ^ enable_now)
      | {CHANNELS{shared_change}};

  always_ff @(posedge state_clk) begin
    if (!i_rst_n) begin
      wake_r <= '0;
    end else begin
      wake_r <= wake_nxt;
    end
  end

  // IDLE COUNTERS
  // A counter holds the quiet cycles since the channel's last wake-up and
  // stops once the channel is closed. A closed channel stays closed until the
  // next wake-up, whatever PWR_CTRL does meanwhile, unless gating is switched
  // off for an enabled channel.
  logic [CHANNELS-1:0][IDLE_W-1:0] idle_r;
  logic [CHANNELS-1:0] closed_r;
  logic [CHANNELS-1:0] gated_r;
  logic [CHANNELS-1:0] close_nxt;
  logic [CHANNELS-1:0] channel_open;
  logic [IDLE_W-1:0] idle_limit;

  assign idle_limit = (i_idle_cycles > IDLE_W'(FLUSH_CYCLES)) ? i_idle_cycles : IDLE_W'(FLUSH_CYCLES);

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_idle
    logic may_close;
    logic limit_reached;

    // Disabled channels close as soon as their front end has drained.
    assign may_close = enable_now[channel] ? i_idle_gate : 1'b1;
    assign limit_reached = enable_now[channel] ? (idle_r[channel] >= idle_limit)
                                               : (idle_r[channel] >= IDLE_W'(FLUSH_CYCLES));
    assign close_nxt[channel] = may_close && !wake_r[channel] && !i_tot_open[channel]
        && (closed_r[channel] || limit_reached);

    always_ff @(posedge state_clk) begin
      if (!i_rst_n) begin
        idle_r[channel]   <= '0;
        closed_r[channel] <= 1'b0;
      end else begin
        if (wake_r[channel]) begin
          idle_r[channel] <= '0;
        end else if (!closed_r[channel] && (idle_r[channel] != '1)) begin
          idle_r[channel] <= idle_r[channel] + 1'b1;
        end
        closed_r[channel] <= close_nxt[channel];
      end
    end
  end

  assign channel_open = wake_r | ~closed_r;

  // STATE CLOCK
  // The wake-up flags, idle counters, closed flags and gated status all
  // hold while every channel is closed and quiet, so they share a gate that
  // opens only when one of them would change.
  logic [CHANNELS-1:0] counting;
  logic [CHANNELS-1:0] gated_nxt;
  logic state_moving;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_counting
    assign counting[channel] = wake_r[channel] || (!closed_r[channel] && (idle_r[channel] != '1));
  end

  assign gated_nxt = ~channel_open & {CHANNELS{!i_test_mode}};
  assign state_moving = (wake_nxt != wake_r) || (close_nxt != closed_r) || (gated_nxt != gated_r)
      || (counting != '0);

  tw_clock_gate u_state_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (state_moving),
      .o_clk      (state_clk)
  );

  // CLOCK GATES
  logic group_open;

  assign group_open = (channel_open != '0) || i_group_busy;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_gate
    tw_clock_gate u_gate (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_enable   (channel_open[channel]),
        .o_clk      (o_channel_clk[channel])
    );
  end

  tw_clock_gate u_group_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (group_open),
      .o_clk      (o_group_clk)
  );

  // GATED STATUS
  always_ff @(posedge state_clk) begin
    if (!i_rst_n) begin
      gated_r <= '0;
    end else begin
      gated_r <= gated_nxt;
    end
  end

  assign o_gated = gated_r;

  // ASSERTIONS
  // Each property is written twice: as concurrent SVA for simulation and as a
  // single expression over history registers for the proofs.
  logic [CHANNELS-1:0] announced_r;  // activity seen for the snapshot now on the port
  logic [CHANNELS-1:0][FLUSH_CYCLES:0] recent_wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r   <= '0;
      recent_wake_r <= '0;
    end else begin
      announced_r <= i_activity & enable_r[CFG_DELAY-2];
      for (int channel = 0; channel < CHANNELS; channel++) begin
        recent_wake_r[channel] <= {recent_wake_r[channel][FLUSH_CYCLES-1:0], wake_r[channel]};
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_assert
    a_open_for_announced_snapshot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_activity[channel] && enable_next[channel] |=> channel_open[channel]);

    a_open_for_announced_snapshot_formal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !announced_r[channel] || channel_open[channel]);

    a_open_until_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wake_r[channel] |=> channel_open[channel] [* FLUSH_CYCLES]);

    a_open_until_drained_formal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (recent_wake_r[channel] == '0) || channel_open[channel]);

    a_closed_with_nothing_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        channel_open[channel] || !(i_tot_open[channel] || i_front_busy[channel]));

    a_group_open_with_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !channel_open[channel] || group_open);

    a_gated_shows_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_gated[channel] == $past(
        !channel_open[channel] && !i_test_mode
    ));
  end

endmodule
