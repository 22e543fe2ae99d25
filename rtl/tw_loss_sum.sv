// Pipelined total of the per-channel lost-hit increments.
module tw_loss_sum #(
    parameter int NUM_CHANNELS = 64,
    parameter int SUM_W = $clog2(NUM_CHANNELS * (2 ** tw_pkg::LOST_W - 1) + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic [NUM_CHANNELS-1:0][tw_pkg::LOST_W-1:0] i_lost_inc,
    output logic [       SUM_W-1:0]                     o_sum
);

  import tw_pkg::*;

  localparam int LOST_MAX = 2 ** LOST_W - 1;  // per channel and cycle, all sources together
  localparam int LEVELS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int LEAVES = 2 ** LEVELS;
  localparam int LEVELS_PER_STAGE = 2;  // adds of up to SUM_W bits chained in one cycle

  // ADDER TREE
  // Level l holds LEAVES >> l partial sums. A register follows every
  // LEVELS_PER_STAGE levels and the last level. The first bank's clock gate
  // enable is taken from its sum, so the increments must arrive straight
  // from a register.
  logic [LEAVES-1:0][SUM_W-1:0] leaf;

  always_comb begin
    leaf = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      leaf[c] = SUM_W'(i_lost_inc[c]);
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int WIDTH = LEAVES >> level;
    localparam bit REGISTERED = (level % LEVELS_PER_STAGE == 0) || (level == LEVELS);

    logic [2*WIDTH-1:0][SUM_W-1:0] operand;
    logic [  WIDTH-1:0][SUM_W-1:0] sum_nxt;
    logic [  WIDTH-1:0][SUM_W-1:0] level_out;

    if (level == 1) begin : g_first
      assign operand = leaf;
    end else begin : g_next
      assign operand = g_level[level-1].level_out;
    end

    always_comb begin
      for (int i = 0; i < WIDTH; i++) begin
        sum_nxt[i] = operand[2*i] + operand[2*i+1];
      end
    end

    if (REGISTERED) begin : g_stage
      logic [WIDTH-1:0][SUM_W-1:0] sum_r;
      logic load;

      // Losses are rare, so the bank loads only while it or its input is
      // nonzero, which lets synthesis gate its clock most of the time.
      assign load = (|sum_nxt) || (|sum_r);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) sum_r <= '0;
        else if (load) sum_r <= sum_nxt;
      end

      assign level_out = sum_r;
    end else begin : g_pass
      assign level_out = sum_nxt;
    end
  end

  assign o_sum = g_level[LEVELS].level_out[0];

  // ASSERTIONS
  if (NUM_CHANNELS * LOST_MAX >= 2 ** SUM_W) begin : g_sum_too_narrow
    $error("SUM_W cannot hold the largest total");
  end

  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sum));

endmodule
