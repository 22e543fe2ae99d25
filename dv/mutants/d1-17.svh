  // The masks differ only while the original holds its reset value of zero
  // and the faulty copy all ones. Either way the pick is the lowest
  // requesting channel, and the first grant loads the same mask in both.
  always_comb begin
    if (!start_r) begin
      if (u_gold.priority_mask_r != u_gate.priority_mask_r) begin
        assert ((u_gold.priority_mask_r == '0) && (u_gate.priority_mask_r == '1));
      end
    end
  end
