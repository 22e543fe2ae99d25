// Register offsets, field values and time constants of the top-level testbenches.
package tw_top_pkg;

  localparam longint FRAME = 4096;  // cycles
  localparam real PERIOD_PS = 1739.0;

  // REGISTER OFFSETS
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] PARAMS = 12'h004;
  localparam logic [11:0] CH_EN_LO = 12'h010;
  localparam logic [11:0] CH_EN_HI = 12'h014;
  localparam logic [11:0] MODE = 12'h018;
  localparam logic [11:0] TOT_MAX = 12'h01C;
  localparam logic [11:0] TDL_SPAN = 12'h020;
  localparam logic [11:0] APPLY = 12'h024;
  localparam logic [11:0] TRIG_LAT = 12'h030;
  localparam logic [11:0] TRIG_WIN = 12'h034;
  localparam logic [11:0] CAL_CTRL = 12'h038;
  localparam logic [11:0] CAL_TIMEOUT = 12'h03C;
  localparam logic [11:0] PWR_CTRL = 12'h040;
  localparam logic [11:0] FRAME_LO = 12'h050;
  localparam logic [11:0] FRAME_HI = 12'h054;
  localparam logic [11:0] CAL_STAT = 12'h058;
  localparam logic [11:0] GATED_LO = 12'h05C;
  localparam logic [11:0] GATED_HI = 12'h060;
  localparam logic [11:0] ENC_ERR = 12'h064;
  localparam logic [11:0] TRIG_COUNT = 12'h068;
  localparam logic [11:0] TRIG_LOST = 12'h06C;
  localparam logic [11:0] IRQ_STATUS = 12'h070;
  localparam logic [11:0] IRQ_ENABLE = 12'h074;
  localparam logic [11:0] COINC_CTRL = 12'h044;
  localparam logic [11:0] COINC_COUNT = 12'h078;
  localparam logic [11:0] COINC_PAIR = 12'h200;  // one word a pair
  localparam logic [11:0] STAT_LOST = 12'h100;  // one word a channel
  localparam logic [11:0] WALK_CTRL0 = 12'h048;
  localparam logic [11:0] WALK_CTRL1 = 12'h04C;
  localparam logic [11:0] WALK_ADDR = 12'h080;
  localparam logic [11:0] WALK_DATA = 12'h084;
  localparam logic [11:0] WALK_STAT = 12'h088;
  localparam logic [11:0] CLUSTER_CTRL = 12'h090;
  localparam logic [11:0] CLUSTER_BREAK_LO = 12'h094;
  localparam logic [11:0] CLUSTER_BREAK_HI = 12'h098;
  localparam logic [11:0] CLUSTER_COUNT = 12'h09C;
  localparam logic [11:0] CLUSTER_MISSED = 12'h0A0;

  localparam logic [31:0] ID_VALUE = 32'h5457_4443;

  // FIELD VALUES
  localparam int EDGES_LEAD = 0;
  localparam int EDGES_LEAD_TRAIL = 1;
  localparam int EDGES_TOT = 2;
  localparam int CAL_CONTINUOUS = 0;
  localparam int CAL_FROZEN = 1;
  localparam int CAL_BYPASS = 2;
  localparam int SOURCE_EXTERNAL = 0;
  localparam int SOURCE_COINCIDENCE = 1;
  localparam int SOURCE_EITHER = 2;

  function automatic logic [31:0] mode_value(bit triggered, int edge_mode, bit half, bit walk = 1'b0,
                                             bit walk_bank = 1'b0);
    return {18'd0, walk_bank, walk, 3'd0, half, 2'd0, 2'(edge_mode), 3'd0, triggered};
  endfunction

  function automatic logic [31:0] walk_ctrl_value(int base, int shift);
    return {3'd0, 5'(shift), 3'd0, 21'(base)};
  endfunction

  function automatic logic [31:0] walk_addr_value(int bank, int channel, int segment);
    return {15'd0, 1'(bank), 5'd0, 6'(channel), 5'(segment)};
  endfunction

  function automatic logic [31:0] walk_data_value(int offset, int slope);
    return {3'd0, 13'(slope), 4'd0, 12'(offset)};
  endfunction

  function automatic logic [31:0] cal_ctrl_value(int cal_mode, int hits_log2);
    return {19'd0, 5'(hits_log2), 6'd0, 2'(cal_mode)};
  endfunction

  function automatic logic [31:0] pwr_ctrl_value(bit idle_gate, int idle_cycles);
    return {8'd0, 16'(idle_cycles), 7'd0, idle_gate};
  endfunction

  function automatic logic [31:0] coinc_ctrl_value(int source, int window, int holdoff);
    return {4'd0, 12'(holdoff), 9'd0, 3'(window), 2'd0, 2'(source)};
  endfunction

  function automatic logic [31:0] coinc_pair_value(int channel_a, int channel_b, bit enable);
    return {enable, 17'd0, 6'(channel_b), 2'd0, 6'(channel_a)};
  endfunction

  function automatic logic [31:0] cluster_ctrl_value(bit enable, int window);
    return {25'd0, 3'(window), 3'd0, enable};
  endfunction

  function automatic longint frame_start(longint frame);
    return frame * FRAME;
  endfunction

endpackage
