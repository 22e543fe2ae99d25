// One TDC channel: encoder, edge assembler, derandomizer FIFO and cluster matcher.
module tw_channel #(
    parameter int NUM_TAPS = tw_pkg::NUM_TAPS_MAX
) (
    input logic i_clk_front,  // the channel's own gated clock
    input logic i_clk_fifo,  // the group's gated clock
    input logic i_rst_n,
    input logic i_test_mode,  // forces the channel's gates open
    input logic [tw_pkg::STAMP_W-1:0] i_count,  // a cycle behind the coarse timer
    input logic [NUM_TAPS-1:0] i_snapshot,
    input tw_pkg::fe_cfg_t i_cfg,
    output logic o_head_valid,
    output tw_pkg::fe_rec_t o_head,
    output logic o_head_ready,
    input logic i_pop,
    output logic [tw_pkg::LOST_INC_W-1:0] o_drop_count,
    output logic o_tot_open,
    output logic [tw_pkg::STAMP_W-1:0] o_tot_stamp,
    output logic o_enc_err,
    output logic o_front_busy,
    output tw_pkg::lead_flags_t o_lead,
    output logic o_lead_cluster,
    // cluster decisions, on the group's clock
    input logic i_dec_valid,
    input tw_pkg::cluster_dec_t i_dec,
    output logic o_lost_valid,
    output logic [tw_pkg::SLOT_W-1:0] o_lost_slot,
    output logic o_cluster_busy
);

  import tw_pkg::*;

  enc_out_t enc;
  fe_cfg_t enc_cfg;
  logic [1:0] rec_valid;
  fe_rec_t [1:0] rec;
  logic fifo_empty;
  logic fifo_head_valid;
  fe_rec_t fifo_head;
  cluster_dec_t head_dec;
  logic rec_drop;
  logic drop_wait;
  logic [LOST_INC_W-1:0] fifo_drop;
  logic [ENC_LATENCY-1:0] enc_busy;

  // ENCODER
  tw_encoder #(
      .NUM_TAPS(NUM_TAPS)
  ) u_encoder (
      .i_clk      (i_clk_front),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_snapshot (i_snapshot),
      .i_cfg      (i_cfg),
      .o_enc      (enc),
      .o_cfg      (enc_cfg),
      .o_busy     (enc_busy)
  );

  // EDGE ASSEMBLY
  tw_edge_assembler u_assembler (
      .i_clk         (i_clk_front),
      .i_rst_n       (i_rst_n),
      .i_count       (i_count),
      .i_enc         (enc),
      .i_cfg         (enc_cfg),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_tot_open    (o_tot_open),
      .o_tot_stamp   (o_tot_stamp),
      .o_enc_err     (o_enc_err),
      .o_rec_drop    (rec_drop),
      .o_drop_wait   (drop_wait),
      .o_lead        (o_lead),
      .o_lead_cluster(o_lead_cluster)
  );

  // DERANDOMIZER
  // The FIFO runs on the group's clock, because the arbiter pops it while the
  // channel's own clock may be closed.
  tw_chan_fifo u_fifo (
      .i_clk       (i_clk_fifo),
      .i_rst_n     (i_rst_n),
      .i_test_mode (i_test_mode),
      .i_wr_valid  (rec_valid),
      .i_wr_rec    (rec),
      .o_head_valid(fifo_head_valid),
      .o_head      (fifo_head),
      .i_pop       (i_pop),
      .o_drop_count(fifo_drop),
      .o_empty     (fifo_empty)
  );

  // CLUSTER DECISIONS
  // With clustering off no record waits, and the head leaves as before.
  tw_cluster_match u_match (
      .i_clk       (i_clk_fifo),
      .i_rst_n     (i_rst_n),
      .i_test_mode (i_test_mode),
      .i_rec_valid (rec_valid),
      .i_rec_wait  ({rec[1].cluster, rec[0].cluster}),
      .i_fifo_drop (fifo_drop),
      .i_drop_wait (drop_wait),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .i_head_valid(fifo_head_valid),
      .i_head_wait (fifo_head.cluster),
      .i_pop       (i_pop),
      .o_head_ready(o_head_ready),
      .o_head_dec  (head_dec),
      .o_lost_valid(o_lost_valid),
      .o_lost_slot (o_lost_slot),
      .o_busy      (o_cluster_busy)
  );

  assign o_head_valid = fifo_head_valid;

  always_comb begin
    o_head = fifo_head;
    if (fifo_head.cluster) begin
      o_head.dec = head_dec;
    end
  end

  // LOST RECORDS
  assign o_drop_count = fifo_drop + LOST_INC_W'(rec_drop);

  // IN FLIGHT
  // The assembler's stages are followed by a shadow of the encoder output's
  // transition flag. It only feeds the power controller's in-flight check,
  // so synthesis removes it.
  logic [ASM_LATENCY-1:0] assembler_busy_r;

  always_ff @(posedge i_clk_front) begin
    if (!i_rst_n) begin
      assembler_busy_r <= '0;
    end else if (assembler_busy_r != {assembler_busy_r[ASM_LATENCY-2:0], enc_busy[ENC_LATENCY-1]}) begin
      assembler_busy_r <= {assembler_busy_r[ASM_LATENCY-2:0], enc_busy[ENC_LATENCY-1]};
    end
  end

  assign o_front_busy = (enc_busy != '0) || (assembler_busy_r != '0) || (rec_valid != '0)
      || rec_drop || o_enc_err;

  // ASSERTIONS
  a_pop_when_valid :
  assert property (@(posedge i_clk_fifo) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_fifo_drop_range :
  assert property (@(posedge i_clk_fifo) disable iff (!i_rst_n) fifo_drop <= 2'd2);
  a_empty_matches_head :
  assert property (@(posedge i_clk_fifo) disable iff (!i_rst_n) fifo_empty |-> !o_head_valid);
  a_ready_head_has_decision :
  assert property (@(posedge i_clk_fifo) disable iff (!i_rst_n)
    o_head_valid && o_head.cluster && o_head_ready |-> !$isunknown(
      o_head.dec
  ));

endmodule
