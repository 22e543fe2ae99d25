// Simulation twin of the coinc proof: internal triggers against a model of the coincidence rules.
module tw_coinc_checker #(
    parameter int NUM_CHANNELS = 8
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input tw_pkg::lead_flags_t [NUM_CHANNELS-1:0] i_lead,
    input tw_pkg::coinc_cfg_t                     i_cfg,
    input logic                                   o_trigger,
    input logic                                   o_found,
    input logic                                   o_coinc
);

  import tw_pkg::*;

  localparam int SPAN = COINC_HISTORY - 1;

  // EDGE CYCLES
  // In cycle c, edges_r[ch][k] says whether channel ch has a leading edge in
  // cycle c - 12 - k. Channels the build lacks stay zero.
  logic [NUM_CHANNELS_MAX-1:0] open_r;
  logic [NUM_CHANNELS_MAX-1:0][SPAN-1:0] edges_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      edges_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        open_r[ch]  <= i_lead[ch].now;
        edges_r[ch] <= {edges_r[ch][SPAN-2:0], open_r[ch] | i_lead[ch].late};
      end
    end
  end

  // COINCIDENCE OF STAMP t
  function automatic logic partner(input logic [CHAN_W-1:0] channel);
    logic any;
    any = 1'b0;
    for (int age = 0; age < SPAN; age++) begin
      if (age <= int'(i_cfg.window)) any |= edges_r[channel][age];
    end
    return any;
  endfunction

  logic expect_found;
  logic expect_take;

  always_comb begin
    expect_found = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (i_cfg.pair[pair].enable && (i_cfg.pair[pair].channel_a != i_cfg.pair[pair].channel_b)) begin
        expect_found |= (edges_r[i_cfg.pair[pair].channel_a][0] && partner(i_cfg.pair[pair].channel_b))
            || (edges_r[i_cfg.pair[pair].channel_b][0] && partner(i_cfg.pair[pair].channel_a));
      end
    end
    expect_found &= (i_cfg.source == SOURCE_COINCIDENCE) || (i_cfg.source == SOURCE_EITHER);
  end

  // HOLD-OFF
  logic [HOLDOFF_W:0] since_r;
  logic [HOLDOFF_W-1:0] held_r;

  assign expect_take = expect_found && (since_r >= (HOLDOFF_W + 1)'(held_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '1;
      held_r  <= HOLDOFF_W'(HOLDOFF_MIN);
    end else if (expect_take) begin
      since_r <= (HOLDOFF_W + 1)'(1);
      held_r  <= i_cfg.holdoff;
    end else if (!since_r[HOLDOFF_W]) begin
      since_r <= since_r + 1'b1;
    end
  end

  // PROPERTIES
  // The trigger unit stamps the trigger with its entry cycle less two, so a
  // trigger two cycles after t carries the stamp t.
  a_trigger_for_coincidence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_take |-> ##2 o_trigger);

  a_no_trigger_without_coincidence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger |-> $past(expect_take, 2));

  a_coincidence_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found == $past(expect_found, 3));

  a_coinc_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coinc == ($past(expect_take, 3) || $past(expect_take, 4)));

endmodule
