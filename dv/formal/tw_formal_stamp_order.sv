// Proof wrapper of one channel's edge assembler with the stamp order of its FIFO writes.
module tw_formal_stamp_order (
    input logic             i_clk,
    input logic             i_rst_n,
    input tw_pkg::enc_out_t i_enc,
    input tw_pkg::fe_cfg_t  i_cfg
);

  import tw_pkg::*;

  localparam int NUM_TAPS = 16;

  typedef logic [STAMP_W-1:0] stamp_t;

  // RESET AND COUNT
  // The count runs one a cycle from any start, so the stamps wrap within
  // the proof. Reset is free after the first cycle.
  logic   start_r = 1'b1;
  stamp_t count_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
    count_r <= count_r + 1'b1;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // ENCODER OUTPUT
  // The encoder's output and configuration are free in every cycle, within
  // the rules that the encoder asserts on its output.
  always_comb begin
    assume (!i_enc.found[1] || (i_enc.found[0] && i_enc.pos[1] > i_enc.pos[0]));
    assume (!i_enc.more || i_enc.found[1]);
    assume (!i_enc.found[0] || i_enc.pos[0] < CODE_W'(NUM_TAPS));
    assume (!i_enc.found[1] || i_enc.pos[1] < CODE_W'(NUM_TAPS));
    assume (i_cfg.enable || i_enc == '0);
  end

  // DESIGN
  // The channel writes the assembler's records into its FIFO as they are.
  logic [1:0] wr_valid;
  fe_rec_t [1:0] wr_rec;

  tw_edge_assembler #(
      .NUM_TAPS(NUM_TAPS)
  ) u_assembler (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_count       (count_r),
      .i_enc         (i_enc),
      .i_cfg         (i_cfg),
      .o_rec_valid   (wr_valid),
      .o_rec         (wr_rec),
      .o_tot_open    (),
      .o_tot_stamp   (),
      .o_enc_err     (),
      .o_rec_drop    (),
      .o_drop_wait   (),
      .o_lead        (),
      .o_lead_cluster()
  );

  // LAST WRITE
  // Stamps are ordered modulo 2^16, which is exact while they lie within
  // 2^15 of each other. The last write is therefore compared only while its
  // stamp is less than AGE_LIMIT behind the count, which covers every record
  // that can wait in the FIFO beside a newer one.
  stamp_t first_stamp;
  stamp_t final_stamp;
  stamp_t last_stamp_r;
  logic   last_valid_r;
  logic   last_recent;

  assign first_stamp = wr_valid[0] ? wr_rec[0].stamp : wr_rec[1].stamp;
  assign final_stamp = wr_valid[1] ? wr_rec[1].stamp : wr_rec[0].stamp;
  assign last_recent = last_valid_r && (stamp_t'(count_r - last_stamp_r) < stamp_t'(AGE_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (wr_valid != '0) begin
      last_valid_r <= 1'b1;
      last_stamp_r <= final_stamp;
    end else begin
      last_valid_r <= last_recent;
    end
  end

  // PROPERTIES
  // Two records of one cycle leave the older on port 0, and a write is not
  // older than the write before it. Equal stamps are allowed, because a
  // late-corrected edge takes the cycle of the edge written before it.
  always_comb begin
    if (!start_r && i_rst_n) begin
      a_ports_in_order :
      assert (wr_valid != 2'b11 || stamp_older(wr_rec[0].stamp, wr_rec[1].stamp));
      a_writes_in_order :
      assert (wr_valid == '0 || !last_recent || stamp_older(last_stamp_r, first_stamp));
    end
  end

  // INVARIANTS
  // These tie the stamps still to come and the open pulse's age registers
  // to the count, and the last write to those stamps, for the induction.
  localparam int AGE_W = TOT_CYC_W + 1;

  stamp_t next_stamp;  // the oldest stamp that a snapshot taken in now can give
  logic [AGE_W-1:0] pulse_age;
  stamp_t lead_stamp;
  stamp_t stage_c_offset;

  assign next_stamp = count_r - stamp_t'(u_assembler.STAMP_OFFSET) - 1'b1;
  assign pulse_age = u_assembler.age;
  assign lead_stamp = u_assembler.lead_r.stamp;
  assign stage_c_offset = u_assembler.STAGE_C_OFFSET;

  always_comb begin
    if (!start_r && i_rst_n) begin
      if (u_assembler.snap_valid_a) begin
        assert (u_assembler.stamp_a == next_stamp);
      end else begin
        assert (u_assembler.tot_max_b == u_assembler.cfg_a.tot_max);
      end
      for (int k = 0; k < 2; k++) begin
        if (u_assembler.edge_valid_b[k]) begin
          assert (u_assembler.edge_b[k].stamp == next_stamp - 1'b1
              || u_assembler.edge_b[k].stamp == next_stamp - 2'd2);
        end
      end
      if (u_assembler.open_r) begin
        assert (u_assembler.age_base_r == AGE_W'(lead_stamp + stage_c_offset));
        assert (stamp_t'(count_r - lead_stamp - stage_c_offset) == stamp_t'(pulse_age));
        assert (pulse_age <= AGE_W'(TOT_MAX_LIMIT + 1));
        assert (u_assembler.age_over_r == (pulse_age - 1'b1 >= AGE_W'(u_assembler.tot_max_b)));
        assert (u_assembler.late_over_r == (pulse_age - 1'b1 > AGE_W'(u_assembler.tot_max_b)));
      end
      if (last_recent) begin
        assert (stamp_older(last_stamp_r, next_stamp));
        if (u_assembler.snap_valid_a)
          assert (stamp_older(last_stamp_r, u_assembler.stamp_a - 1'b1));
        for (int k = 0; k < 2; k++) begin
          if (u_assembler.edge_valid_b[k])
            assert (stamp_older(last_stamp_r, u_assembler.edge_b[k].stamp));
        end
        if (u_assembler.open_r) assert (stamp_older(last_stamp_r, u_assembler.lead_r.stamp));
      end
    end
  end

endmodule
