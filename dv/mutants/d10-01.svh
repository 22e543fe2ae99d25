  // The reset value of in_oldest_r reaches oldest_r a cycle later and the two
  // span flags a cycle after that, and nothing reads the flags then.
  always_comb begin
    if (u_gold.u_buffer.in_oldest_r != u_gate.u_buffer.in_oldest_r) begin
      assert (since_reset_r == 8'd0);
    end
    if (u_gold.u_buffer.oldest_r != u_gate.u_buffer.oldest_r) begin
      assert (since_reset_r == 8'd1);
    end
    if ((u_gold.u_buffer.passed_r != u_gate.u_buffer.passed_r)
        || (u_gold.u_buffer.slot_passed_r != u_gate.u_buffer.slot_passed_r)) begin
      assert (since_reset_r == 8'd2);
    end
  end
