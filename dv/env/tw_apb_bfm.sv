// APB4 master that drives on falling edges and samples on rising edges.
class tw_apb_bfm;

  virtual tw_apb_if vif;
  int timeout_cycles = 256;  // pready watchdog

  function new(virtual tw_apb_if vif);
    this.vif = vif;
    idle();
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Both tasks return on the falling edge after the rising edge that
  // completed the transfer.
  task write(input logic [11:0] addr, input logic [31:0] data, output logic slverr,
             input logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    transfer(1'b1, addr, data, strb, unused_data, slverr);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  task transfer(input logic is_write, input logic [11:0] addr, input logic [31:0] wdata,
                input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waited;

    // SETUP
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = is_write;
    vif.paddr = addr;
    vif.pwdata = is_write ? wdata : '0;
    vif.pstrb = strb;
    vif.pprot = 3'b000;

    // ACCESS
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) $error("APB pready is %b during access to 0x%03h", vif.pready, addr);
      waited++;
      if (waited >= timeout_cycles) begin
        $fatal(1, "APB pready not seen for %0d cycles, address 0x%03h", waited, addr);
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if (slverr === 1'bx || slverr === 1'bz) $error("APB pslverr unknown at 0x%03h", addr);

    @(negedge vif.clk);
    idle();
  endtask

endclass
