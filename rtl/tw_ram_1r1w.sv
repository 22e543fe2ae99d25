// Two-port RAM wrapper with one read and one write port.
module tw_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_clk_write,  // i_clk or a gated copy of it
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);

  if (USE_MACRO) begin : g_macro
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_rows
      assign wrow = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rrow = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // Each port of a macro is clocked only in the cycles it is selected, so
    // the read data stay in the macro's output register between reads. The
    // macros are not scanned and hold no reset, so test mode and reset leave
    // the gates to the selects. The write gate takes the write clock, which
    // may be a gated clock that is known to run in every write cycle.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write_select;
      logic read_select;
      logic write_clk;
      logic read_clk;

      assign write_select = i_we && (wrow == ROW_W'(row));
      assign read_select  = i_re && (rrow == ROW_W'(row));

      tw_clock_gate u_write_gate (
          .i_clk      (i_clk_write),
          .i_rst_n    (1'b1),
          .i_test_mode(1'b0),
          .i_enable   (write_select),
          .o_clk      (write_clk)
      );

      tw_clock_gate u_read_gate (
          .i_clk      (i_clk),
          .i_rst_n    (1'b1),
          .i_test_mode(1'b0),
          .i_enable   (read_select),
          .o_clk      (read_clk)
      );

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (write_clk),
            .rclk     (read_clk),
            .wen_in   (write_select),
            .waddr_in (MACRO_ADDR_W'(i_waddr)),
            .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (read_select),
            .raddr_in (MACRO_ADDR_W'(i_raddr)),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] rrow_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rrow_r <= rrow;
        end
      end

      always_comb begin
        o_rdata = row_rdata[0][WIDTH-1:0];
        for (int row = 1; row < ROWS; row++) begin
          if (rrow_r == ROW_W'(row)) begin
            o_rdata = row_rdata[row][WIDTH-1:0];
          end
        end
      end
    end else begin : g_read_one
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk_write) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

endmodule
