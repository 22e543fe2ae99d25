// Shared widths, record types and word formats of the TDC back end.
package tw_pkg;

  // BUILD SIZES
  // The 64-channel build is the product. Smaller builds (8 channels for the
  // layout, 2 channels and 16 taps for the proofs) set the top's parameters.
  localparam int NUM_CHANNELS_MAX = 64;
  localparam int GROUP_CHANNELS = 8;
  localparam int NUM_TAPS_MAX = 384;
  localparam int SEG_TAPS = 16;

  // FIELD WIDTHS
  localparam int CHAN_W = 6;
  localparam int CODE_W = 9;  // raw code, taps from tap 0
  localparam int STAMP_W = 16;  // front-end and FIFO stamp
  localparam int BUF_STAMP_W = 20;  // group buffer stamp
  localparam int CYCLE_W = 12;  // cycle within a frame
  localparam int FRAME_W = 40;
  localparam int COUNT_W = FRAME_W + CYCLE_W;
  localparam int FINE_W = 12;
  localparam int F_W = 12;  // table entry
  localparam int WIDTH_W = 21;  // TOT width in output LSB
  localparam int TOT_CYC_W = 9;
  localparam int SEQ_W = 8;  // frame or event sequence between groups and merger
  localparam int LOST_INC_W = 2;  // lost hits of one channel from one source in one cycle
  localparam int CNT_W = 14;  // trailer word count and lost count
  localparam int EVENT_W = 40;
  localparam int TRIG_LAT_W = 13;
  localparam int TRIG_WIN_W = 12;
  localparam int HITS_LOG2_W = 5;

  // TIME BASE
  localparam int FRAME_CYCLES = 2 ** CYCLE_W;
  localparam int FRAME_DEADLINE = 1024;  // frame closes at the latest this long after its end
  localparam int AGE_LIMIT = 2 ** 14;  // records older than this are dropped and counted
  localparam int TOT_MAX_LIMIT = 511;

  // FRONT-END LATENCY
  // A snapshot on the port while the count is n was sampled at the edge that
  // began cycle n - TDL_LATENCY and shows edges of cycle n - TDL_LATENCY - 1.
  localparam int TDL_LATENCY = 2;
  localparam int SNAP_TO_CYCLE = TDL_LATENCY + 1;
  localparam int ENC_LATENCY = 4;  // port to encoder output register
  localparam int ASM_LATENCY = 3;  // encoder output to assembler record register
  // Count distance after which every record of a cycle is in its FIFO or an
  // open TOT record. The two extra cycles cover the late correction and the
  // FIFO write.
  localparam int FE_LATENCY = SNAP_TO_CYCLE + ENC_LATENCY + ASM_LATENCY + 2;

  // POWER CONTROL
  localparam int IDLE_W = 16;  // PWR_CTRL.idle_cycles

  // DERANDOMIZER AND GROUP BUFFER
  localparam int FIFO_DEPTH = 8;
  localparam int BUF_DEPTH = 512;
  localparam int BUF_ADDR_W = 9;
  localparam int INDEX_STEP = 128;  // cycles between time index entries
  localparam int INDEX_SLOTS = 128;  // reaches back past TRIG_LAT and TRIG_WIN

  // LOOKUP
  localparam int TBL_LATENCY = 4;  // table store request to response
  localparam int LOOKUP_SLOTS = 8;  // records the lookup and arbiter can hold in flight
  localparam int LOST_W = 3;  // lost hits of one channel in one cycle, all sources

  // CALIBRATION TABLES
  localparam int TABLE_LANES = 4;  // codes a RAM word
  localparam int TABLE_WORDS = NUM_TAPS_MAX / TABLE_LANES;
  localparam int TABLE_ADDR_W = 7;
  localparam int TABLE_DATA_W = TABLE_LANES * F_W;
  localparam int TABLE_PTR_W = 7;  // 0 to NUM_CHANNELS
  localparam int HIST_W = 27;
  localparam int HITS_LOG2_MIN = 12;
  localparam int HITS_LOG2_MAX = 26;
  localparam int F_MIN = 1;
  localparam int F_MAX = 4095;

  // MODE ENCODINGS
  // EDGE_CLUSTER marks a cluster entry in the group buffer and the group
  // stream. No record or converted hit carries it.
  typedef enum logic [1:0] {
    EDGE_LEAD    = 2'd0,
    EDGE_TRAIL   = 2'd1,
    EDGE_TOT     = 2'd2,
    EDGE_CLUSTER = 2'd3
  } edge_e;

  typedef enum logic [1:0] {
    EMODE_LEAD       = 2'd0,
    EMODE_LEAD_TRAIL = 2'd1,
    EMODE_TOT        = 2'd2
  } edge_mode_e;

  typedef enum logic {
    READOUT_TRIGGERLESS = 1'b0,
    READOUT_TRIGGERED   = 1'b1
  } readout_e;

  typedef enum logic {
    RES_FULL = 1'b0,
    RES_HALF = 1'b1
  } res_e;

  typedef enum logic [1:0] {
    CAL_CONTINUOUS = 2'd0,
    CAL_FROZEN     = 2'd1,
    CAL_BYPASS     = 2'd2
  } cal_mode_e;

  // Code-density engine state, as CAL_STAT shows it
  typedef enum logic [1:0] {
    CAL_IDLE    = 2'd0,
    CAL_CLEAR   = 2'd1,
    CAL_COLLECT = 2'd2,
    CAL_BUILD   = 2'd3
  } cal_state_e;

  // Time-walk selection of a hit, taken in its cycle e
  typedef struct packed {
    logic walk;  // MODE.walk
    logic bank;  // MODE.walk_bank
  } walk_sel_t;

  // CLUSTERING
  localparam int CLUSTER_SLOTS = 4;  // accumulator slots a group
  localparam int SLOT_W = 2;
  localparam int CLUSTER_SIZE_W = 4;  // members of a cluster, 2 to 8
  localparam int CLUSTER_WINDOW_W = 3;  // CLUSTER_CTRL.window, cycles
  localparam int CLUSTER_SUM_W = 10;  // width sum in the buffer entry and the word
  localparam int CLUSTER_SUM_SHIFT = 12;  // sum unit, 4096 output LSB (one period)
  localparam int CLUSTER_ACC_SUM_W = WIDTH_W + 3;  // exact sum of eight widths

  // Decision of one leading edge
  typedef struct packed {
    logic member;
    logic [SLOT_W-1:0] slot;
  } cluster_dec_t;

  // CLUSTER_CTRL and CLUSTER_BREAK, active copy
  typedef struct packed {
    logic enable;
    logic [CLUSTER_WINDOW_W-1:0] window;
    logic [NUM_CHANNELS_MAX-1:0] breaks;  // bit c: channels c and c + 1 are no neighbours
  } cluster_cfg_t;

  // A slot written by the finder at a cluster's close
  typedef struct packed {
    logic [2:0] first;  // first channel within the group
    logic [CLUSTER_SIZE_W-1:0] size;
  } cluster_alloc_t;

  // Cluster fields in the width field of a buffer entry or a group word
  typedef struct packed {
    logic [2:0] first;  // first channel within the group
    logic [7:0] mask;  // bit i: member first + i arrived
    logic [CLUSTER_SUM_W-1:0] sum;
  } cluster_info_t;

  // ACTIVE CONFIGURATION
  typedef struct packed {
    logic [NUM_CHANNELS_MAX-1:0] ch_en;
    readout_e readout;
    edge_mode_e edge_mode;
    res_e res;
    logic [TOT_CYC_W-1:0] tot_max;
    logic [CODE_W-1:0] tdl_span;
    logic [TRIG_LAT_W-1:0] trig_lat;
    logic [TRIG_WIN_W-1:0] trig_win;
    cal_mode_e cal_mode;
    logic [HITS_LOG2_W-1:0] hits_log2;
    logic [15:0] cal_timeout;
    logic idle_gate;
    logic [15:0] idle_cycles;
    walk_sel_t walk;
  } cfg_t;

  // Front-end configuration, one per channel, carried with the snapshot
  typedef struct packed {
    logic enable;
    edge_mode_e edge_mode;
    res_e res;
    logic bypass;
    logic [TOT_CYC_W-1:0] tot_max;
    logic [CODE_W-1:0] tdl_span;
    walk_sel_t walk;
    logic cluster;  // CLUSTER_CTRL.enable
  } fe_cfg_t;

  // ENCODER OUTPUT
  // Transition 0 is the one nearest tap 0, that is the newest edge.
  typedef struct packed {
    logic level;  // level of tap 0, before the first transition
    logic [1:0] found;
    logic [1:0] rise;
    logic [1:0][CODE_W-1:0] pos;
    logic more;  // a third transition exists
    logic err;  // pattern not resolved
  } enc_out_t;

  // FRONT-END RECORD
  // One edge or one TOT pair. For TOT the stamp, code and resolution are the
  // leading edge's.
  typedef struct packed {
    edge_e edge_type;
    logic [STAMP_W-1:0] stamp;
    logic [CODE_W-1:0] code;
    logic [TOT_CYC_W-1:0] tot_cycles;  // trailing cycle minus leading cycle
    logic [CODE_W-1:0] trail_code;
    logic enc_err;
    logic tot_ovf;
    logic bypass;
    res_e res;  // resolution the codes were captured at
    walk_sel_t walk;
    logic cluster;  // leading record that waits for its cluster decision
    cluster_dec_t dec;  // the decision, set as the record leaves its FIFO
  } fe_rec_t;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    fe_rec_t rec;
  } arb_rec_t;

  // CONVERTED HIT
  typedef struct packed {
    logic raw;
    logic enc_err;
    logic tot_ovf;
  } hit_flags_t;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [CHAN_W-1:0] channel;
    edge_e edge_type;
    hit_flags_t flags;
    logic [FINE_W-1:0] fine;
    logic [WIDTH_W-1:0] width;  // cluster_info_t for a cluster entry
    walk_sel_t walk;
    cluster_dec_t dec;
    logic [2:0] size_less;  // cluster entry: size - 1
  } conv_hit_t;

  // Group buffer entry, exactly one 64-bit RAM word. It holds the channel
  // within its group, which leaves room for the walk selection. A cluster
  // entry (EDGE_CLUSTER) holds the earliest member's stamp, channel and fine,
  // the members' flags ORed, the size less one in {spare, walk} and
  // cluster_info_t in width.
  localparam int GROUP_CHAN_W = 3;

  typedef struct packed {
    logic [BUF_STAMP_W-1:0] stamp;
    logic spare;  // written as zero
    logic [GROUP_CHAN_W-1:0] channel;
    walk_sel_t walk;
    edge_e edge_type;
    hit_flags_t flags;
    logic [FINE_W-1:0] fine;
    logic [WIDTH_W-1:0] width;
  } buf_hit_t;

  // Group stream into the merger: hits of one frame or event, then its marker
  typedef struct packed {
    logic marker;
    logic [SEQ_W-1:0] seq;
    logic [CHAN_W-1:0] channel;
    edge_e edge_type;
    hit_flags_t flags;
    logic [CYCLE_W-1:0] coarse;
    logic [FINE_W-1:0] fine;
    logic [WIDTH_W-1:0] width;  // cluster_info_t for a cluster
    walk_sel_t walk;
    logic [2:0] size_less;  // cluster: size - 1
  } grp_word_t;

  // TRIGGERED READOUT
  localparam int TRIG_DEPTH = 16;  // triggers waiting for their event
  localparam int ITEM_DEPTH = 32;  // triggers and readout switches
  localparam int ITEM_PTR_W = $clog2(ITEM_DEPTH) + 1;
  localparam int TRIG_STAMP_LATENCY = 2;  // pin to edge detect
  localparam int TRIG_PUSH_LATENCY = 4;  // trigger cycle to its queue write
  localparam int EVENT_DEADLINE = 1024;  // added to TRIG_WIN
  localparam int STALE_MARGIN = 16;  // cycles kept before the oldest reachable window start

  typedef enum logic [1:0] {
    ITEM_EVENT     = 2'd0,
    ITEM_TO_EVENTS = 2'd1,  // frames end at the boundary in number
    ITEM_TO_FRAMES = 2'd2   // frames start again at the frame in number
  } item_kind_e;

  // Readout queue entry. For a switch, number holds the frame and start the
  // boundary stamp.
  typedef struct packed {
    item_kind_e kind;
    logic cut;
    logic [BUF_STAMP_W-1:0] start;
    logic [BUF_STAMP_W-1:0] stop;
    logic [BUF_STAMP_W-1:0] trig_stamp;
    logic [TRIG_WIN_W-1:0] trig_win;
    logic [EVENT_W-1:0] number;
  } item_t;

  // Order of two stamps taken modulo 2^16, exact while they lie within 2^15
  function automatic logic stamp_older(input logic [STAMP_W-1:0] first,
                                       input logic [STAMP_W-1:0] second);
    logic [STAMP_W-1:0] difference;
    difference = second - first;
    return !difference[STAMP_W-1];
  endfunction

  // TABLE STORE PORTS
  typedef struct packed {
    logic valid;
    logic [CHAN_W-1:0] channel;
    logic [CODE_W-1:0] code;
    logic second;  // TOT trailing read, uses the pointer of the read before
  } tbl_req_t;

  typedef struct packed {
    logic valid;
    logic calibrated;  // the channel's table was valid at the read
    logic [F_W-1:0] f;
  } tbl_rsp_t;

  // OUTPUT WORDS
  typedef enum logic [1:0] {
    TAG_CLUSTER = 2'b00,
    TAG_HEADER  = 2'b01,
    TAG_HIT     = 2'b10,
    TAG_TRAILER = 2'b11
  } tag_e;

  localparam int WORD_W = 64;

  typedef struct packed {
    tag_e tag;
    logic [CHAN_W-1:0] channel;
    edge_e edge_type;
    hit_flags_t flags;
    logic walk;  // corrected for time walk
    logic before_start;  // BEFORE: corrected time lies before the frame or window start
    logic zero;
    logic [CYCLE_W-1:0] coarse;
    logic [FINE_W-1:0] fine;
    logic [23:0] width;
  } hit_word_t;

  typedef struct packed {
    tag_e tag;
    logic [CHAN_W-1:0] first;
    logic [2:0] size_less;
    logic [2:0] offset;  // earliest member's channel less the first channel
    hit_flags_t flags;
    logic [CYCLE_W-1:0] coarse;
    logic [FINE_W-1:0] fine;
    logic [7:0] mask;
    logic [4:0] zero;
    logic [CLUSTER_SUM_W-1:0] sum;
  } cluster_word_t;

  typedef struct packed {
    tag_e tag;
    logic is_event;
    logic cut;
    logic [19:0] trig_stamp;
    logic [FRAME_W-1:0] number;
  } header_word_t;

  typedef struct packed {
    tag_e tag;
    logic is_event;
    logic lost_sat;
    logic [CNT_W-1:0] hit_count;
    logic [CNT_W-1:0] lost_count;
    logic [31:0] crc;
  } trailer_word_t;

  // CRC-32 (IEEE 802.3), reflected, over the 64-bit word least significant
  // byte first. The running value is kept before the final inversion.
  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  function automatic logic [31:0] crc32_word(input logic [31:0] crc_in, input logic [63:0] data);
    logic [31:0] crc;
    crc = crc_in;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (crc[0] ^ data[bit_index]) begin
        crc = (crc >> 1) ^ CRC_POLY_REFLECTED;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic logic [WORD_W-1:0] make_hit_word(input grp_word_t hit);
    hit_word_t word;
    word.tag = TAG_HIT;
    word.channel = hit.channel;
    word.edge_type = hit.edge_type;
    word.flags = hit.flags;
    word.walk = 1'b0;
    word.before_start = 1'b0;
    word.zero = 1'b0;
    word.coarse = hit.coarse;
    word.fine = hit.fine;
    word.width = {{(24 - WIDTH_W) {1'b0}}, hit.width};
    return word;
  endfunction

  // The group word of a cluster carries the earliest member's channel, and
  // the first channel within the group in its cluster fields.
  function automatic logic [WORD_W-1:0] make_cluster_word(input grp_word_t cluster);
    cluster_word_t word;
    cluster_info_t info;
    info = cluster.width;
    word.tag = TAG_CLUSTER;
    word.first = {cluster.channel[CHAN_W-1:3], info.first};
    word.size_less = cluster.size_less;
    word.offset = cluster.channel[2:0] - info.first;
    word.flags = cluster.flags;
    word.coarse = cluster.coarse;
    word.fine = cluster.fine;
    word.mask = info.mask;
    word.zero = '0;
    word.sum = info.sum;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] make_header_word(input logic is_event, input logic cut,
                                                         input logic [19:0] trig_stamp,
                                                         input logic [FRAME_W-1:0] number);
    header_word_t word;
    word.tag = TAG_HEADER;
    word.is_event = is_event;
    word.cut = cut;
    word.trig_stamp = trig_stamp;
    word.number = number;
    return word;
  endfunction

  // TIME-WALK CORRECTION
  localparam int WALK_BANKS = 2;
  localparam int WALK_SEGMENTS = 32;  // table words per channel
  localparam int WALK_SEGMENT_W = 5;
  localparam int WALK_RESIDUAL_W = 8;
  localparam int WALK_OFFSET_W = 12;
  localparam int WALK_SLOPE_W = 13;  // two's complement, change across a segment
  localparam int WALK_BASE_W = WIDTH_W;
  localparam int WALK_SHIFT_W = 5;
  localparam int WALK_SHIFT_MIN = 8;
  localparam int WALK_SHIFT_MAX = 20;
  localparam int WALK_LATENCY = 6;  // input word to output register

  // Table word, one segment of one channel
  typedef struct packed {
    logic [WALK_SLOPE_W-1:0]  slope;
    logic [WALK_OFFSET_W-1:0] offset;
  } walk_seg_t;

  // WALK_CTRL of one bank
  typedef struct packed {
    logic [WALK_BASE_W-1:0]  base;
    logic [WALK_SHIFT_W-1:0] shift;
  } walk_ctrl_t;

  // COINCIDENCE TRIGGER
  localparam int NUM_PAIRS = 32;
  localparam int WINDOW_W = 3;  // COINC_CTRL.window, cycles
  localparam int HOLDOFF_W = 12;
  localparam int HOLDOFF_MIN = 4;
  localparam int COINC_HISTORY = 9;  // cycles kept per channel, the newest one still open
  localparam int COINC_FLAG_LATENCY = 9;  // snapshot cycle to the group's flag load
  localparam int D_COINC = 12;  // later edge's cycle to the stamp of its coincidence

  typedef enum logic [1:0] {
    SOURCE_EXTERNAL    = 2'd0,
    SOURCE_COINCIDENCE = 2'd1,
    SOURCE_EITHER      = 2'd2
  } source_e;

  typedef struct packed {
    logic enable;
    logic [CHAN_W-1:0] channel_a;
    logic [CHAN_W-1:0] channel_b;
  } coinc_pair_t;

  typedef struct packed {
    source_e source;
    logic [WINDOW_W-1:0] window;
    logic [HOLDOFF_W-1:0] holdoff;
    coinc_pair_t [NUM_PAIRS-1:0] pair;
  } coinc_cfg_t;

  // CLUSTER TIMING
  // The finder works on edge cycle e while the count is e + CLUSTER_STEP_LAG:
  // the flags of snapshot e are a cycle old by then and the late-corrected
  // flags of snapshot e + 1 have just arrived.
  localparam int CLUSTER_STEP_LAG = COINC_FLAG_LATENCY + 2;
  // A flag in the group's flag registers in cycle t gets its decision on the
  // finder's output in cycle t + CLUSTER_DEC_DELAY.
  localparam int CLUSTER_DEC_DELAY = 10;

  // Leading-edge flags of one channel and cycle
  typedef struct packed {
    logic late;  // late-corrected edge of the cycle before
    logic now;  // edge of the snapshot's own cycle
  } lead_flags_t;

endpackage
