// AXI4-Stream output of the block as seen by a testbench sink.
interface tw_axis_if (
    input logic clk
);
  logic [63:0] tdata;
  logic        tvalid;
  logic        tlast;
  logic        tready;
endinterface
