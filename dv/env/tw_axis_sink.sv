// AXI4-Stream sink with random ready, stalls and protocol checks.
class tw_axis_sink;

  virtual tw_axis_if vif;
  int ready_percent = 100;
  longint unsigned cycle;  // rising edges since run started
  tw_axis_word_t words[$];
  int errors;
  bit active = 1'b1;  // cleared by the testbench while the block is in reset

  local longint unsigned stall_until;
  local bit pending;  // tvalid seen without acceptance
  local logic [63:0] pending_data;
  local logic pending_last;

  function new(virtual tw_axis_if vif);
    this.vif   = vif;
    vif.tready = 1'b0;
  endfunction

  task stall(int cycles);
    stall_until = cycle + longint'(cycles);
  endtask

  // Forgets an unfinished transfer, for a reset of the block
  function void reset();
    pending = 1'b0;
  endfunction

  task run();
    forever begin
      // DRIVE READY
      @(negedge vif.clk);
      if (cycle < stall_until) vif.tready = 1'b0;
      else if (ready_percent >= 100) vif.tready = 1'b1;
      else vif.tready = ($urandom_range(99) < ready_percent);

      // SAMPLE AT THE RISING EDGE
      @(posedge vif.clk);
      cycle++;
      sample ();
    end
  endtask

  local function void sample ();
    tw_axis_word_t word;
    if (!active) begin
      pending = 1'b0;
      return;
    end

    if (vif.tvalid !== 1'b0 && vif.tvalid !== 1'b1) begin
      errors++;
      $error("AXIS tvalid is %b at cycle %0d", vif.tvalid, cycle);
      return;
    end

    // STABILITY WHILE WAITING
    if (pending) begin
      if (!vif.tvalid) begin
        errors++;
        $error("AXIS tvalid dropped before acceptance at cycle %0d", cycle);
      end else if (vif.tdata !== pending_data || vif.tlast !== pending_last) begin
        errors++;
        $error("AXIS word changed while stalled at cycle %0d: %016h/%b became %016h/%b", cycle,
               pending_data, pending_last, vif.tdata, vif.tlast);
      end
    end

    if (vif.tvalid && vif.tready) begin
      if ($isunknown(vif.tdata) || $isunknown(vif.tlast)) begin
        errors++;
        $error("AXIS accepted unknown data %016h last %b at cycle %0d", vif.tdata, vif.tlast,
               cycle);
      end
      word.data  = vif.tdata;
      word.last  = vif.tlast;
      word.cycle = cycle;
      words.push_back(word);
      pending = 1'b0;
    end else if (vif.tvalid) begin
      pending = 1'b1;
      pending_data = vif.tdata;
      pending_last = vif.tlast;
    end else begin
      pending = 1'b0;
    end
  endfunction

endclass
