// Checks that the group arbiter forwards each granted head once and serves every channel in turn.
module tw_arbiter_checker #(
    parameter int CHANNELS      = 8,
    parameter int FIRST_CHANNEL = 0
) (
    input logic                            i_clk_gated,
    input logic                            i_rst_n,
    input logic             [CHANNELS-1:0] i_head_valid,
    input tw_pkg::fe_rec_t  [CHANNELS-1:0] i_head,
    input logic             [CHANNELS-1:0] i_head_ready,
    input logic             [CHANNELS-1:0] o_pop,
    input logic             [CHANNELS-1:0] o_age_drop,
    input logic                            o_rec_valid,
    input tw_pkg::arb_rec_t                o_rec,
    input logic                            i_rec_ready
);

  import tw_pkg::*;

  logic out_free;
  logic [CHANNELS-1:0] request;

  assign out_free = !o_rec_valid || i_rec_ready;
  assign request  = i_head_valid & i_head_ready & ~o_age_drop;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    // Free output cycles in which the channel requested and others won
    int passed_r;

    always_ff @(posedge i_clk_gated) begin
      if (!i_rst_n || !request[ch] || o_pop[ch]) begin
        passed_r <= 0;
      end else if (out_free) begin
        passed_r <= passed_r + 1;
      end
    end

    a_granted_head_forwarded :
    assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
        o_pop[ch] && !o_age_drop[ch] |=> o_rec_valid && o_rec.rec == $past(
        i_head[ch]
    ) && o_rec.channel == CHAN_W'(FIRST_CHANNEL + ch));

    a_age_drop_pops_head :
    assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
        o_age_drop[ch] |-> o_pop[ch] && i_head_valid[ch]);

    a_served_in_turn :
    assert property (@(posedge i_clk_gated) disable iff (!i_rst_n) passed_r < CHANNELS);
  end

  a_record_taken_once :
  assert property (@(posedge i_clk_gated) disable iff (!i_rst_n)
      o_rec_valid && i_rec_ready && o_pop == '0 |=> !o_rec_valid);

endmodule
