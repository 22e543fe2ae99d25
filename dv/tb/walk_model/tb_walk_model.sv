// Time-walk part of the reference model against cases worked by hand from the correction's definition.
module tb_walk_model;

  import tw_model_pkg::*;
  import tw_top_pkg::*;

  localparam int NUM_CHANNELS = 8;

  tw_walk_model walk;
  int errors;
  int checks;

  task automatic expect_value(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      $error("%s: %0d, expected %0d", what, got, expected);
    end
  endtask

  // HOST WRITES
  // Every write goes through the register path, as the testbench's copy of
  // host writes does
  task automatic write(logic [11:0] addr, logic [31:0] data, longint cycle);
    walk.write_accepted(addr, data, 4'hF, cycle);
  endtask

  task automatic write_segment(int bank, int channel, int segment, int offset, int slope,
                               longint cycle);
    write(WALK_ADDR, walk_addr_value(bank, channel, segment), cycle);
    write(WALK_DATA, walk_data_value(offset, slope), cycle);
  endtask

  // Correction of one width on channel 3 of bank 1 at cycle 1000
  task automatic expect_c(string what, longint width, int expected);
    expect_value($sformatf("%s (w %0d)", what, width), walk.correction(0, 1, 3, width, 1000),
                 expected);
  endtask

  // ARITHMETIC
  task automatic test_function();
    // base 5000, shift 12: segments of 4096 LSB from w = 5000
    write(WALK_CTRL1, walk_ctrl_value(5000, 12), 10);
    write_segment(1, 3, 0, 300, -77, 10);
    write_segment(1, 3, 3, 1000, 400, 10);
    write_segment(1, 3, 4, 1000, -400, 10);
    write_segment(1, 3, 31, 500, 100, 10);

    // Below base: d = 0, segment 0, r = 0, c = o
    expect_c("below base", 4000, 300);
    expect_c("at base", 5000, 300);
    expect_c("one below the next segment", 5000 + 4095, 300 + ((-77 * 255 + 128) >>> 8));
    // Segment edge: d = 12288, s = 3, r = 0
    expect_c("edge of segment 3", 5000 + 3 * 4096, 1000);
    // Inside: d = 14336, r = 128, (400 x 128 + 128) >> 8 = 200
    expect_c("middle of segment 3", 5000 + 3 * 4096 + 2048, 1200);
    // r = 1: (400 + 128) >> 8 = 2
    expect_c("one residual step into segment 3", 5000 + 3 * 4096 + 16, 1002);
    // Residual steps are 16 LSB wide at shift 12: r stays 0 below 16
    expect_c("inside the first residual step", 5000 + 3 * 4096 + 15, 1000);
    // Negative slope rounds half up: (-51200 + 128) >> 8 = -199.5, floor -200
    expect_c("middle of segment 4", 5000 + 4 * 4096 + 2048, 800);
    // (-400 + 128) >> 8 = -1.06, floor -2
    expect_c("one residual step into segment 4", 5000 + 4 * 4096 + 16, 998);
    // Exact halves round up: (1 x 128 + 128) >> 8 = 1, (-1 x 128 + 128) >> 8 = 0
    write_segment(1, 3, 7, 50, 1, 10);
    write_segment(1, 3, 8, 50, -1, 10);
    expect_c("half an LSB up", 5000 + 7 * 4096 + 2048, 51);
    expect_c("half an LSB down", 5000 + 8 * 4096 + 2048, 50);
    expect_c("below half an LSB down", 5000 + 8 * 4096 + 2048 + 16, 49);
    // Last segment: d = 131071, r = 255, (25500 + 128) >> 8 = 100
    expect_c("end of segment 31", 5000 + 31 * 4096 + 4095, 600);
    // Beyond: c = o + m of segment 31 (o 500, m +100 gives 600, not 400)
    expect_c("at the end of the last segment", 5000 + 32 * 4096, 600);
    expect_c("far beyond", 2 ** 21 - 1, 600);
    write_segment(1, 3, 31, 500, -100, 20);
    expect_c("beyond with a negative slope", 5000 + 40 * 4096, 400);
    expect_c("end of segment 31, negative slope", 5000 + 31 * 4096 + 4095, 500 - 100);

    // Clamps at 4095 and 0
    write_segment(1, 3, 5, 4000, 4095, 30);
    write_segment(1, 3, 6, 10, -4096, 30);
    expect_c("clamp at 4095", 5000 + 5 * 4096 + 4095, 4095);
    expect_c("below the clamp", 5000 + 5 * 4096, 4000);
    expect_c("clamp at 0", 5000 + 6 * 4096 + 4095, 0);
    write_segment(1, 3, 31, 4095, 4095, 40);
    expect_c("clamp beyond the last segment", 5000 + 33 * 4096, 4095);
    write_segment(1, 3, 31, 0, -1, 40);
    expect_c("clamp at 0 beyond the last segment", 5000 + 33 * 4096, 0);
  endtask

  // Shift at both ends of its range, and as stored
  task automatic test_shift();
    logic [31:0] value;
    write(WALK_CTRL1, walk_ctrl_value(0, 8), 50);
    write_segment(1, 3, 5, 100, 256, 50);
    // shift 8: s = 5, r = d mod 256 = 77, (256 x 77 + 128) >> 8 = 77
    expect_c("shift 8", 5 * 256 + 77, 177);
    write(WALK_CTRL1, walk_ctrl_value(0, 20), 60);
    write_segment(1, 3, 1, 2000, -1024, 60);
    // shift 20: d = 2^20 + 3 x 2^12, s = 1, r = (d >> 12) mod 256 = 3
    expect_c("shift 20", 2 ** 20 + 3 * 4096, 2000 - 12);

    write(WALK_CTRL0, walk_ctrl_value(2 ** 21 - 1, 3), 70);
    value = walk.read_back(WALK_CTRL0);
    expect_value("WALK_CTRL0 base as stored", value[20:0], 2 ** 21 - 1);
    expect_value("shift 3 stored as", value[28:24], 8);
    write(WALK_CTRL0, 32'hFFFF_FFFF, 80);
    value = walk.read_back(WALK_CTRL0);
    expect_value("shift 31 stored as", value[28:24], 20);
    expect_value("WALK_CTRL0 unused bits", value & 32'hE0E0_0000, 0);
  endtask

  // WALK_ADDR steps by segment, then channel, wraps at the last channel and
  // keeps the bank; WALK_DATA reads back o and m
  task automatic test_address();
    logic [31:0] value;
    write(WALK_ADDR, walk_addr_value(1, NUM_CHANNELS - 1, 30), 100);
    write(WALK_DATA, walk_data_value(11, -1), 100);
    expect_value("after a write", walk.read_back(WALK_ADDR),
                 walk_addr_value(1, NUM_CHANNELS - 1, 31));
    write(WALK_DATA, walk_data_value(22, 5), 100);
    expect_value("after the build's last word", walk.read_back(WALK_ADDR), walk_addr_value(1, 0, 0));
    walk.data_read_accepted();
    expect_value("after a read", walk.read_back(WALK_ADDR), walk_addr_value(1, 0, 1));
    write(WALK_ADDR, walk_addr_value(1, NUM_CHANNELS - 1, 30), 100);
    value = walk.read_back(WALK_DATA);
    expect_value("offset read back", value[11:0], 11);
    expect_value("slope read back", value[28:16], 13'h1FFF);
    expect_value("WALK_DATA unused bits", value & 32'hE000_F000, 0);
  endtask

  // A hit reads the word as it stood in its cycle, and a new epoch starts
  // from the clearing pass's zeros
  task automatic test_history();
    write(WALK_CTRL0, walk_ctrl_value(0, 12), 0);
    write_segment(0, 2, 0, 100, 0, 200);
    write_segment(0, 2, 0, 300, 0, 400);
    expect_value("before the first write", walk.correction(0, 0, 2, 10, 150), 0);
    expect_value("between the writes", walk.correction(0, 0, 2, 10, 300), 100);
    expect_value("at the second write", walk.correction(0, 0, 2, 10, 400), 300);
    expect_value("other bank", walk.correction(0, 1, 2, 10, 500), 0);
    walk.reset(1);
    expect_value("new epoch", walk.correction(1, 0, 2, 10, 500), 0);
    expect_value("old epoch kept", walk.correction(0, 0, 2, 10, 500), 300);
    expect_value("WALK_CTRL1 after reset", walk.read_back(WALK_CTRL1), walk_ctrl_value(0, 12));
    expect_value("WALK_ADDR after reset", walk.read_back(WALK_ADDR), 0);
  endtask

  // CORRECTED TIME
  task automatic expect_time(int coarse, int fine, int c, int new_coarse, int new_fine,
                             bit before_start);
    int got_coarse;
    int got_fine;
    bit got_before;
    int old_coarse;
    int old_fine;
    string what = $sformatf("C %0d f %0d c %0d", coarse, fine, c);
    tw_walk_model::correct_time(coarse, fine, c, got_coarse, got_fine, got_before);
    expect_value({what, ": coarse"}, got_coarse, new_coarse);
    expect_value({what, ": fine"}, got_fine, new_fine);
    expect_value({what, ": BEFORE"}, got_before, before_start);
    expect_value({what, ": restored"},
                 tw_walk_model::restore_time(new_coarse, new_fine, before_start, c, old_coarse, old_fine),
                 1);
    expect_value({what, ": restored coarse"}, old_coarse, coarse);
    expect_value({what, ": restored fine"}, old_fine, fine);
  endtask

  task automatic test_time();
    int old_coarse;
    int old_fine;
    expect_time(7, 4095, 0, 7, 4095, 0);
    expect_time(7, 300, 300, 7, 0, 0);
    expect_time(7, 100, 300, 6, 3896, 0);
    expect_time(0, 300, 299, 0, 1, 0);
    expect_time(0, 100, 300, 4095, 3896, 1);
    expect_time(0, 1, 4095, 4095, 2, 1);
    expect_time(4095, 1, 4095, 4094, 2, 0);
    expect_value("BEFORE with coarse 4094",
                 tw_walk_model::restore_time(4094, 2, 1'b1, 10, old_coarse, old_fine), 0);
  endtask

  initial begin
    walk = new(NUM_CHANNELS);
    test_function();
    test_shift();
    test_address();
    walk = new(NUM_CHANNELS);
    test_history();
    test_time();
    $display("TB %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "TB FAIL");
    $display("TB PASS");
    $finish;
  end

endmodule
