// Block under test with its clock, time base and cycle watchdog.
module tw_tdc_harness #(
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_TAPS = 384
) (
    output logic                             clk,
    input  logic                             rst_n,
    output longint                           count,      // the block's coarse count
    input  longint                           max_cycles, // watchdog
    input  logic                             test_mode,
    input  logic                             trigger,
    input  logic [NUM_CHANNELS*NUM_TAPS-1:0] tdl_snapshot,
    input  logic [         NUM_CHANNELS-1:0] tdl_activity,
    output logic [         NUM_CHANNELS-1:0] tdl_enable,
    output logic                             tdl_half_res,
    output logic                             irq,
    output logic                             coinc,
    tw_apb_if                                apb,
    tw_axis_if                               axis
);

  longint cycles_run;

  // CLOCK AND TIME BASE
  initial clk = 1'b0;
  always #870 clk = !clk;

  // The count is cleared at every rising edge that samples reset low, as the
  // block's own coarse count is.
  always @(posedge clk) begin
    if (!rst_n) count <= 0;
    else count <= count + 1;
    cycles_run <= cycles_run + 1;
    if (cycles_run > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles_run);
  end

  initial cycles_run = 0;

  // BLOCK UNDER TEST
  tw_tdc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS(NUM_TAPS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_mode(test_mode),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .i_pstrb(apb.pstrb),
      .i_pprot(apb.pprot),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .i_tdl_snapshot(tdl_snapshot),
      .i_tdl_activity(tdl_activity),
      .o_tdl_enable(tdl_enable),
      .o_tdl_half_res(tdl_half_res),
      .i_trigger(trigger),
      .o_coinc(coinc),
      .o_axis_tdata(axis.tdata),
      .o_axis_tvalid(axis.tvalid),
      .o_axis_tlast(axis.tlast),
      .i_axis_tready(axis.tready),
      .o_irq(irq)
  );

endmodule
