// Coincidence trigger: per-channel edge histories, pair selection, window compare and hold-off.
module tw_coinc #(
    parameter int NUM_CHANNELS = 64
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_test_mode,
    input  tw_pkg::lead_flags_t [NUM_CHANNELS-1:0]          i_lead,
    input  tw_pkg::coinc_cfg_t                             i_cfg,
    output logic                                           o_trigger,  // internal trigger, stamp is this cycle minus 2
    output logic                                           o_found,    // one coincidence, for COINC_COUNT
    output logic                                           o_coinc
);

  import tw_pkg::*;

  localparam int SPAN = COINC_HISTORY - 1;  // complete cycles, the newest first

  typedef logic [COINC_HISTORY-1:0] history_t;

  // Selected flags of one pair
  typedef struct packed {
    logic a_recent;
    logic a_in_window;
    logic b_recent;
    logic b_in_window;
  } pair_sel_t;

  // CLOCK GATE
  logic unit_clk;
  logic busy;

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (busy),
      .o_clk      (unit_clk)
  );

  // HISTORIES
  // Bit 0 holds the cycle whose late-corrected edges are still to come.
  // Bit 1 is the newest complete cycle, bit 8 the oldest the window reaches.
  history_t [NUM_CHANNELS-1:0] history_r;
  history_t [NUM_CHANNELS-1:0] history_nxt;
  logic [NUM_CHANNELS-1:0] history_load;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_history
    assign history_nxt[channel] = {
      history_r[channel][COINC_HISTORY-2:1],
      history_r[channel][0] | i_lead[channel].late,
      i_lead[channel].now
    };
    assign history_load[channel] = (history_r[channel] != '0) || (i_lead[channel] != '0);

    always_ff @(posedge unit_clk) begin
      if (!i_rst_n) begin
        history_r[channel] <= '0;
      end else if (history_load[channel]) begin
        history_r[channel] <= history_nxt[channel];
      end
    end
  end

  // WINDOW
  // Each channel's recent edge and its edges within the window are found
  // before the selection, so each pair side selects two bits.
  logic [SPAN-1:0] window_mask;
  logic [NUM_CHANNELS_MAX-1:0] recent;
  logic [NUM_CHANNELS_MAX-1:0] in_window;

  always_comb begin
    for (int age = 0; age < SPAN; age++) begin
      window_mask[age] = (WINDOW_W'(age) <= i_cfg.window);
    end
    recent = '0;
    in_window = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      recent[channel] = history_r[channel][1];
      in_window[channel] = (history_r[channel][SPAN:1] & window_mask) != '0;
    end
  end

  // SELECTION
  pair_sel_t [NUM_PAIRS-1:0] sel_r;
  pair_sel_t [NUM_PAIRS-1:0] sel_nxt;
  logic [NUM_PAIRS-1:0] pair_valid;
  logic on_r;
  logic [HOLDOFF_W-1:0] holdoff_r;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_valid[pair] = i_cfg.pair[pair].enable
          && (i_cfg.pair[pair].channel_a != i_cfg.pair[pair].channel_b)
          && (32'(i_cfg.pair[pair].channel_a) < NUM_CHANNELS)
          && (32'(i_cfg.pair[pair].channel_b) < NUM_CHANNELS);
      sel_nxt[pair] = '0;
      if (pair_valid[pair]) begin
        sel_nxt[pair].a_recent = recent[i_cfg.pair[pair].channel_a];
        sel_nxt[pair].a_in_window = in_window[i_cfg.pair[pair].channel_a];
        sel_nxt[pair].b_recent = recent[i_cfg.pair[pair].channel_b];
        sel_nxt[pair].b_in_window = in_window[i_cfg.pair[pair].channel_b];
      end
    end
  end

  // The source and hold-off of the selection cycle travel with the selection,
  // so one cycle's configuration decides a coincidence.
  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      sel_r <= '0;
      on_r <= 1'b0;
      holdoff_r <= HOLDOFF_W'(HOLDOFF_MIN);
    end else begin
      sel_r <= sel_nxt;
      on_r <= (i_cfg.source == SOURCE_COINCIDENCE) || (i_cfg.source == SOURCE_EITHER);
      holdoff_r <= i_cfg.holdoff;
    end
  end

  // COMPARE AND HOLD-OFF
  logic [NUM_PAIRS-1:0] fire;
  logic found;
  logic take;
  logic found_r;
  logic found_r2;
  logic trigger_r;
  logic [HOLDOFF_W-1:0] wait_r;  // cycles left in the hold-off
  logic [HOLDOFF_W-1:0] wait_nxt;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fire[pair] = (sel_r[pair].a_recent && sel_r[pair].b_in_window)
          || (sel_r[pair].b_recent && sel_r[pair].a_in_window);
    end
  end

  assign found = on_r && (fire != '0);
  assign take = found && (wait_r == '0);

  always_comb begin
    wait_nxt = wait_r;
    if (take) begin
      wait_nxt = holdoff_r - 1'b1;
    end else if (wait_r != '0) begin
      wait_nxt = wait_r - 1'b1;
    end
  end

  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      found_r   <= 1'b0;
      found_r2  <= 1'b0;
      trigger_r <= 1'b0;
      wait_r    <= '0;
    end else begin
      found_r   <= found;
      found_r2  <= found_r;
      trigger_r <= take;
      wait_r    <= wait_nxt;
    end
  end

  assign o_trigger = trigger_r;
  assign o_found   = found_r2;

  // OUTPUT PULSE
  logic pulse_r;
  logic coinc_r;

  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      pulse_r <= 1'b0;
      coinc_r <= 1'b0;
    end else begin
      pulse_r <= trigger_r;
      coinc_r <= trigger_r || pulse_r;
    end
  end

  assign o_coinc = coinc_r && i_rst_n;

  // GATE ENABLE
  assign busy = (i_lead != '0) || (history_r != '0) || (sel_r != '0) || found_r || found_r2
      || trigger_r || (wait_r != '0) || pulse_r || coinc_r;

  // ASSERTIONS
  // With the enable low every gated register would load its own value, so
  // a closed gate changes nothing.
  a_closed_gate_loses_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy |-> (history_nxt == history_r) && (sel_nxt == sel_r) && !found && !take
      && (wait_nxt == wait_r) && !found_r && !trigger_r && !pulse_r && !coinc_r);

  a_trigger_from_coincidence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_r |-> found_r);

  a_found_only_when_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found |-> on_r);

  a_holdoff_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holdoff_r >= HOLDOFF_W'(HOLDOFF_MIN));

  a_pulse_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_r |=> o_coinc ##1 o_coinc);

  a_pulse_only_after_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_coinc) |-> $past(trigger_r) && !$past(pulse_r));

  // Cycles since the last internal trigger, for the hold-off check
  logic [HOLDOFF_W:0] since_r;
  logic [HOLDOFF_W-1:0] since_holdoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '1;
      since_holdoff_r <= '0;
    end else if (take) begin
      since_r <= (HOLDOFF_W + 1)'(1);
      since_holdoff_r <= holdoff_r;
    end else if (!since_r[HOLDOFF_W]) begin
      since_r <= since_r + 1'b1;
    end
  end

  a_holdoff_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> since_r >= (HOLDOFF_W + 1)'(since_holdoff_r));

  a_holdoff_counts_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      found_r && !trigger_r |-> $past(wait_r) != '0);

endmodule
