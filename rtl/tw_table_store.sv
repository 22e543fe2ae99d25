// Calibration tables behind per-channel pointers, one owner per table RAM.
module tw_table_store
  import tw_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_GROUPS   = (NUM_CHANNELS < GROUP_CHANNELS) ? 1 : NUM_CHANNELS / GROUP_CHANNELS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  tbl_req_t [  NUM_GROUPS-1:0] i_req,
    output tbl_rsp_t [  NUM_GROUPS-1:0] o_rsp,
    input  logic                        i_cal_wr_en,
    input  logic     [TABLE_ADDR_W-1:0] i_cal_wr_addr,
    input  logic     [TABLE_DATA_W-1:0] i_cal_wr_data,
    input  logic                        i_cal_swap,
    input  logic     [      CHAN_W-1:0] i_cal_swap_channel,
    output logic                        o_spare_ready,
    input  logic                        i_invalidate,
    output logic     [NUM_CHANNELS-1:0] o_table_valid
);

  localparam int NUM_TABLES = NUM_CHANNELS + 1;
  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int LOCAL_W = $clog2(GROUP_CHANNELS);
  localparam int LANE_W = $clog2(TABLE_LANES);
  localparam int WORD_INDEX_W = CODE_W - LANE_W;
  // The old table of a swap stays with its group this long. It covers the
  // pointer stage, a TOT trailing read issued one cycle late, and the RAM read.
  localparam int GUARD_CYCLES = TBL_LATENCY + 2;
  localparam int GUARD_W = $clog2(GUARD_CYCLES + 1);

  typedef struct packed {
    logic engine;
    logic [GROUP_W-1:0] group;
  } owner_t;

  function automatic owner_t channel_owner(input int channel);
    owner_t owner;
    owner.engine = 1'b0;
    owner.group  = GROUP_W'(channel / GROUP_CHANNELS);
    return owner;
  endfunction

  // POINTERS, VALID BITS AND OWNERS
  logic [NUM_CHANNELS-1:0][TABLE_PTR_W-1:0] ptr_r;
  logic [NUM_CHANNELS-1:0] valid_r;
  owner_t [NUM_TABLES-1:0] owner_r;
  logic [TABLE_PTR_W-1:0] spare_r;
  logic spare_ready_r;
  logic [GUARD_W-1:0] guard_r;
  logic guard_done;

  // ENGINE PORT REGISTERS
  logic wr_en_r;
  logic [TABLE_ADDR_W-1:0] wr_addr_r;
  logic [TABLE_DATA_W-1:0] wr_data_r;
  logic swap_r;
  logic [CHAN_W-1:0] swap_channel_r;
  logic invalidate_r;
  logic [TABLE_PTR_W-1:0] swap_old_ptr;
  logic [GROUP_W-1:0] swap_group;

  // LOOKUP PIPELINE
  logic [NUM_GROUPS-1:0][TABLE_PTR_W-1:0] req_ptr;
  logic [NUM_GROUPS-1:0] req_cal;
  logic [NUM_GROUPS-1:0] s1_valid_r;
  logic [NUM_GROUPS-1:0] s1_cal_r;
  logic [NUM_GROUPS-1:0][TABLE_PTR_W-1:0] s1_ptr_r;
  logic [NUM_GROUPS-1:0][WORD_INDEX_W-1:0] s1_word_r;
  logic [NUM_GROUPS-1:0][LANE_W-1:0] s1_lane_r;
  logic [NUM_GROUPS-1:0] s2_valid_r;
  logic [NUM_GROUPS-1:0] s2_cal_r;
  logic [NUM_GROUPS-1:0][TABLE_PTR_W-1:0] s2_ptr_r;
  logic [NUM_GROUPS-1:0] s3_valid_r;
  logic [NUM_GROUPS-1:0] s3_cal_r;
  logic [NUM_GROUPS-1:0][TABLE_PTR_W-1:0] s3_ptr_r;
  logic [NUM_GROUPS-1:0][F_W-1:0] read_mux;
  logic [NUM_GROUPS-1:0] rsp_valid_r;
  logic [NUM_GROUPS-1:0] rsp_cal_r;
  logic [NUM_GROUPS-1:0][F_W-1:0] rsp_f_r;

  // TABLE PORTS
  logic [NUM_TABLES-1:0] ram_read;
  logic [NUM_TABLES-1:0] ram_write;
  logic [NUM_TABLES-1:0][TABLE_ADDR_W-1:0] ram_addr;
  logic [NUM_TABLES-1:0][LANE_W-1:0] ram_lane;
  logic [NUM_TABLES-1:0][TABLE_DATA_W-1:0] ram_rdata;
  logic [NUM_TABLES-1:0] read_r;
  logic [NUM_TABLES-1:0][LANE_W-1:0] lane_r;
  logic [NUM_TABLES-1:0][F_W-1:0] entry_r;

  // ENGINE PORT
  // Writes, swaps and invalidates are registered together, so a swap in the
  // same cycle as the last write still finds the spare owned by the engine.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      swap_r <= 1'b0;
      invalidate_r <= 1'b0;
    end else begin
      wr_en_r <= i_cal_wr_en;
      swap_r <= i_cal_swap && spare_ready_r && (int'(i_cal_swap_channel) < NUM_CHANNELS);
      invalidate_r <= i_invalidate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cal_wr_en) begin
      wr_addr_r <= i_cal_wr_addr;
      wr_data_r <= i_cal_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cal_swap) begin
      swap_channel_r <= i_cal_swap_channel;
    end
  end

  // SWAP
  always_comb begin
    swap_old_ptr = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (swap_channel_r == CHAN_W'(c)) begin
        swap_old_ptr = ptr_r[c];
      end
    end
  end

  if (NUM_GROUPS > 1) begin : g_swap_group
    assign swap_group = GROUP_W'(swap_channel_r >> LOCAL_W);
  end else begin : g_swap_one_group
    assign swap_group = '0;
  end

  assign guard_done = (guard_r == GUARD_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        ptr_r[c] <= TABLE_PTR_W'(c);
      end
    end else if (swap_r) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (swap_channel_r == CHAN_W'(c)) begin
          ptr_r[c] <= spare_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (invalidate_r) begin
      valid_r <= '0;
    end else if (swap_r) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (swap_channel_r == CHAN_W'(c)) begin
          valid_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_CHANNELS; t++) begin
        owner_r[t] <= channel_owner(t);
      end
      owner_r[NUM_CHANNELS] <= '{engine: 1'b1, group: '0};
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (swap_r && (spare_r == TABLE_PTR_W'(t))) begin
          owner_r[t] <= '{engine: 1'b0, group: swap_group};
        end else if (guard_done && (spare_r == TABLE_PTR_W'(t))) begin
          owner_r[t] <= '{engine: 1'b1, group: '0};
        end
      end
    end
  end

  // The engine sees the spare as taken from the cycle after it asks for the
  // swap, one cycle before the swap itself is made.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_r <= TABLE_PTR_W'(NUM_CHANNELS);
      spare_ready_r <= 1'b1;
      guard_r <= '0;
    end else begin
      if (swap_r) begin
        spare_r <= swap_old_ptr;
      end

      if (i_cal_swap) begin
        spare_ready_r <= 1'b0;
      end else if (guard_done) begin
        spare_ready_r <= 1'b1;
      end

      if (swap_r) begin
        guard_r <= GUARD_W'(GUARD_CYCLES);
      end else if (guard_r != '0) begin
        guard_r <= guard_r - GUARD_W'(1);
      end
    end
  end

  assign o_spare_ready = spare_ready_r;
  assign o_table_valid = valid_r;

  // POINTER READ
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      req_ptr[g] = '0;
      req_cal[g] = 1'b0;
      for (int l = 0; l < GROUP_CHANNELS; l++) begin
        if ((g * GROUP_CHANNELS + l < NUM_CHANNELS) &&
            (i_req[g].channel[LOCAL_W-1:0] == LOCAL_W'(l))) begin
          req_ptr[g] = ptr_r[g*GROUP_CHANNELS+l];
          req_cal[g] = valid_r[g*GROUP_CHANNELS+l];
        end
      end
    end
  end

  // A trailing read keeps the pointer and valid bit of the read before it,
  // so both edges of a TOT record convert with one table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
      s1_cal_r   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        s1_valid_r[g] <= i_req[g].valid;
        if (i_req[g].valid && !i_req[g].second) begin
          s1_cal_r[g] <= req_cal[g];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (i_req[g].valid && !i_req[g].second) begin
        s1_ptr_r[g] <= req_ptr[g];
      end
      if (i_req[g].valid) begin
        s1_word_r[g] <= i_req[g].code[CODE_W-1:LANE_W];
        s1_lane_r[g] <= i_req[g].code[LANE_W-1:0];
      end
    end
  end

  // RAM PORT BY OWNER
  // Tables whose valid bit is clear are never read, which also keeps the
  // unknown contents after reset out of the response.
  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      ram_read[t] = 1'b0;
      ram_addr[t] = wr_addr_r;
      ram_lane[t] = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!owner_r[t].engine && (owner_r[t].group == GROUP_W'(g))) begin
          ram_read[t] = s1_valid_r[g] && s1_cal_r[g] && (s1_ptr_r[g] == TABLE_PTR_W'(t));
          ram_addr[t] = TABLE_ADDR_W'(s1_word_r[g]);
          ram_lane[t] = s1_lane_r[g];
        end
      end
      ram_write[t] = wr_en_r && owner_r[t].engine;
    end
  end

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    tw_ram_1rw #(
        .DEPTH(TABLE_WORDS),
        .WIDTH(TABLE_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_read[t] || ram_write[t]),
        .i_we   (ram_write[t]),
        .i_addr (ram_addr[t]),
        .i_wdata(wr_data_r),
        .o_rdata(ram_rdata[t])
    );
  end

  // LANE SELECT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= ram_read;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (ram_read[t]) begin
        lane_r[t] <= ram_lane[t];
      end
      if (read_r[t]) begin
        entry_r[t] <= ram_rdata[t][lane_r[t]*F_W+:F_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= '0;
      s3_valid_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (s1_valid_r[g]) begin
        s2_cal_r[g] <= s1_cal_r[g];
        s2_ptr_r[g] <= s1_ptr_r[g];
      end
      if (s2_valid_r[g]) begin
        s3_cal_r[g] <= s2_cal_r[g];
        s3_ptr_r[g] <= s2_ptr_r[g];
      end
    end
  end

  // READ MUX
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      read_mux[g] = '0;
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (s3_valid_r[g] && s3_cal_r[g] && (s3_ptr_r[g] == TABLE_PTR_W'(t))) begin
          read_mux[g] = read_mux[g] | entry_r[t];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
      rsp_cal_r   <= '0;
    end else begin
      rsp_valid_r <= s3_valid_r;
      rsp_cal_r   <= s3_valid_r & s3_cal_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (s3_valid_r[g]) begin
        rsp_f_r[g] <= read_mux[g];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      o_rsp[g].valid = rsp_valid_r[g];
      o_rsp[g].calibrated = rsp_cal_r[g];
      o_rsp[g].f = rsp_f_r[g];
    end
  end

  // ASSERTION HELPERS
  logic [NUM_TABLES-1:0][NUM_CHANNELS-1:0] table_pointers;
  logic [NUM_TABLES-1:0] table_in_flight;
  logic [NUM_TABLES-1:0] table_engine;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      table_engine[t] = owner_r[t].engine;
      table_in_flight[t] = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        table_pointers[t][c] = (ptr_r[c] == TABLE_PTR_W'(t));
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((s1_valid_r[g] && (s1_ptr_r[g] == TABLE_PTR_W'(t))) ||
            (s2_valid_r[g] && (s2_ptr_r[g] == TABLE_PTR_W'(t))) ||
            (s3_valid_r[g] && (s3_ptr_r[g] == TABLE_PTR_W'(t)))) begin
          table_in_flight[t] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  engine_write_needs_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cal_wr_en |-> o_spare_ready)
  else $error("table store: engine write while the spare is not ready");

  engine_swap_needs_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cal_swap |-> o_spare_ready && (int'(i_cal_swap_channel) < NUM_CHANNELS))
  else $error("table store: swap while the spare is not ready or of a missing channel");

  engine_owns_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      table_engine
  ) && (spare_ready_r -> $onehot(
      table_engine
  )) && ((guard_r != '0) -> (table_engine == '0)))
  else $error("table store: engine ownership does not match the spare state");

  engine_write_has_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en_r |-> $onehot(table_engine))
  else $error("table store: engine write finds no spare table");

  spare_owned_by_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_ready_r |-> owner_r[spare_r].engine)
  else $error("table store: ready spare is not owned by the engine");

  guard_only_after_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (guard_r != '0) |-> !spare_ready_r)
  else $error("table store: spare ready during the guard");

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table_checks
    one_pointer_per_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(table_pointers[t]))
    else $error("table store: table %0d is pointed at by two channels", t);

    engine_table_is_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        table_engine[t] |-> (table_pointers[t] == '0) && !table_in_flight[t])
    else $error("table store: engine owns table %0d while a channel or read uses it", t);

    owner_drives_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_read[t] && ram_write[t]))
    else $error("table store: table %0d read and written in one cycle", t);
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_checks
    read_by_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s1_valid_r[g] && s1_cal_r[g] |->
        !owner_r[s1_ptr_r[g]].engine && (owner_r[s1_ptr_r[g]].group == GROUP_W'(g)))
    else $error("table store: group %0d reads a table it does not own", g);

    request_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[g].valid |->
        (int'(i_req[g].channel) / GROUP_CHANNELS == g) && (int'(i_req[g].channel) < NUM_CHANNELS))
    else $error("table store: group %0d request for channel %0d", g, i_req[g].channel);

    code_on_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[g].valid |-> (int'(i_req[g].code) < TABLE_WORDS * TABLE_LANES))
    else $error("table store: code %0d beyond the table", i_req[g].code);

    second_follows_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[g].valid && i_req[g].second |-> $past(
        i_req[g].valid && !i_req[g].second
    ))
    else $error("table store: trailing read of group %0d without a leading read", g);
  end

endmodule
