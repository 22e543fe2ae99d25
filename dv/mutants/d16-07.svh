  // The faulty copy's walk_b resets to ones, so its stage A takes in the two
  // snapshots after reset while the encoder's configuration stages still
  // hold zeros. Both show a disabled channel with a quiet encoder output.
  // They restart the span and P0 filters and set cfg_seen_r in the faulty
  // copy alone, with a span of zero, and leave every other register at its
  // reset value. The first snapshot that both copies take in then loads the
  // same filters, whether or not its span or resolution differs from that.
  localparam logic [tw_pkg::CODE_W+3:0] SPAN_RESTART = {tw_pkg::CODE_W'(0), 4'b1000};
  localparam logic [tw_pkg::CODE_W+1:0] P0_RESTART = {tw_pkg::CODE_W'(0), 2'b10};

  logic walk_differs;
  logic snap_differs;
  logic prev_differs;
  logic seen_differs;
  logic filters_differ;
  logic stage_a_differs;
  logic edges_differ;
  logic gold_stage_b_reset;

  assign walk_differs = u_gold.u_assembler.walk_b != u_gate.u_assembler.walk_b;
  assign snap_differs = u_gold.u_assembler.snap_valid_a
      != u_gate.u_assembler.snap_valid_a;
  assign prev_differs = u_gold.u_assembler.prev_valid_a
      != u_gate.u_assembler.prev_valid_a;
  assign seen_differs = u_gold.u_assembler.cfg_seen_r
      != u_gate.u_assembler.cfg_seen_r;
  assign filters_differ = (u_gold.u_assembler.span_acc_r
      != u_gate.u_assembler.span_acc_r)
      || (u_gold.u_assembler.p0_acc_r != u_gate.u_assembler.p0_acc_r);
  assign stage_a_differs = (u_gold.u_assembler.stamp_a
      != u_gate.u_assembler.stamp_a)
      || (u_gold.u_assembler.in_window_r[0] != u_gate.u_assembler.in_window_r[0])
      || (u_gold.u_assembler.in_window_r[1] != u_gate.u_assembler.in_window_r[1]);
  assign edges_differ = u_gold.u_assembler.edge_b != u_gate.u_assembler.edge_b;

  // no snapshot through stage B of the original since reset
  assign gold_stage_b_reset = !u_gold.u_assembler.history_r
      && !u_gold.u_assembler.level_r
      && (u_gold.u_assembler.prev_count_r == '0)
      && (u_gold.u_assembler.prev_pos_r == '0)
      && (u_gold.u_assembler.span_cfg_r == '0)
      && (u_gold.u_assembler.res_cfg_r == tw_pkg::RES_FULL)
      && (u_gold.u_assembler.span_acc_r == '0)
      && (u_gold.u_assembler.p0_acc_r == '0)
      && !u_gold.u_assembler.p0_measured_r
      && (u_gold.u_assembler.edge_valid_b == '0)
      && !u_gold.u_assembler.err_b
      && !u_gold.u_assembler.tot_mode_b
      && !u_gold.u_assembler.pass_fall_b
      && (u_gold.u_assembler.edge_mode_b == tw_pkg::EMODE_LEAD)
      && !u_gold.u_assembler.bypass_b
      && (u_gold.u_assembler.tot_max_b == '0)
      && (u_gold.u_assembler.walk_b == '0)
      && !u_gold.u_assembler.cluster_b;

  always_comb begin
    if (!start_r) begin
      // original alone
      if (!u_gold.u_assembler.cfg_seen_r) begin
        assert (gold_stage_b_reset);
        if (!u_gold.u_assembler.snap_valid_a) begin
          assert ((u_gold.u_assembler.enc_a == '0) && (u_gold.u_assembler.cfg_a == '0));
        end
      end

      // extra snapshots of the faulty copy
      if (walk_differs) begin
        assert ((u_gold.u_assembler.walk_b == '0) && (u_gate.u_assembler.walk_b == '1));
        assert (!u_gold.u_assembler.cfg_seen_r && !u_gate.u_assembler.cfg_seen_r);
        assert (!u_gold.u_assembler.snap_valid_a);
        assert (!u_gold.u_assembler.prev_valid_a && !u_gate.u_assembler.prev_valid_a);
        assert ((u_gold.u_encoder.cfg_r3 == '0) && (u_gold.u_encoder.cfg_r4 == '0));
        if (!u_gate.u_assembler.snap_valid_a) begin
          assert (u_gold.u_encoder.cfg_r2 == '0);
        end
      end
      if (snap_differs) begin
        assert (u_gate.u_assembler.snap_valid_a && !u_gold.u_assembler.cfg_seen_r);
        assert (!u_gold.u_assembler.prev_valid_a);
      end
      if (prev_differs) begin
        assert (u_gate.u_assembler.prev_valid_a && !u_gold.u_assembler.cfg_seen_r);
      end

      // filters restarted by the faulty copy alone
      if (filters_differ) begin
        assert (seen_differs);
      end
      if (seen_differs) begin
        assert (!u_gold.u_assembler.cfg_seen_r);
        assert (u_gate.u_assembler.span_acc_r == SPAN_RESTART);
        assert (u_gate.u_assembler.p0_acc_r == P0_RESTART);
      end

      // data reloaded before either copy reads it
      if (stage_a_differs) begin
        assert (!u_gold.u_assembler.snap_valid_a);
      end
      if (edges_differ) begin
        assert (u_gold.u_assembler.edge_valid_b == '0);
      end
    end
  end
