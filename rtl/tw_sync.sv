// Two-stage synchronizer wrapper for asynchronous single-bit inputs.
module tw_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_async,
    output logic o_sync
);

  // The chain has no reset and samples in reset as well, because a reset
  // value would stand for a pin level that nobody knows. The user masks its
  // output for the cycles that still show samples taken in reset.
  logic [STAGES-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    chain_r <= {chain_r[STAGES-2:0], i_async};
  end

  assign o_sync = chain_r[STAGES-1];

endmodule
