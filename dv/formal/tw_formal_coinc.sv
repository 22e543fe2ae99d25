// Proof wrapper of the coincidence trigger at two channels and two free pairs.
module tw_formal_coinc (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input tw_pkg::lead_flags_t [1:0]           i_lead,
    input tw_pkg::source_e                     i_source,
    input logic                [2:0]           i_window,
    input logic                [11:0]          i_holdoff,
    input tw_pkg::coinc_pair_t [1:0]           i_pair
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;
  localparam int PAIRS = 2;  // the other pairs stay disabled
  localparam int SPAN = COINC_HISTORY - 1;

  // RESET
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // The registers keep the source's reserved value and the hold-off below
  // four out, so the unit never sees them.
  always_comb begin
    assume (i_rst_n == !start_r);
    assume (i_source != source_e'(2'd3));
    assume (i_holdoff >= 12'(HOLDOFF_MIN));
  end

  // DESIGN
  coinc_cfg_t cfg;
  logic trigger;
  logic found;
  logic coinc;

  always_comb begin
    cfg = '0;
    cfg.source = i_source;
    cfg.window = i_window;
    cfg.holdoff = i_holdoff;
    cfg.pair[PAIRS-1:0] = i_pair;
  end

  tw_coinc #(
      .NUM_CHANNELS(CHANNELS)
  ) u_coinc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(1'b0),
      .i_lead     (i_lead),
      .i_cfg      (cfg),
      .o_trigger  (trigger),
      .o_found    (found),
      .o_coinc    (coinc)
  );

  // EDGE CYCLES
  // A flag of the snapshot's own cycle arrives in cycle e + 10, a late
  // flag in e + 11. In cycle c, edges_r[ch][k] says whether channel ch has
  // an edge in cycle c - 12 - k.
  logic [CHANNELS-1:0] open_r;  // cycle c - 11, its late flags still to come
  logic [CHANNELS-1:0][SPAN-1:0] edges_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      edges_r <= '0;
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        open_r[ch]  <= i_lead[ch].now;
        edges_r[ch] <= {edges_r[ch][SPAN-2:0], open_r[ch] | i_lead[ch].late};
      end
    end
  end

  // COINCIDENCE OF STAMP t
  // In cycle t the later edge's cycle is e = t - 12, at edges_r[ch][0].
  function automatic logic has_edge(input logic [5:0] channel, input int age);
    return (channel < 6'(CHANNELS)) && edges_r[channel[0]][age];
  endfunction

  function automatic logic partner(input logic [5:0] channel);
    logic any;
    any = 1'b0;
    for (int age = 0; age < SPAN; age++) begin
      if (age <= int'(i_window)) any |= has_edge(channel, age);
    end
    return any;
  endfunction

  logic expect_found;
  logic expect_take;

  always_comb begin
    expect_found = 1'b0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (i_pair[pair].enable && (i_pair[pair].channel_a != i_pair[pair].channel_b)) begin
        expect_found |= (has_edge(i_pair[pair].channel_a, 0) && partner(i_pair[pair].channel_b))
            || (has_edge(i_pair[pair].channel_b, 0) && partner(i_pair[pair].channel_a));
      end
    end
    expect_found &= (i_source == SOURCE_COINCIDENCE) || (i_source == SOURCE_EITHER);
  end

  // HOLD-OFF
  // since_r counts the cycles since the last expected trigger, held_r is the
  // hold-off in force at it.
  logic [12:0] since_r;
  logic [11:0] held_r;

  assign expect_take = expect_found && (since_r >= 13'(held_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '1;
      held_r  <= 12'(HOLDOFF_MIN);
    end else if (expect_take) begin
      since_r <= 13'd1;
      held_r  <= i_holdoff;
    end else if (!since_r[12]) begin
      since_r <= since_r + 1'b1;
    end
  end

  // The trigger enters the trigger unit two cycles after t, where the unit
  // stamps it with the cycle less two, so its stamp is t.
  logic [1:0] take_d;  // take_d[1] is two cycles late
  logic [3:0] coinc_d;
  logic [2:0] found_d;
  logic [12:0] since_d;
  logic [11:0] held_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_d  <= '0;
      coinc_d <= '0;
      found_d <= '0;
      since_d <= '1;
      held_d  <= 12'(HOLDOFF_MIN);
    end else begin
      take_d  <= {take_d[0], expect_take};
      coinc_d <= {coinc_d[2:0], expect_take};
      found_d <= {found_d[1:0], expect_found};
      since_d <= since_r;
      held_d  <= held_r;
    end
  end

  // PROPERTIES
  always_comb begin
    if (!start_r) begin
      // a coincidence outside the hold-off makes a trigger stamped t, and
      // nothing else does
      assert (trigger == take_d[1]);
      assert (found == found_d[2]);
      assert (coinc == (coinc_d[2] || coinc_d[3]));
    end
  end

  // A closed gate would hold every register, which must then be what the
  // open gate loads, so gating changes nothing.
  always_comb begin
    if (!start_r && !u_coinc.busy) begin
      assert (u_coinc.history_nxt == u_coinc.history_r);
      assert (u_coinc.sel_nxt == u_coinc.sel_r);
      assert (u_coinc.wait_nxt == u_coinc.wait_r);
      assert (!u_coinc.found && !u_coinc.found_r && !u_coinc.found_r2);
      assert (!u_coinc.trigger_r && !u_coinc.pulse_r && !u_coinc.coinc_r);
    end
  end

  // INVARIANTS
  // These tie the unit's registers to the model for the induction.
  always_comb begin
    if (!start_r) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        assert (u_coinc.history_r[ch] == {edges_r[ch], open_r[ch]});
      end
      assert (u_coinc.wait_r == ((since_d >= 13'(held_d)) ? 12'd0 : held_d - since_d[11:0]));
      assert (u_coinc.holdoff_r >= 12'(HOLDOFF_MIN));
      assert (held_r >= 12'(HOLDOFF_MIN));
      assert (u_coinc.trigger_r == take_d[1]);
      assert (u_coinc.found_r == found_d[1]);
    end
  end

endmodule
