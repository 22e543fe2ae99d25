// APB4 register block with frame-aligned configuration and status counters.
module tw_apb_regs #(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_TAPS     = 384,
    localparam int WALK_ADDR_W  = $clog2(NUM_CHANNELS * tw_pkg::WALK_SEGMENTS)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_test_mode,
    input  logic                                                   i_psel,
    input  logic                                                   i_penable,
    input  logic                                                   i_pwrite,
    input  logic         [               11:0]                     i_paddr,
    input  logic         [               31:0]                     i_pwdata,
    input  logic         [                3:0]                     i_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and ignored, every access is allowed.
    input  logic         [                2:0]                     i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [               31:0]                     o_prdata,
    output logic                                                   o_pready,
    output logic                                                   o_pslverr,
    input  logic                                                   i_frame_last,
    input  logic         [tw_pkg::FRAME_W-1:0]                     i_frame_number,
    input  logic                                                   i_switch_room,
    output tw_pkg::cfg_t                                           o_cfg,
    output tw_pkg::coinc_cfg_t                                     o_coinc_cfg,
    output tw_pkg::cluster_cfg_t                                   o_cluster_cfg,
    output logic                                                   o_cfg_change,  // first cycle of a frame
    input  logic         [   NUM_CHANNELS-1:0][tw_pkg::LOST_W-1:0] i_lost_inc,
    input  logic         [   NUM_CHANNELS-1:0]                     i_enc_err,
    input  logic                                                   i_trig_seen,
    input  logic                                                   i_trig_lost,
    input  logic                                                   i_coinc_found,
    input  logic         [                5:0]                     i_cluster_formed,
    input  logic         [                5:0]                     i_cluster_missed,
    input  logic         [                5:0]                     i_cal_channel,
    input  logic         [                1:0]                     i_cal_state,
    input  logic                                                   i_cal_abandon,
    input  logic                                                   i_table_swap,
    input  logic         [   NUM_CHANNELS-1:0]                     i_gated,
    output logic                                                   o_irq,
    // time-walk banks
    input  logic         [tw_pkg::WALK_BANKS-1:0]                  i_walk_busy,
    input  logic                                                   i_walk_clearing,
    output tw_pkg::walk_ctrl_t [tw_pkg::WALK_BANKS-1:0]            o_walk_ctrl,
    output logic         [tw_pkg::WALK_BANKS-1:0]                  o_walk_en,
    output logic         [tw_pkg::WALK_BANKS-1:0]                  o_walk_we,
    output logic         [tw_pkg::WALK_BANKS-1:0][WALK_ADDR_W-1:0] o_walk_addr,
    output tw_pkg::walk_seg_t [tw_pkg::WALK_BANKS-1:0]             o_walk_wdata,
    input  tw_pkg::walk_seg_t [tw_pkg::WALK_BANKS-1:0]             i_walk_rdata
);

  import tw_pkg::*;
  import tw_reg_pkg::*;

  localparam int SPAN_MIN = 193;
  localparam int SPAN_MAX = 384;
  localparam int COUNTER_W = 32;
  localparam int ABANDON_W = 16;
  localparam int LOST_SLOTS = 64;  // words reserved for STAT_LOST
  localparam int LOST_INDEX_W = $clog2(LOST_SLOTS);
  localparam int POPCOUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int WORD_LSB = 2;
  localparam int PAIR_INDEX_W = $clog2(NUM_PAIRS);

  typedef logic [COUNTER_W-1:0] counter_t;

  // BUILD CHECKS
  if (NUM_CHANNELS < 1 || NUM_CHANNELS > NUM_CHANNELS_MAX) begin : g_bad_channels
    $error("tw_apb_regs: NUM_CHANNELS must be 1 to %0d", NUM_CHANNELS_MAX);
  end
  if (NUM_TAPS < 1 || NUM_TAPS > NUM_TAPS_MAX) begin : g_bad_taps
    $error("tw_apb_regs: NUM_TAPS must be 1 to %0d", NUM_TAPS_MAX);
  end

  // CONFIGURATION SETS
  typedef struct packed {
    logic [NUM_CHANNELS_MAX-1:0] ch_en;
    readout_e readout;
    edge_mode_e edge_mode;
    res_e res;
    logic [TOT_CYC_W-1:0] tot_max;
    logic [CODE_W-1:0] tdl_span;
    walk_sel_t walk;
  } apply_set_t;

  typedef struct packed {
    logic [TRIG_LAT_W-1:0] trig_lat;
    logic [TRIG_WIN_W-1:0] trig_win;
    cal_mode_e cal_mode;
    logic [HITS_LOG2_W-1:0] hits_log2;
    logic [15:0] cal_timeout;
    logic idle_gate;
    logic [15:0] idle_cycles;
  } frame_set_t;

  localparam apply_set_t APPLY_SET_RESET = '{
      ch_en: '0,
      readout: READOUT_TRIGGERLESS,
      edge_mode: EMODE_LEAD,
      res: RES_FULL,
      tot_max: TOT_MAX_RESET,
      tdl_span: TDL_SPAN_RESET,
      walk: '0
  };

  localparam frame_set_t FRAME_SET_RESET = '{
      trig_lat: TRIG_LAT_RESET,
      trig_win: TRIG_WIN_RESET,
      cal_mode: CAL_CONTINUOUS,
      hits_log2: HITS_LOG2_RESET,
      cal_timeout: CAL_TIMEOUT_RESET,
      idle_gate: 1'b0,
      idle_cycles: IDLE_CYCLES_RESET
  };

  localparam logic [NUM_CHANNELS_MAX-1:0] CHANNEL_MASK = NUM_CHANNELS_MAX'({NUM_CHANNELS{1'b1}});

  // REGISTER SELECT
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_PARAMS,
    SEL_CH_EN_LO,
    SEL_CH_EN_HI,
    SEL_MODE,
    SEL_TOT_MAX,
    SEL_TDL_SPAN,
    SEL_APPLY,
    SEL_TRIG_LAT,
    SEL_TRIG_WIN,
    SEL_CAL_CTRL,
    SEL_CAL_TIMEOUT,
    SEL_PWR_CTRL,
    SEL_FRAME_LO,
    SEL_FRAME_HI,
    SEL_CAL_STAT,
    SEL_GATED_LO,
    SEL_GATED_HI,
    SEL_ENC_ERR,
    SEL_TRIG_COUNT,
    SEL_TRIG_LOST,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_STAT_LOST,
    SEL_COINC_CTRL,
    SEL_COINC_COUNT,
    SEL_COINC_PAIR,
    SEL_WALK_CTRL0,
    SEL_WALK_CTRL1,
    SEL_WALK_ADDR,
    SEL_WALK_DATA,
    SEL_WALK_STAT,
    SEL_CLUSTER_CTRL,
    SEL_CLUSTER_BREAK_LO,
    SEL_CLUSTER_BREAK_HI,
    SEL_CLUSTER_COUNT,
    SEL_CLUSTER_MISSED
  } reg_sel_e;

  function automatic reg_sel_e decode(input logic [ADDR_W-1:0] address);
    if (address >= ADDR_STAT_LOST && address < ADDR_STAT_LOST + ADDR_W'(4 * LOST_SLOTS)) begin
      return SEL_STAT_LOST;
    end
    if (address >= ADDR_COINC_PAIR && address < ADDR_COINC_PAIR + ADDR_W'(4 * NUM_PAIRS)) begin
      return SEL_COINC_PAIR;
    end
    case (address)
      ADDR_ID: return SEL_ID;
      ADDR_PARAMS: return SEL_PARAMS;
      ADDR_CH_EN_LO: return SEL_CH_EN_LO;
      ADDR_CH_EN_HI: return SEL_CH_EN_HI;
      ADDR_MODE: return SEL_MODE;
      ADDR_TOT_MAX: return SEL_TOT_MAX;
      ADDR_TDL_SPAN: return SEL_TDL_SPAN;
      ADDR_APPLY: return SEL_APPLY;
      ADDR_TRIG_LAT: return SEL_TRIG_LAT;
      ADDR_TRIG_WIN: return SEL_TRIG_WIN;
      ADDR_CAL_CTRL: return SEL_CAL_CTRL;
      ADDR_CAL_TIMEOUT: return SEL_CAL_TIMEOUT;
      ADDR_PWR_CTRL: return SEL_PWR_CTRL;
      ADDR_FRAME_LO: return SEL_FRAME_LO;
      ADDR_FRAME_HI: return SEL_FRAME_HI;
      ADDR_CAL_STAT: return SEL_CAL_STAT;
      ADDR_GATED_LO: return SEL_GATED_LO;
      ADDR_GATED_HI: return SEL_GATED_HI;
      ADDR_ENC_ERR: return SEL_ENC_ERR;
      ADDR_TRIG_COUNT: return SEL_TRIG_COUNT;
      ADDR_TRIG_LOST: return SEL_TRIG_LOST;
      ADDR_IRQ_STATUS: return SEL_IRQ_STATUS;
      ADDR_IRQ_ENABLE: return SEL_IRQ_ENABLE;
      ADDR_COINC_CTRL: return SEL_COINC_CTRL;
      ADDR_COINC_COUNT: return SEL_COINC_COUNT;
      ADDR_WALK_CTRL0: return SEL_WALK_CTRL0;
      ADDR_WALK_CTRL1: return SEL_WALK_CTRL1;
      ADDR_WALK_ADDR: return SEL_WALK_ADDR;
      ADDR_WALK_DATA: return SEL_WALK_DATA;
      ADDR_WALK_STAT: return SEL_WALK_STAT;
      ADDR_CLUSTER_CTRL: return SEL_CLUSTER_CTRL;
      ADDR_CLUSTER_BREAK_LO: return SEL_CLUSTER_BREAK_LO;
      ADDR_CLUSTER_BREAK_HI: return SEL_CLUSTER_BREAK_HI;
      ADDR_CLUSTER_COUNT: return SEL_CLUSTER_COUNT;
      ADDR_CLUSTER_MISSED: return SEL_CLUSTER_MISSED;
      default: return SEL_NONE;
    endcase
  endfunction

  function automatic logic read_only(input logic [ADDR_W-1:0] address);
    return address inside {ADDR_ID, ADDR_PARAMS, ADDR_FRAME_LO, ADDR_FRAME_HI, ADDR_CAL_STAT,
                           ADDR_GATED_LO, ADDR_GATED_HI, ADDR_TRIG_COUNT, ADDR_WALK_STAT};
  endfunction

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] new_value,
                                              input logic [DATA_W/8-1:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < DATA_W / 8; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  // TIME-WALK ADDRESS
  localparam int WALK_CHAN_W = WALK_ADDR_W - WALK_SEGMENT_W;

  typedef struct packed {
    logic bank;
    logic [CHAN_W-1:0] channel;
    logic [WALK_SEGMENT_W-1:0] segment;
  } walk_addr_t;

  walk_addr_t walk_addr_r;
  logic walk_data_refused;

  // A bank that is busy belongs to the hits, and a channel outside the build
  // has no words.
  assign walk_data_refused = i_walk_busy[walk_addr_r.bank]
      || (32'(walk_addr_r.channel) >= NUM_CHANNELS);

  // APB ACCESS
  // Writes are ready in the first access cycle. Reads wait one cycle, in
  // which the read mux is registered. A WALK_DATA read waits one more for
  // the table RAM.
  //
  // The setup cycle registers everything that the access cycle acts on: the
  // select, the kind of transfer, and a write's data and strobes, which APB4
  // holds from setup to the end of the access. A write then takes effect at
  // the end of its access cycle as before, but its enables and data come
  // from flops, so no APB input reaches a counter, a register's enable or a
  // clock gate in the access cycle.
  reg_sel_e access_sel;
  logic access_error;
  logic walk_error;
  logic walk_error_r;
  reg_sel_e sel_r;
  logic [LOST_INDEX_W-1:0] lost_index_r;
  logic pready_r;
  logic pslverr_r;
  logic pready_nxt;
  logic after_reset_r;
  logic setup_cycle;
  logic access_cycle;
  logic in_access_r;
  logic write_fire;
  logic read_stage;
  logic walk_read_issue;
  logic walk_read_wait_r;
  logic setup_read_r;
  logic setup_write_r;
  logic [DATA_W-1:0] wdata_r;
  logic [DATA_W/8-1:0] wstrb_r;

  logic [ADDR_W-1:0] word_address;

  assign word_address = {i_paddr[ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign access_sel = decode(word_address);

  // The bank state of the setup cycle decides a time-walk access, so a read
  // keeps that decision through its wait states. The busy test takes its own
  // address matches rather than the decoded select, to stay off the decode's
  // path into sel_r and pslverr_r.
  always_comb begin
    walk_error = (word_address == ADDR_WALK_DATA && walk_data_refused)
        || (i_pwrite && word_address == ADDR_WALK_CTRL0 && i_walk_busy[0])
        || (i_pwrite && word_address == ADDR_WALK_CTRL1 && i_walk_busy[1]);
  end

  // The refusals of a known register are tested on the address beside the
  // decode, so that the decode's path into sel_r passes only the final
  // select. An unknown address already decodes to SEL_NONE.
  logic access_refused;

  always_comb begin
    logic [LOST_INDEX_W-1:0] lost_index;
    logic lost_address;
    lost_index = i_paddr[WORD_LSB+:LOST_INDEX_W];
    lost_address = (word_address >= ADDR_STAT_LOST)
        && (word_address < ADDR_STAT_LOST + ADDR_W'(4 * LOST_SLOTS));
    access_refused = (i_paddr[WORD_LSB-1:0] != '0)
        || (lost_address && 32'(lost_index) >= NUM_CHANNELS)
        || (i_pwrite && read_only(word_address)) || (in_access_r ? walk_error_r : walk_error);
  end

  assign access_error = (access_sel == SEL_NONE) || access_refused;

  // First cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) after_reset_r <= 1'b1;
    else after_reset_r <= 1'b0;
  end

  // An access phase in the first cycle after reset had its setup in reset,
  // or lost its access cycle to reset, so that cycle is taken as its setup
  // and the access is served in full from the next one. A time-walk access
  // is then decided by the clearing pass, which has started.
  assign setup_cycle  = i_psel && (!i_penable || after_reset_r);
  assign access_cycle = i_psel && i_penable && !after_reset_r;

  // The access phase from registered state: the cycle after a setup cycle,
  // and every cycle after an access cycle without o_pready. With PSEL it
  // equals access_cycle, and it selects the time-walk decision, so neither
  // PENABLE nor the first-cycle flag steers the address path into sel_r
  // and pslverr_r.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_access_r <= 1'b0;
    else in_access_r <= setup_cycle || (access_cycle && !pready_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) walk_error_r <= 1'b0;
    else if (setup_cycle) walk_error_r <= walk_error;
  end

  // An access cycle follows every setup cycle, so the first access cycle of
  // a read or write is the cycle after its setup. A read's wait states are
  // that cycle and, for WALK_DATA, the cycle of the RAM read after it.
  assign walk_read_issue = setup_read_r && (sel_r == SEL_WALK_DATA);
  assign pready_nxt = (setup_cycle && i_pwrite) || (access_cycle && !pready_r && !walk_read_issue);
  assign read_stage = setup_read_r || walk_read_wait_r;
  assign write_fire = setup_write_r && !pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      walk_read_wait_r <= 1'b0;
      setup_read_r <= 1'b0;
      setup_write_r <= 1'b0;
    end else begin
      pready_r  <= pready_nxt;
      pslverr_r <= pready_nxt && access_error;
      walk_read_wait_r <= walk_read_issue;
      setup_read_r <= setup_cycle && !i_pwrite;
      setup_write_r <= setup_cycle && i_pwrite;
    end
  end

  // Write data and strobes of the setup cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_r <= '0;
      wstrb_r <= '0;
    end else if (setup_cycle && i_pwrite) begin
      wdata_r <= i_pwdata;
      wstrb_r <= i_pstrb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= SEL_NONE;
      lost_index_r <= '0;
    end else if (i_psel && !pready_r) begin
      sel_r <= access_refused ? SEL_NONE : access_sel;
      lost_index_r <= i_paddr[WORD_LSB+:LOST_INDEX_W];
    end
  end

  reg_sel_e write_sel;

  assign write_sel = write_fire ? sel_r : SEL_NONE;

  // WRITTEN CONFIGURATION
  apply_set_t shadow_r;
  apply_set_t shadow_nxt;
  frame_set_t written_r;
  frame_set_t written_nxt;
  logic [NUM_CHANNELS_MAX-1:0] ch_en_merged;
  logic [DATA_W-1:0] mode_word;
  logic [DATA_W-1:0] cal_ctrl_word;
  logic [DATA_W-1:0] pwr_ctrl_word;
  logic [DATA_W-1:0] merged_word;

  always_comb begin
    mode_word = '0;
    mode_word[MODE_READOUT_BIT] = shadow_r.readout;
    mode_word[MODE_EDGES_LSB+:2] = shadow_r.edge_mode;
    mode_word[MODE_RES_BIT] = shadow_r.res;
    mode_word[MODE_WALK_BIT] = shadow_r.walk.walk;
    mode_word[MODE_WALK_BANK_BIT] = shadow_r.walk.bank;
    cal_ctrl_word = '0;
    cal_ctrl_word[CAL_MODE_LSB+:2] = written_r.cal_mode;
    cal_ctrl_word[CAL_HITS_LOG2_LSB+:HITS_LOG2_W] = written_r.hits_log2;
    pwr_ctrl_word = '0;
    pwr_ctrl_word[PWR_IDLE_GATE_BIT] = written_r.idle_gate;
    pwr_ctrl_word[PWR_IDLE_CYCLES_LSB+:16] = written_r.idle_cycles;
  end

  // Reserved edge and calibration modes (3) are stored as the reset mode.
  always_comb begin
    logic [8:0] span;
    logic [HITS_LOG2_W-1:0] hits_log2;
    span = '0;
    hits_log2 = '0;
    shadow_nxt = shadow_r;
    written_nxt = written_r;
    ch_en_merged = shadow_r.ch_en;
    merged_word = '0;
    case (sel_r)
      SEL_CH_EN_LO: begin
        ch_en_merged[31:0] = merge(shadow_r.ch_en[31:0], wdata_r, wstrb_r);
      end
      SEL_CH_EN_HI: begin
        ch_en_merged[63:32] = merge(shadow_r.ch_en[63:32], wdata_r, wstrb_r);
      end
      SEL_MODE: begin
        merged_word = merge(mode_word, wdata_r, wstrb_r);
        shadow_nxt.readout = readout_e'(merged_word[MODE_READOUT_BIT]);
        shadow_nxt.edge_mode = (merged_word[MODE_EDGES_LSB+:2] == 2'd3) ? EMODE_LEAD
            : edge_mode_e'(merged_word[MODE_EDGES_LSB+:2]);
        shadow_nxt.res = res_e'(merged_word[MODE_RES_BIT]);
        shadow_nxt.walk.walk = merged_word[MODE_WALK_BIT];
        shadow_nxt.walk.bank = merged_word[MODE_WALK_BANK_BIT];
      end
      SEL_TOT_MAX: begin
        merged_word = merge(32'(shadow_r.tot_max), wdata_r, wstrb_r);
        shadow_nxt.tot_max = merged_word[TOT_CYC_W-1:0];
      end
      SEL_TDL_SPAN: begin
        merged_word = merge(32'(shadow_r.tdl_span), wdata_r, wstrb_r);
        span = merged_word[8:0];
        if (span < 9'(SPAN_MIN)) begin
          span = 9'(SPAN_MIN);
        end else if (span > 9'(SPAN_MAX)) begin
          span = 9'(SPAN_MAX);
        end
        shadow_nxt.tdl_span = span;
      end
      SEL_TRIG_LAT: begin
        merged_word = merge(32'(written_r.trig_lat), wdata_r, wstrb_r);
        written_nxt.trig_lat = merged_word[TRIG_LAT_W-1:0];
      end
      SEL_TRIG_WIN: begin
        merged_word = merge(32'(written_r.trig_win), wdata_r, wstrb_r);
        written_nxt.trig_win = merged_word[TRIG_WIN_W-1:0];
      end
      SEL_CAL_CTRL: begin
        merged_word = merge(cal_ctrl_word, wdata_r, wstrb_r);
        written_nxt.cal_mode = (merged_word[CAL_MODE_LSB+:2] == 2'd3) ? CAL_CONTINUOUS
            : cal_mode_e'(merged_word[CAL_MODE_LSB+:2]);
        hits_log2 = merged_word[CAL_HITS_LOG2_LSB+:HITS_LOG2_W];
        if (hits_log2 < HITS_LOG2_W'(HITS_LOG2_MIN)) begin
          hits_log2 = HITS_LOG2_W'(HITS_LOG2_MIN);
        end else if (hits_log2 > HITS_LOG2_W'(HITS_LOG2_MAX)) begin
          hits_log2 = HITS_LOG2_W'(HITS_LOG2_MAX);
        end
        written_nxt.hits_log2 = hits_log2;
      end
      SEL_CAL_TIMEOUT: begin
        merged_word = merge(32'(written_r.cal_timeout), wdata_r, wstrb_r);
        written_nxt.cal_timeout = merged_word[15:0];
      end
      SEL_PWR_CTRL: begin
        merged_word = merge(pwr_ctrl_word, wdata_r, wstrb_r);
        written_nxt.idle_gate = merged_word[PWR_IDLE_GATE_BIT];
        written_nxt.idle_cycles = merged_word[PWR_IDLE_CYCLES_LSB+:16];
      end
      default: ;
    endcase
    shadow_nxt.ch_en = ch_en_merged & CHANNEL_MASK;
  end

  logic shadow_load;
  logic written_load;

  assign shadow_load = (write_sel inside {SEL_CH_EN_LO, SEL_CH_EN_HI, SEL_MODE,
                                                    SEL_TOT_MAX, SEL_TDL_SPAN});
  assign written_load = (write_sel inside {SEL_TRIG_LAT, SEL_TRIG_WIN, SEL_CAL_CTRL,
                                                     SEL_CAL_TIMEOUT, SEL_PWR_CTRL});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= APPLY_SET_RESET;
    end else if (shadow_load) begin
      shadow_r <= shadow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= FRAME_SET_RESET;
    end else if (written_load) begin
      written_r <= written_nxt;
    end
  end

  // COINCIDENCE CONFIGURATION
  // The pairs share the word index with STAT_LOST. The active copy loads
  // only at a boundary after a write.
  coinc_cfg_t coinc_written_r;
  coinc_cfg_t coinc_written_nxt;
  coinc_cfg_t coinc_active_r;
  logic coinc_pending_r;
  logic coinc_load;
  logic [DATA_W-1:0] coinc_ctrl_word;
  logic [DATA_W-1:0] coinc_pair_word;
  logic [PAIR_INDEX_W-1:0] pair_index;

  localparam coinc_cfg_t COINC_RESET = '{
      source: SOURCE_EXTERNAL,
      window: '0,
      holdoff: HOLDOFF_RESET,
      pair: '0
  };

  assign pair_index = lost_index_r[PAIR_INDEX_W-1:0];

  always_comb begin
    coinc_ctrl_word = '0;
    coinc_ctrl_word[COINC_SOURCE_LSB+:2] = coinc_written_r.source;
    coinc_ctrl_word[COINC_WINDOW_LSB+:WINDOW_W] = coinc_written_r.window;
    coinc_ctrl_word[COINC_HOLDOFF_LSB+:HOLDOFF_W] = coinc_written_r.holdoff;
    coinc_pair_word = '0;
    coinc_pair_word[PAIR_A_LSB+:CHAN_W] = coinc_written_r.pair[pair_index].channel_a;
    coinc_pair_word[PAIR_B_LSB+:CHAN_W] = coinc_written_r.pair[pair_index].channel_b;
    coinc_pair_word[PAIR_ENABLE_BIT] = coinc_written_r.pair[pair_index].enable;
  end

  // The reserved source (3) is stored as EXTERNAL.
  always_comb begin
    logic [DATA_W-1:0] word;
    logic [HOLDOFF_W-1:0] holdoff;
    coinc_written_nxt = coinc_written_r;
    word = '0;
    holdoff = '0;
    if (sel_r == SEL_COINC_CTRL) begin
      word = merge(coinc_ctrl_word, wdata_r, wstrb_r);
      coinc_written_nxt.source = (word[COINC_SOURCE_LSB+:2] == 2'd3) ? SOURCE_EXTERNAL
          : source_e'(word[COINC_SOURCE_LSB+:2]);
      coinc_written_nxt.window = word[COINC_WINDOW_LSB+:WINDOW_W];
      holdoff = word[COINC_HOLDOFF_LSB+:HOLDOFF_W];
      coinc_written_nxt.holdoff = (holdoff < HOLDOFF_W'(HOLDOFF_MIN)) ? HOLDOFF_W'(HOLDOFF_MIN)
          : holdoff;
    end else if (sel_r == SEL_COINC_PAIR) begin
      word = merge(coinc_pair_word, wdata_r, wstrb_r);
      coinc_written_nxt.pair[pair_index].channel_a = word[PAIR_A_LSB+:CHAN_W];
      coinc_written_nxt.pair[pair_index].channel_b = word[PAIR_B_LSB+:CHAN_W];
      coinc_written_nxt.pair[pair_index].enable = word[PAIR_ENABLE_BIT];
    end
  end

  assign coinc_load = (write_sel inside {SEL_COINC_CTRL, SEL_COINC_PAIR});

  // Coincidence clock gate
  // Every coincidence register, COINC_COUNT included, is clocked through one
  // gate that opens on a write, at the boundary that applies it and on a
  // counted coincidence. Synthesis alone leaves the one-bit fields of the
  // pair words on the free clock, and its own gates toggle every cycle.
  logic coinc_clk;
  logic coinc_clk_enable;

  assign coinc_clk_enable = coinc_load || (i_frame_last && coinc_pending_r)
      || (write_sel == SEL_COINC_COUNT) || i_coinc_found;

  tw_clock_gate u_coinc_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (coinc_clk_enable),
      .o_clk      (coinc_clk)
  );

  always_ff @(posedge coinc_clk) begin
    if (!i_rst_n) begin
      coinc_written_r <= COINC_RESET;
    end else if (coinc_load) begin
      coinc_written_r <= coinc_written_nxt;
    end
  end

  always_ff @(posedge coinc_clk) begin
    if (!i_rst_n) begin
      coinc_pending_r <= 1'b0;
    end else if (coinc_load) begin
      coinc_pending_r <= 1'b1;
    end else if (i_frame_last && coinc_pending_r) begin
      coinc_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge coinc_clk) begin
    if (!i_rst_n) begin
      coinc_active_r <= COINC_RESET;
    end else if (i_frame_last && coinc_pending_r) begin
      coinc_active_r <= coinc_written_r;
    end
  end

  assign o_coinc_cfg = coinc_active_r;

  // CLUSTER CONFIGURATION
  cluster_cfg_t cluster_written_r;
  cluster_cfg_t cluster_written_nxt;
  cluster_cfg_t cluster_active_r;
  logic cluster_pending_r;
  logic cluster_load;
  logic cluster_boundary;
  logic cluster_count_clear;
  logic cluster_missed_clear;
  logic [DATA_W-1:0] cluster_ctrl_word;

  localparam cluster_cfg_t CLUSTER_RESET = '{enable: 1'b0, window: '0, breaks: '0};

  always_comb begin
    cluster_ctrl_word = '0;
    cluster_ctrl_word[CLUSTER_ENABLE_BIT] = cluster_written_r.enable;
    cluster_ctrl_word[CLUSTER_WINDOW_LSB+:CLUSTER_WINDOW_W] = cluster_written_r.window;
  end

  always_comb begin
    logic [DATA_W-1:0] word;
    cluster_written_nxt = cluster_written_r;
    word = '0;
    case (sel_r)
      SEL_CLUSTER_CTRL: begin
        word = merge(cluster_ctrl_word, wdata_r, wstrb_r);
        cluster_written_nxt.enable = word[CLUSTER_ENABLE_BIT];
        cluster_written_nxt.window = word[CLUSTER_WINDOW_LSB+:CLUSTER_WINDOW_W];
      end
      SEL_CLUSTER_BREAK_LO: begin
        cluster_written_nxt.breaks[31:0] = merge(cluster_written_r.breaks[31:0], wdata_r, wstrb_r);
      end
      SEL_CLUSTER_BREAK_HI: begin
        cluster_written_nxt.breaks[63:32] = merge(cluster_written_r.breaks[63:32], wdata_r,
                                                  wstrb_r);
      end
      default: ;
    endcase
  end

  assign cluster_load = (write_sel inside {SEL_CLUSTER_CTRL, SEL_CLUSTER_BREAK_LO,
                                           SEL_CLUSTER_BREAK_HI});
  assign cluster_boundary = i_frame_last && cluster_pending_r;
  assign cluster_count_clear = (write_sel == SEL_CLUSTER_COUNT);
  assign cluster_missed_clear = (write_sel == SEL_CLUSTER_MISSED);

  // Cluster clock gate
  // The cluster registers and both cluster counters share one gate, which
  // opens on a write, at the boundary that applies it and on a counted
  // cluster.
  logic cluster_clk;
  logic cluster_clk_enable;

  assign cluster_clk_enable = cluster_load || cluster_boundary || cluster_count_clear
      || cluster_missed_clear || (i_cluster_formed != '0) || (i_cluster_missed != '0);

  tw_clock_gate u_cluster_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (cluster_clk_enable),
      .o_clk      (cluster_clk)
  );

  always_ff @(posedge cluster_clk) begin
    if (!i_rst_n) begin
      cluster_written_r <= CLUSTER_RESET;
    end else if (cluster_load) begin
      cluster_written_r <= cluster_written_nxt;
    end
  end

  always_ff @(posedge cluster_clk) begin
    if (!i_rst_n) begin
      cluster_pending_r <= 1'b0;
    end else if (cluster_load) begin
      cluster_pending_r <= 1'b1;
    end else if (cluster_boundary) begin
      cluster_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge cluster_clk) begin
    if (!i_rst_n) begin
      cluster_active_r <= CLUSTER_RESET;
    end else if (cluster_boundary) begin
      cluster_active_r <= cluster_written_r;
    end
  end

  assign o_cluster_cfg = cluster_active_r;

  // APPLY AND FRAME BOUNDARY
  // A write in the i_frame_last cycle lands at the boundary edge itself, so
  // the active copy still takes the old value there and the new one a frame
  // later.
  apply_set_t pending_r;
  apply_set_t active_apply_r;
  frame_set_t active_frame_r;
  logic apply_pending_r;
  logic apply_write;
  logic apply_take;

  assign apply_write = (write_sel == SEL_APPLY) && wstrb_r[0] && wdata_r[0];

  // A readout change takes a place in the readout queue at the boundary.
  // Without a free place the whole set waits, so that it stays consistent.
  assign apply_take = i_frame_last && apply_pending_r &&
      ((pending_r.readout == active_apply_r.readout) || i_switch_room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= APPLY_SET_RESET;
    end else if (apply_write) begin
      pending_r <= shadow_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_pending_r <= 1'b0;
    end else if (apply_write) begin
      apply_pending_r <= 1'b1;
    end else if (apply_take) begin
      apply_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_apply_r <= APPLY_SET_RESET;
    end else if (apply_take) begin
      active_apply_r <= pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_frame_r <= FRAME_SET_RESET;
    end else if (i_frame_last) begin
      active_frame_r <= written_r;
    end
  end

  // CONFIGURATION CHANGE
  // The frame set loads at every boundary, so a flag of its own records a
  // write since the last one. A write to a register of any set counts as a
  // change, also when it leaves the value as it was.
  logic frame_pending_r;
  logic cfg_change_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_pending_r <= 1'b0;
    end else if (written_load) begin
      frame_pending_r <= 1'b1;
    end else if (i_frame_last) begin
      frame_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_change_r <= 1'b0;
    end else begin
      cfg_change_r <= i_frame_last
          && (apply_take || frame_pending_r || coinc_pending_r || cluster_pending_r);
    end
  end

  assign o_cfg_change = cfg_change_r;

  always_comb begin
    o_cfg.ch_en = active_apply_r.ch_en;
    o_cfg.readout = active_apply_r.readout;
    o_cfg.edge_mode = active_apply_r.edge_mode;
    o_cfg.res = active_apply_r.res;
    o_cfg.tot_max = active_apply_r.tot_max;
    o_cfg.tdl_span = active_apply_r.tdl_span;
    o_cfg.trig_lat = active_frame_r.trig_lat;
    o_cfg.trig_win = active_frame_r.trig_win;
    o_cfg.cal_mode = active_frame_r.cal_mode;
    o_cfg.hits_log2 = active_frame_r.hits_log2;
    o_cfg.cal_timeout = active_frame_r.cal_timeout;
    o_cfg.idle_gate = active_frame_r.idle_gate;
    o_cfg.idle_cycles = active_frame_r.idle_cycles;
    o_cfg.walk = active_apply_r.walk;
  end

  // TIME-WALK BANKS
  // WALK_CTRL stays in flops beside the unit. Its shift is stored clamped,
  // which the unit's segment select relies on.
  localparam walk_ctrl_t WALK_CTRL_RESET = '{base: '0, shift: WALK_SHIFT_RESET};

  walk_ctrl_t [WALK_BANKS-1:0] walk_ctrl_r;
  logic [WALK_BANKS-1:0][DATA_W-1:0] walk_ctrl_word;

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_walk_ctrl
    reg_sel_e own_sel;
    walk_ctrl_t ctrl_nxt;

    assign own_sel = (bank == 0) ? SEL_WALK_CTRL0 : SEL_WALK_CTRL1;

    always_comb begin
      walk_ctrl_word[bank] = '0;
      walk_ctrl_word[bank][WALK_BASE_LSB+:WALK_BASE_W] = walk_ctrl_r[bank].base;
      walk_ctrl_word[bank][WALK_SHIFT_LSB+:WALK_SHIFT_W] = walk_ctrl_r[bank].shift;
    end

    always_comb begin
      // verilator lint_off UNUSEDSIGNAL
      logic [DATA_W-1:0] word;  // only the two fields are kept
      // verilator lint_on UNUSEDSIGNAL
      logic [WALK_SHIFT_W-1:0] shift;
      word = merge(walk_ctrl_word[bank], wdata_r, wstrb_r);
      shift = word[WALK_SHIFT_LSB+:WALK_SHIFT_W];
      if (shift < WALK_SHIFT_W'(WALK_SHIFT_MIN)) shift = WALK_SHIFT_W'(WALK_SHIFT_MIN);
      else if (shift > WALK_SHIFT_W'(WALK_SHIFT_MAX)) shift = WALK_SHIFT_W'(WALK_SHIFT_MAX);
      ctrl_nxt.base = word[WALK_BASE_LSB+:WALK_BASE_W];
      ctrl_nxt.shift = shift;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        walk_ctrl_r[bank] <= WALK_CTRL_RESET;
      end else if (write_sel == own_sel) begin
        walk_ctrl_r[bank] <= ctrl_nxt;
      end
    end
  end

  assign o_walk_ctrl = walk_ctrl_r;

  // Table access through WALK_ADDR and WALK_DATA
  logic [DATA_W-1:0] walk_addr_word;
  logic walk_write;
  logic walk_step;
  walk_addr_t walk_addr_nxt;

  always_comb begin
    walk_addr_word = '0;
    walk_addr_word[WALK_ADDR_SEGMENT_LSB+:WALK_SEGMENT_W] = walk_addr_r.segment;
    walk_addr_word[WALK_ADDR_CHANNEL_LSB+:CHAN_W] = walk_addr_r.channel;
    walk_addr_word[WALK_ADDR_BANK_BIT] = walk_addr_r.bank;
  end

  assign walk_write = (write_sel == SEL_WALK_DATA);
  assign walk_step = walk_write || walk_read_issue;

  always_comb begin
    logic [DATA_W-1:0] word;
    word = merge(walk_addr_word, wdata_r, wstrb_r);
    walk_addr_nxt = walk_addr_r;
    if (write_sel == SEL_WALK_ADDR) begin
      walk_addr_nxt.segment = word[WALK_ADDR_SEGMENT_LSB+:WALK_SEGMENT_W];
      walk_addr_nxt.channel = word[WALK_ADDR_CHANNEL_LSB+:CHAN_W];
      walk_addr_nxt.bank = word[WALK_ADDR_BANK_BIT];
    end else if (walk_step) begin
      walk_addr_nxt.segment = walk_addr_r.segment + 1'b1;
      if (walk_addr_r.segment == '1) begin
        walk_addr_nxt.channel = (32'(walk_addr_r.channel) == NUM_CHANNELS - 1) ? '0
            : walk_addr_r.channel + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_addr_r <= '0;
    end else if (walk_step || write_sel == SEL_WALK_ADDR) begin
      walk_addr_r <= walk_addr_nxt;
    end
  end

  // A write goes to the RAM in its access cycle, a read one cycle after its
  // setup was decided. Neither meets a hit, because the bank is free.
  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      o_walk_en[bank] = walk_step && (walk_addr_r.bank == 1'(bank));
      o_walk_we[bank] = walk_write;
      o_walk_addr[bank] = {walk_addr_r.channel[WALK_CHAN_W-1:0], walk_addr_r.segment};
      o_walk_wdata[bank].offset = wdata_r[WALK_DATA_OFFSET_LSB+:WALK_OFFSET_W];
      o_walk_wdata[bank].slope = wdata_r[WALK_DATA_SLOPE_LSB+:WALK_SLOPE_W];
    end
  end

  logic [DATA_W-1:0] walk_data_word;
  logic [DATA_W-1:0] walk_stat_word;

  always_comb begin
    walk_seg_t segment;
    segment = i_walk_rdata[walk_addr_r.bank];
    walk_data_word = '0;
    walk_data_word[WALK_DATA_OFFSET_LSB+:WALK_OFFSET_W] = segment.offset;
    walk_data_word[WALK_DATA_SLOPE_LSB+:WALK_SLOPE_W] = segment.slope;
    walk_stat_word = '0;
    walk_stat_word[WALK_STAT_BUSY_LSB+:WALK_BANKS] = i_walk_busy;
    walk_stat_word[WALK_STAT_CLEARING_BIT] = i_walk_clearing;
  end

  // EVENT INPUT REGISTERS
  // Every counter adds a registered increment. A clearing write drops the
  // increments still in flight from earlier cycles and keeps those of its
  // own cycle. The lost-hit increments arrive registered, because the top
  // registers them once for this block and the loss sum.
  logic [NUM_CHANNELS-1:0] enc_err_r;
  logic [POPCOUNT_W-1:0] enc_err_sum_r;
  logic trig_seen_r;
  logic trig_lost_r;
  logic cal_abandon_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_err_r <= '0;
    end else if (i_enc_err != '0 || enc_err_r != '0) begin
      enc_err_r <= i_enc_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_seen_r   <= 1'b0;
      trig_lost_r   <= 1'b0;
      cal_abandon_r <= 1'b0;
    end else begin
      trig_seen_r   <= i_trig_seen;
      trig_lost_r   <= i_trig_lost;
      cal_abandon_r <= i_cal_abandon;
    end
  end

  // Encoder error popcount, its own stage
  logic [POPCOUNT_W-1:0] enc_err_sum;
  logic enc_err_clear;

  always_comb begin
    enc_err_sum = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      enc_err_sum += POPCOUNT_W'(enc_err_r[ch]);
    end
  end

  assign enc_err_clear = (write_sel == SEL_ENC_ERR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_err_sum_r <= '0;
    end else if (enc_err_clear) begin
      enc_err_sum_r <= '0;
    end else if (enc_err_sum != '0 || enc_err_sum_r != '0) begin
      enc_err_sum_r <= enc_err_sum;
    end
  end

  // STATUS COUNTERS
  localparam int CLUSTER_STEP_W = $bits(i_cluster_formed);
  localparam int EVENT_STEP_W = (POPCOUNT_W > LOST_W) ? POPCOUNT_W : LOST_W;
  // widest increment
  localparam int STEP_W = (EVENT_STEP_W > CLUSTER_STEP_W) ? EVENT_STEP_W : CLUSTER_STEP_W;

  // The carry of the low bits selects the high bits or their increment,
  // which depends on the count alone, and the overflow is that carry with an
  // AND of the high bits. A full-width adder after the late increment missed
  // the clock.
  localparam int HIGH_W = COUNTER_W - STEP_W;

  function automatic counter_t saturating_add(input counter_t count, input logic [STEP_W-1:0] step);
    logic [STEP_W:0] low_sum;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_next;
    low_sum   = {1'b0, count[STEP_W-1:0]} + {1'b0, step};
    high      = count[COUNTER_W-1:STEP_W];
    high_next = high + 1'b1;
    if (!low_sum[STEP_W]) return {high, low_sum[STEP_W-1:0]};
    if (&high) return '1;
    return {high_next, low_sum[STEP_W-1:0]};
  endfunction

  counter_t [NUM_CHANNELS-1:0] lost_count_r;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_lost_count
    logic clear;
    assign clear = (write_sel == SEL_STAT_LOST) && lost_index_r == LOST_INDEX_W'(ch);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lost_count_r[ch] <= '0;
      end else if (clear) begin
        lost_count_r[ch] <= '0;
      end else if (i_lost_inc[ch] != '0) begin
        lost_count_r[ch] <= saturating_add(lost_count_r[ch], STEP_W'(i_lost_inc[ch]));
      end
    end
  end

  counter_t enc_err_count_r;
  counter_t trig_count_r;
  counter_t trig_lost_count_r;
  counter_t coinc_count_r;
  logic [ABANDON_W-1:0] abandon_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_err_count_r <= '0;
    end else if (enc_err_clear) begin
      enc_err_count_r <= '0;
    end else if (enc_err_sum_r != '0) begin
      enc_err_count_r <= saturating_add(enc_err_count_r, STEP_W'(enc_err_sum_r));
    end
  end

  // Synthesis can fold the trigger into the increment and leave the count on
  // the free clock, so the count has a gate of its own.
  logic trig_count_clk;

  tw_clock_gate u_trig_count_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (trig_seen_r),
      .o_clk      (trig_count_clk)
  );

  always_ff @(posedge trig_count_clk) begin
    if (!i_rst_n) begin
      trig_count_r <= '0;
    end else if (trig_seen_r) begin
      trig_count_r <= trig_count_r + counter_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_lost_count_r <= '0;
    end else if ((write_sel == SEL_TRIG_LOST)) begin
      trig_lost_count_r <= '0;
    end else if (trig_lost_r) begin
      trig_lost_count_r <= saturating_add(trig_lost_count_r, STEP_W'(1));
    end
  end

  // The coincidence flag arrives registered from its unit.
  always_ff @(posedge coinc_clk) begin
    if (!i_rst_n) begin
      coinc_count_r <= '0;
    end else if ((write_sel == SEL_COINC_COUNT)) begin
      coinc_count_r <= '0;
    end else if (i_coinc_found) begin
      coinc_count_r <= saturating_add(coinc_count_r, STEP_W'(1));
    end
  end

  // The cluster sums arrive registered from the top.
  counter_t cluster_count_r;
  counter_t cluster_missed_r;

  always_ff @(posedge cluster_clk) begin
    if (!i_rst_n) begin
      cluster_count_r <= '0;
    end else if (cluster_count_clear) begin
      cluster_count_r <= '0;
    end else if (i_cluster_formed != '0) begin
      cluster_count_r <= saturating_add(cluster_count_r, STEP_W'(i_cluster_formed));
    end
  end

  always_ff @(posedge cluster_clk) begin
    if (!i_rst_n) begin
      cluster_missed_r <= '0;
    end else if (cluster_missed_clear) begin
      cluster_missed_r <= '0;
    end else if (i_cluster_missed != '0) begin
      cluster_missed_r <= saturating_add(cluster_missed_r, STEP_W'(i_cluster_missed));
    end
  end

  // Synthesis can fold the abandon pulse into the increment and leave the
  // count on the free clock, so the count has a gate of its own.
  logic abandon_clk;

  tw_clock_gate u_abandon_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (cal_abandon_r),
      .o_clk      (abandon_clk)
  );

  always_ff @(posedge abandon_clk) begin
    if (!i_rst_n) begin
      abandon_count_r <= '0;
    end else if (cal_abandon_r && abandon_count_r != '1) begin
      abandon_count_r <= abandon_count_r + ABANDON_W'(1);
    end
  end

  // INTERRUPT
  // Events are taken straight from the ports, so a status bit and o_irq
  // follow the event cycle by one, and an event in the cycle of a clearing
  // write lines up with that write. The lost-hit increments reach the port
  // a cycle after the loss, so HIT_LOST follows a loss by two.
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic irq_enable_load;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic irq_r;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_HIT_LOST] = i_lost_inc != '0;
    irq_event[IRQ_TRIG_LOST] = i_trig_lost;
    irq_event[IRQ_ENC_ERR] = i_enc_err != '0;
    irq_event[IRQ_TABLE_SWAP] = i_table_swap;
    irq_clear = (write_sel == SEL_IRQ_STATUS) && wstrb_r[0] ? wdata_r[IRQ_W-1:0] : '0;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
    irq_enable_load = (write_sel == SEL_IRQ_ENABLE) && wstrb_r[0];
    irq_enable_nxt = irq_enable_load ? wdata_r[IRQ_W-1:0] : irq_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else if (irq_event != '0 || irq_clear != '0) begin
      irq_status_r <= irq_status_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
    end else if (irq_enable_load) begin
      irq_enable_r <= irq_enable_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= (irq_status_nxt & irq_enable_nxt) != '0;
    end
  end

  assign o_irq = irq_r;

  // READ MUX
  logic [NUM_CHANNELS_MAX-1:0] gated_wide;
  logic [DATA_W-1:0] params_word;
  logic [DATA_W-1:0] cal_stat_word;
  logic [DATA_W-1:0] read_word;
  logic [DATA_W-1:0] prdata_r;

  assign gated_wide = NUM_CHANNELS_MAX'(i_gated);

  always_comb begin
    params_word = '0;
    params_word[PARAMS_CHANNELS_LSB+:8] = 8'(NUM_CHANNELS);
    params_word[PARAMS_TAPS_LSB+:10] = 10'(NUM_TAPS);
    params_word[PARAMS_VERSION_LSB+:8] = VERSION;
    cal_stat_word = '0;
    cal_stat_word[CAL_STAT_CHANNEL_LSB+:6] = i_cal_channel;
    cal_stat_word[CAL_STAT_STATE_LSB+:2] = i_cal_state;
    cal_stat_word[CAL_STAT_ABANDON_LSB+:ABANDON_W] = abandon_count_r;
  end

  always_comb begin
    read_word = '0;
    case (sel_r)
      SEL_ID: read_word = ID_VALUE;
      SEL_PARAMS: read_word = params_word;
      SEL_CH_EN_LO: read_word = shadow_r.ch_en[31:0];
      SEL_CH_EN_HI: read_word = shadow_r.ch_en[63:32];
      SEL_MODE: read_word = mode_word;
      SEL_TOT_MAX: read_word = 32'(shadow_r.tot_max);
      SEL_TDL_SPAN: read_word = 32'(shadow_r.tdl_span);
      SEL_APPLY: read_word = 32'(apply_pending_r);
      SEL_TRIG_LAT: read_word = 32'(written_r.trig_lat);
      SEL_TRIG_WIN: read_word = 32'(written_r.trig_win);
      SEL_CAL_CTRL: read_word = cal_ctrl_word;
      SEL_CAL_TIMEOUT: read_word = 32'(written_r.cal_timeout);
      SEL_PWR_CTRL: read_word = pwr_ctrl_word;
      SEL_FRAME_LO: read_word = i_frame_number[31:0];
      SEL_FRAME_HI: read_word = 32'(i_frame_number[FRAME_W-1:32]);
      SEL_CAL_STAT: read_word = cal_stat_word;
      SEL_GATED_LO: read_word = gated_wide[31:0];
      SEL_GATED_HI: read_word = gated_wide[63:32];
      SEL_ENC_ERR: read_word = enc_err_count_r;
      SEL_TRIG_COUNT: read_word = trig_count_r;
      SEL_TRIG_LOST: read_word = trig_lost_count_r;
      SEL_IRQ_STATUS: read_word = 32'(irq_status_r);
      SEL_IRQ_ENABLE: read_word = 32'(irq_enable_r);
      SEL_COINC_CTRL: read_word = coinc_ctrl_word;
      SEL_COINC_COUNT: read_word = coinc_count_r;
      SEL_COINC_PAIR: read_word = coinc_pair_word;
      SEL_WALK_CTRL0: read_word = walk_ctrl_word[0];
      SEL_WALK_CTRL1: read_word = walk_ctrl_word[1];
      SEL_WALK_ADDR: read_word = walk_addr_word;
      SEL_WALK_DATA: read_word = walk_data_word;
      SEL_WALK_STAT: read_word = walk_stat_word;
      SEL_CLUSTER_CTRL: read_word = cluster_ctrl_word;
      SEL_CLUSTER_BREAK_LO: read_word = cluster_written_r.breaks[31:0];
      SEL_CLUSTER_BREAK_HI: read_word = cluster_written_r.breaks[63:32];
      SEL_CLUSTER_COUNT: read_word = cluster_count_r;
      SEL_CLUSTER_MISSED: read_word = cluster_missed_r;
      SEL_STAT_LOST: begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (lost_index_r == LOST_INDEX_W'(ch)) begin
            read_word = lost_count_r[ch];
          end
        end
      end
      default: ;
    endcase
  end

  // A read that fails the decode already holds SEL_NONE in sel_r from its
  // setup phase, so its read word is zero. The address, stable since then,
  // is not decoded again here, which keeps the port off the read data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else if (read_stage) begin
      prdata_r <= read_word;
    end
  end

  assign o_prdata  = prdata_r;
  // The reset is synchronous, so a ready left from the last access would show
  // in the first reset cycle. The port is masked with the reset to avoid it.
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && i_rst_n;

  // ASSERTIONS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
      i_psel
  ) && (!$past(
      i_penable
  ) || !$past(
      o_pready
  )));

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  a_stable_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  a_stable_write_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && i_pwrite |-> $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // The registered write acts in the write's own access cycle, on the data
  // the access phase presents.
  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_fire |-> i_psel && i_penable && i_pwrite && o_pready && !o_pslverr);

  a_access_write_fires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && i_pwrite && o_pready && !o_pslverr |-> write_fire
    && write_sel == access_sel);

  a_write_data_of_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_fire |-> wdata_r == i_pwdata && wstrb_r == i_pstrb);

  a_read_stage_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> read_stage == (i_psel && i_penable && !i_pwrite && !pready_r));

  a_read_error_selects_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stage && access_error |-> sel_r == SEL_NONE);

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_access_phase_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel |-> in_access_r == access_cycle);

  a_write_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_cycle && i_pwrite |=> o_pready);

  a_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_cycle && !i_pwrite && !(access_sel == SEL_WALK_DATA && !access_error)
    |=> !o_pready ##1 o_pready);

  a_walk_read_two_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_cycle && !i_pwrite && access_sel == SEL_WALK_DATA && !access_error
    |=> !o_pready ##1 !o_pready ##1 o_pready && !o_pslverr);

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_walk_assertions
    a_walk_access_free_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_en[bank] |-> $past(!i_walk_busy[bank] && i_rst_n));
  end

  a_walk_shift_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_ctrl_r[0].shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN)
    && walk_ctrl_r[0].shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX)
    && walk_ctrl_r[1].shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN)
    && walk_ctrl_r[1].shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX));

  a_span_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_r.tdl_span >= CODE_W'(SPAN_MIN) && shadow_r.tdl_span <= CODE_W'(SPAN_MAX));

  a_hits_log2_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    written_r.hits_log2 >= HITS_LOG2_W'(HITS_LOG2_MIN)
    && written_r.hits_log2 <= HITS_LOG2_W'(HITS_LOG2_MAX));

  a_holdoff_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    coinc_written_r.holdoff >= HOLDOFF_W'(HOLDOFF_MIN) && coinc_active_r.holdoff >= HOLDOFF_W'(HOLDOFF_MIN));

  a_source_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    coinc_written_r.source != source_e'(2'd3) && coinc_active_r.source != source_e'(2'd3));

  a_channels_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cfg.ch_en & ~CHANNEL_MASK) == '0);

  // A cluster has two members at least, so a group closes at most half as
  // many clusters as it has channels in one step.
  localparam int GROUP_SIZE = (NUM_CHANNELS < GROUP_CHANNELS) ? NUM_CHANNELS : GROUP_CHANNELS;
  localparam int CLUSTERS_MAX = (NUM_CHANNELS / GROUP_SIZE) * (GROUP_SIZE / 2);

  a_cluster_sums_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    7'(i_cluster_formed) + 7'(i_cluster_missed) <= 7'(CLUSTERS_MAX));

  a_cluster_only_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      cluster_active_r
  ) |-> $past(
      i_frame_last && cluster_pending_r
  ));

  a_cfg_change_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_change |-> $past(i_frame_last));

  a_active_change_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !($stable(
      active_apply_r
  ) && $stable(
      active_frame_r
  ) && $stable(
      coinc_active_r
  ) && $stable(
      cluster_active_r
  )) |-> o_cfg_change);

  // Reset also changes the sets, so the cycle after it is left out
  a_apply_only_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      active_apply_r
  ) |-> $past(
      i_frame_last && apply_pending_r
  ));

  a_apply_waits_for_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_last && apply_pending_r && (pending_r.readout != active_apply_r.readout)
    && !i_switch_room |=> apply_pending_r && $stable(
      active_apply_r
  ));

  a_apply_pending_until_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      apply_pending_r
  ) |-> $past(
      apply_take
  ) && (active_apply_r == $past(
      pending_r
  )));

endmodule
