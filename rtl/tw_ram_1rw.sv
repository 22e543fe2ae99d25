// One-port RAM wrapper, read data registered one cycle after the request.
module tw_ram_1rw #(
    parameter int DEPTH = 96,
    parameter int WIDTH = 48
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);

  // MACRO SHAPES
  // A kit shape that holds the whole array is taken when the array fills more
  // than half of its words. Other arrays are built from rows of 128 x 64.
  localparam bit FITS_2048X39 = (DEPTH > 1024) && (DEPTH <= 2048) && (WIDTH <= 39);
  localparam bit FITS_256X32 = (DEPTH > 128) && (DEPTH <= 256) && (WIDTH <= 32);
  localparam bit USE_SINGLE = USE_MACRO && (FITS_2048X39 || FITS_256X32);

  if (USE_SINGLE) begin : g_single
    localparam int SINGLE_WIDTH = FITS_2048X39 ? 39 : 32;
    localparam int SINGLE_ADDR_W = FITS_2048X39 ? 11 : 8;

    logic select;
    logic macro_clk;
    logic [SINGLE_ADDR_W-1:0] macro_addr;
    logic [SINGLE_WIDTH-1:0] macro_wdata;
    // verilator lint_off UNUSEDSIGNAL
    logic [SINGLE_WIDTH-1:0] macro_rdata;  // bits above WIDTH are padding
    // verilator lint_on UNUSEDSIGNAL

    assign select = i_en;
    assign macro_addr = SINGLE_ADDR_W'(i_addr);
    assign macro_wdata = SINGLE_WIDTH'(i_wdata);

    tw_clock_gate u_gate (
        .i_clk      (i_clk),
        .i_rst_n    (1'b1),
        .i_test_mode(1'b0),
        .i_enable   (select),
        .o_clk      (macro_clk)
    );

    if (FITS_2048X39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (macro_clk),
          .ce_in  (select),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (macro_clk),
          .ce_in  (select),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end

    assign o_rdata = macro_rdata[WIDTH-1:0];
  end else if (USE_MACRO) begin : g_macro
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] row_sel;

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_rows
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // A macro is clocked only in the cycles it is selected. The macros are
    // not scanned and hold no reset, so test mode and reset leave the gate
    // to the select.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic select;
      logic macro_clk;

      assign select = i_en && (row_sel == ROW_W'(row));

      tw_clock_gate u_gate (
          .i_clk      (i_clk),
          .i_rst_n    (1'b1),
          .i_test_mode(1'b0),
          .i_enable   (select),
          .o_clk      (macro_clk)
      );

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_128x64 u_macro (
            .clk    (macro_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(MACRO_ADDR_W'(i_addr)),
            .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_sel_r <= row_sel;
        end
      end

      always_comb begin
        o_rdata = row_rdata[0][WIDTH-1:0];
        for (int row = 1; row < ROWS; row++) begin
          if (row_sel_r == ROW_W'(row)) begin
            o_rdata = row_rdata[row][WIDTH-1:0];
          end
        end
      end
    end else begin : g_read_one
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end
  end

endmodule
