// RAM wrapper testbench: both wrappers over several macro rows against an array model.
module tb_ram;

  localparam int DEPTH = 512;  // four macro rows
  localparam int WIDTH_1RW = 48;
  localparam int WIDTH_1R1W = 64;
  localparam int ADDR_W = $clog2(DEPTH);

  logic clk = 1'b0;
  always #870 clk = !clk;

  // ONE PORT
  logic one_en;
  logic one_we;
  logic [ADDR_W-1:0] one_addr;
  logic [WIDTH_1RW-1:0] one_wdata;
  logic [WIDTH_1RW-1:0] one_rdata;

  tw_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH_1RW)
  ) u_one (
      .i_clk  (clk),
      .i_en   (one_en),
      .i_we   (one_we),
      .i_addr (one_addr),
      .i_wdata(one_wdata),
      .o_rdata(one_rdata)
  );

  // TWO PORT
  logic two_we;
  logic [ADDR_W-1:0] two_waddr;
  logic [WIDTH_1R1W-1:0] two_wdata;
  logic two_re;
  logic [ADDR_W-1:0] two_raddr;
  logic [WIDTH_1R1W-1:0] two_rdata;

  tw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH_1R1W)
  ) u_two (
      .i_clk      (clk),
      .i_clk_write(clk),
      .i_we       (two_we),
      .i_waddr    (two_waddr),
      .i_wdata    (two_wdata),
      .i_re       (two_re),
      .i_raddr    (two_raddr),
      .o_rdata    (two_rdata)
  );

  // MODELS
  // An entry is known once written. Reads of unwritten entries, and of the
  // two-port entry written in the same cycle, are not checked.
  logic [WIDTH_1RW-1:0] one_model[DEPTH];
  bit one_known[DEPTH];
  logic [WIDTH_1R1W-1:0] two_model[DEPTH];
  bit two_known[DEPTH];

  int errors;
  int checks;
  int access_percent = 70;
  int cycles = 20000;

  // Inputs change on the falling edge, with random addresses and data also
  // in the cycles without an access, so that an idle port with a stray
  // address or select shows as a corrupted entry later.
  task automatic drive();
    one_en = ($urandom_range(99) < access_percent);
    one_we = $urandom_range(1);
    one_addr = ADDR_W'($urandom);
    one_wdata = {$urandom, $urandom};
    two_we = ($urandom_range(99) < access_percent);
    two_waddr = ADDR_W'($urandom);
    two_wdata = {$urandom, $urandom};
    two_re = ($urandom_range(99) < access_percent);
    two_raddr = ADDR_W'($urandom);
  endtask

  initial begin
    bit one_read_pending;
    bit two_read_pending;
    logic [WIDTH_1RW-1:0] one_expected;
    logic [WIDTH_1R1W-1:0] two_expected;

    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("ACCESS=%d", access_percent));
    one_en = 1'b0;
    one_we = 1'b0;
    two_we = 1'b0;
    two_re = 1'b0;
    one_addr = '0;
    two_waddr = '0;
    two_raddr = '0;
    one_wdata = '0;
    two_wdata = '0;

    repeat (cycles) begin
      @(negedge clk);
      drive();
      @(posedge clk);

      // Reads of the cycle before, registered at this edge's start
      if (one_read_pending) begin
        checks++;
        if (one_rdata !== one_expected) begin
          errors++;
          $error("TB one-port read: %h, expected %h", one_rdata, one_expected);
        end
      end
      if (two_read_pending) begin
        checks++;
        if (two_rdata !== two_expected) begin
          errors++;
          $error("TB two-port read: %h, expected %h", two_rdata, two_expected);
        end
      end

      one_read_pending = one_en && !one_we && one_known[one_addr];
      one_expected = one_model[one_addr];
      if (one_en && one_we) begin
        one_model[one_addr] = one_wdata;
        one_known[one_addr] = 1'b1;
      end

      two_read_pending = two_re && two_known[two_raddr] && !(two_we && two_waddr == two_raddr);
      two_expected = two_model[two_raddr];
      if (two_we) begin
        two_model[two_waddr] = two_wdata;
        two_known[two_waddr] = 1'b1;
      end
    end

    @(negedge clk);
    $display("RESULT ram cycles %0d checks %0d errors %0d", cycles, checks, errors);
    if (checks < cycles / 10) begin
      errors++;
      $error("TB too few checked reads: %0d", checks);
    end
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL");
    $finish;
  end

endmodule
