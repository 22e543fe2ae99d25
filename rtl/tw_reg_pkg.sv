// Register map of the APB4 slave.
package tw_reg_pkg;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;

  localparam logic [31:0] ID_VALUE = 32'h5457_4443;  // "TWDC"
  localparam logic [7:0] VERSION = 8'h01;

  // ADDRESSES
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_PARAMS = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_CH_EN_LO = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_CH_EN_HI = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_MODE = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_TOT_MAX = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_TDL_SPAN = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_APPLY = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_TRIG_LAT = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_TRIG_WIN = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_CAL_CTRL = 12'h038;
  localparam logic [ADDR_W-1:0] ADDR_CAL_TIMEOUT = 12'h03C;
  localparam logic [ADDR_W-1:0] ADDR_PWR_CTRL = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_COINC_CTRL = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_WALK_CTRL0 = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_WALK_CTRL1 = 12'h04C;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_LO = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_HI = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_CAL_STAT = 12'h058;
  localparam logic [ADDR_W-1:0] ADDR_GATED_LO = 12'h05C;
  localparam logic [ADDR_W-1:0] ADDR_GATED_HI = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_ENC_ERR = 12'h064;
  localparam logic [ADDR_W-1:0] ADDR_TRIG_COUNT = 12'h068;
  localparam logic [ADDR_W-1:0] ADDR_TRIG_LOST = 12'h06C;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h070;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h074;
  localparam logic [ADDR_W-1:0] ADDR_COINC_COUNT = 12'h078;
  localparam logic [ADDR_W-1:0] ADDR_WALK_ADDR = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_WALK_DATA = 12'h084;
  localparam logic [ADDR_W-1:0] ADDR_WALK_STAT = 12'h088;
  localparam logic [ADDR_W-1:0] ADDR_CLUSTER_CTRL = 12'h090;
  localparam logic [ADDR_W-1:0] ADDR_CLUSTER_BREAK_LO = 12'h094;
  localparam logic [ADDR_W-1:0] ADDR_CLUSTER_BREAK_HI = 12'h098;
  localparam logic [ADDR_W-1:0] ADDR_CLUSTER_COUNT = 12'h09C;
  localparam logic [ADDR_W-1:0] ADDR_CLUSTER_MISSED = 12'h0A0;
  localparam logic [ADDR_W-1:0] ADDR_STAT_LOST = 12'h100;  // 64 words, one a channel
  localparam logic [ADDR_W-1:0] ADDR_COINC_PAIR = 12'h200;  // 32 words, one a pair

  // FIELDS
  localparam int PARAMS_CHANNELS_LSB = 0;  // 8 bits
  localparam int PARAMS_TAPS_LSB = 8;  // 10 bits
  localparam int PARAMS_VERSION_LSB = 24;  // 8 bits

  localparam int MODE_READOUT_BIT = 0;
  localparam int MODE_EDGES_LSB = 4;  // 2 bits
  localparam int MODE_RES_BIT = 8;
  localparam int MODE_WALK_BIT = 12;
  localparam int MODE_WALK_BANK_BIT = 13;

  localparam int CAL_MODE_LSB = 0;  // 2 bits
  localparam int CAL_HITS_LOG2_LSB = 8;  // 5 bits

  localparam int PWR_IDLE_GATE_BIT = 0;
  localparam int PWR_IDLE_CYCLES_LSB = 8;  // 16 bits

  localparam int COINC_SOURCE_LSB = 0;  // 2 bits
  localparam int COINC_WINDOW_LSB = 4;  // 3 bits
  localparam int COINC_HOLDOFF_LSB = 16;  // 12 bits

  localparam int WALK_BASE_LSB = 0;  // 21 bits
  localparam int WALK_SHIFT_LSB = 24;  // 5 bits

  localparam int WALK_ADDR_SEGMENT_LSB = 0;  // 5 bits
  localparam int WALK_ADDR_CHANNEL_LSB = 5;  // 6 bits
  localparam int WALK_ADDR_BANK_BIT = 16;

  localparam int WALK_DATA_OFFSET_LSB = 0;  // 12 bits
  localparam int WALK_DATA_SLOPE_LSB = 16;  // 13 bits

  localparam int WALK_STAT_BUSY_LSB = 0;  // one bit a bank
  localparam int WALK_STAT_CLEARING_BIT = 2;

  localparam int CLUSTER_ENABLE_BIT = 0;
  localparam int CLUSTER_WINDOW_LSB = 4;  // 3 bits

  localparam int PAIR_A_LSB = 0;  // 6 bits
  localparam int PAIR_B_LSB = 8;  // 6 bits
  localparam int PAIR_ENABLE_BIT = 31;

  localparam int CAL_STAT_CHANNEL_LSB = 0;  // 6 bits
  localparam int CAL_STAT_STATE_LSB = 8;  // 2 bits
  localparam int CAL_STAT_ABANDON_LSB = 16;  // 16 bits

  localparam int IRQ_HIT_LOST = 0;
  localparam int IRQ_TRIG_LOST = 1;
  localparam int IRQ_ENC_ERR = 2;
  localparam int IRQ_TABLE_SWAP = 3;
  localparam int IRQ_W = 4;

  // RESET VALUES
  localparam logic [8:0] TOT_MAX_RESET = 9'd255;
  localparam logic [8:0] TDL_SPAN_RESET = 9'd268;
  localparam logic [12:0] TRIG_LAT_RESET = 13'd0;
  localparam logic [11:0] TRIG_WIN_RESET = 12'd0;
  localparam logic [4:0] HITS_LOG2_RESET = 5'd16;
  localparam logic [15:0] CAL_TIMEOUT_RESET = 16'd64;
  localparam logic [15:0] IDLE_CYCLES_RESET = 16'd64;
  localparam logic [11:0] HOLDOFF_RESET = 12'd4;
  localparam logic [4:0] WALK_SHIFT_RESET = 5'd12;

endpackage
