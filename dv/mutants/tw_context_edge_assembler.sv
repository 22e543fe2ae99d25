// Edge assembler behind the channel's encoder on a gated clock, as a channel connects them.
module tw_context_edge_assembler #(
    parameter int NUM_TAPS = tw_pkg::NUM_TAPS_MAX
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_test_mode,
    input  logic                                      i_front_enable,
    input  logic                [tw_pkg::STAMP_W-1:0] i_count,
    input  logic                [       NUM_TAPS-1:0] i_snapshot,
    input  tw_pkg::fe_cfg_t                           i_cfg,
    output logic                [                1:0] o_rec_valid,
    output tw_pkg::fe_rec_t     [                1:0] o_rec,
    output logic                                      o_tot_open,
    output logic                [tw_pkg::STAMP_W-1:0] o_tot_stamp,
    output logic                                      o_enc_err,
    output logic                                      o_rec_drop,
    output logic                                      o_drop_wait,
    output tw_pkg::lead_flags_t                       o_lead,
    output logic                                      o_lead_cluster
);

  logic front_clk;
  tw_pkg::enc_out_t enc;
  tw_pkg::fe_cfg_t enc_cfg;

  // CLOCK GATE
  tw_clock_gate u_front_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (i_front_enable),
      .o_clk      (front_clk)
  );

  // ENCODER
  tw_encoder #(
      .NUM_TAPS(NUM_TAPS)
  ) u_encoder (
      .i_clk      (front_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_snapshot (i_snapshot),
      .i_cfg      (i_cfg),
      .o_enc      (enc),
      .o_cfg      (enc_cfg),
      .o_busy     ()
  );

  // EDGE ASSEMBLY
  tw_edge_assembler u_assembler (
      .i_clk         (front_clk),
      .i_rst_n       (i_rst_n),
      .i_count       (i_count),
      .i_enc         (enc),
      .i_cfg         (enc_cfg),
      .o_rec_valid   (o_rec_valid),
      .o_rec         (o_rec),
      .o_tot_open    (o_tot_open),
      .o_tot_stamp   (o_tot_stamp),
      .o_enc_err     (o_enc_err),
      .o_rec_drop    (o_rec_drop),
      .o_drop_wait   (o_drop_wait),
      .o_lead        (o_lead),
      .o_lead_cluster(o_lead_cluster)
  );

endmodule
