// Time-walk unit testbench at the 64-, 8- and 2-channel sizes, one RAM shape each, and the bank state.
module tb_walk;

  localparam int NUM_SIZES = 3;
  localparam int SIZE_CHANNELS[NUM_SIZES] = '{64, 8, 2};

  logic clk = 1'b0;
  always #870 clk = !clk;

  logic [NUM_SIZES-1:0] done;
  int errors[NUM_SIZES];
  logic busy_done;
  int busy_errors;

  for (genvar size = 0; size < NUM_SIZES; size++) begin : g_size
    tw_walk_bench #(
        .NUM_CHANNELS(SIZE_CHANNELS[size])
    ) u_bench (
        .clk   (clk),
        .done  (done[size]),
        .errors(errors[size])
    );
  end

  tw_walk_busy_bench u_busy_bench (
      .clk   (clk),
      .done  (busy_done),
      .errors(busy_errors)
  );

  initial begin
    int total;
    wait (done === '1 && busy_done === 1'b1);
    total = busy_errors;
    for (int size = 0; size < NUM_SIZES; size++) total += errors[size];
    $display("RESULT walk errors %0d", total);
    if (total == 0) $display("TB PASS");
    else $display("TB FAIL");
    $finish;
  end

endmodule
