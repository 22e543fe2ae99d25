// Configuration delay line on a clock gate of its own.
module tw_cfg_delay #(
    parameter type T = logic,
    parameter int DEPTH = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_test_mode,
    input  T                 i_data,
    output T     [DEPTH-1:0] o_stages,     // o_stages[0] is one cycle behind i_data
    output logic             o_clk         // also for copies that load with o_stages[0]
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("tw_cfg_delay: DEPTH must be at least 1");
  end

  T [DEPTH-1:0] stage_r;
  logic moving;

  // GATE
  // The stages shift together while any of them differs from its input. An
  // enable per stage that loads only a different value is dropped by
  // synthesis as equal to loading always, which would clock the line in
  // every cycle.
  always_comb begin
    moving = stage_r[0] != i_data;
    for (int stage = 1; stage < DEPTH; stage++) begin
      if (stage_r[stage] != stage_r[stage-1]) moving = 1'b1;
    end
  end

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (moving),
      .o_clk      (o_clk)
  );

  // SHIFT
  always_ff @(posedge o_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r[0] <= i_data;
      for (int stage = 1; stage < DEPTH; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  assign o_stages = stage_r;

  // ASSERTIONS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_held_when_still :
  assert property (!moving |=> $stable(stage_r));

  a_delayed :
  assert property (i_rst_n [* DEPTH] |=> o_stages[DEPTH-1] == $past(i_data, DEPTH));

endmodule
