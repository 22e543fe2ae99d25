  // The reset value of prev_win_r is read only by a trigger seen in the first
  // two cycles after reset, and that trigger reaches the queue before the
  // readout can have switched to events. The first frame end reloads it.
  localparam int EVENTS_CYCLE = tw_pkg::TRIG_PUSH_LATENCY - 1;
  localparam int LAST_CYCLE = tw_pkg::FRAME_CYCLES - 1;

  logic first_frame_r;  // no frame end since reset
  logic win_differs;
  logic stage1_differs;
  logic stage2_differs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_frame_r <= 1'b1;
    end else if (u_gold.u_timer.frame_last_r) begin
      first_frame_r <= 1'b0;
    end
  end

  assign win_differs = u_gold.u_trigger.prev_win_r != u_gate.u_trigger.prev_win_r;
  assign stage1_differs = (u_gold.u_trigger.s1_win_r != u_gate.u_trigger.s1_win_r)
      || (u_gold.u_trigger.s1_span_r != u_gate.u_trigger.s1_span_r);
  assign stage2_differs = (u_gold.u_trigger.s2_win_r != u_gate.u_trigger.s2_win_r)
      || (u_gold.u_trigger.s2_stop_r != u_gate.u_trigger.s2_stop_r);

  always_comb begin
    if (!start_r) begin
      assert (u_gold.u_timer.frame_last_r == (u_gold.u_timer.cycle_r == tw_pkg::CYCLE_W'(LAST_CYCLE)));
      assert (u_gold.u_trigger.at_events_cycle_r
          == (u_gold.u_trigger.count_cycle == tw_pkg::CYCLE_W'(EVENTS_CYCLE)));
      if (first_frame_r && (u_gold.u_trigger.count_cycle <= tw_pkg::CYCLE_W'(EVENTS_CYCLE))) begin
        assert (u_gold.u_trigger.mode_r == tw_pkg::READOUT_TRIGGERLESS);
      end
      if (win_differs) begin
        assert (first_frame_r);
      end
      if (stage1_differs && u_gold.u_trigger.s1_valid_r) begin
        assert (first_frame_r
            && (u_gold.u_trigger.count_cycle <= tw_pkg::CYCLE_W'(tw_pkg::TRIG_STAMP_LATENCY)));
      end
      if (stage2_differs && u_gold.u_trigger.s2_valid_r) begin
        assert (first_frame_r && (u_gold.u_trigger.count_cycle <= tw_pkg::CYCLE_W'(EVENTS_CYCLE)));
      end
    end
  end
