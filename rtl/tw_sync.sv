// Two-stage synchronizer wrapper for asynchronous single-bit inputs.
module tw_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_async,
    output logic o_sync
);

  logic [STAGES-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else begin
      chain_r <= {chain_r[STAGES-2:0], i_async};
    end
  end

  assign o_sync = chain_r[STAGES-1];

endmodule
