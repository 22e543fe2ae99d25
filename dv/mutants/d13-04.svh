  // The reset value of sel_r lasts one cycle after reset, while on_r still
  // holds its own reset value, so no pair can fire. The faulty copy's gate
  // then stays open one cycle longer and loads on_r and holdoff_r early,
  // but both copies' sel_r stay zero until flags arrive, and then both load
  // the same configuration.
  logic select_differs;
  logic config_differs;

  assign select_differs = u_gold.sel_r != u_gate.sel_r;
  assign config_differs = (u_gold.on_r != u_gate.on_r) || (u_gold.holdoff_r != u_gate.holdoff_r);

  always_comb begin
    if (!start_r) begin
      if (select_differs) begin
        assert (!u_gold.on_r && !u_gate.on_r && !config_differs);
        assert (u_gold.sel_r == '0);
      end
      if (config_differs) begin
        assert ((u_gold.sel_r == '0) && (u_gate.sel_r == '0));
      end
    end
  end
