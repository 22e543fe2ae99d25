// Time-walk table banks and correction as the reference model predicts them.
class tw_walk_model;

  localparam int BANKS = 2;
  localparam int SEGMENTS = 32;
  localparam int OFFSET_MAX = 4095;
  localparam int SLOPE_W = 13;
  localparam int BASE_MASK = 2 ** 21 - 1;
  localparam int SHIFT_MIN = 8;
  localparam int SHIFT_MAX = 20;
  localparam int SHIFT_RESET = 12;
  localparam int FINE_ONE = 4096;
  localparam int COARSE_SPAN = 4096;

  // REGISTER OFFSETS
  localparam logic [11:0] WALK_CTRL0 = 12'h048;
  localparam logic [11:0] WALK_CTRL1 = 12'h04C;
  localparam logic [11:0] WALK_ADDR = 12'h080;
  localparam logic [11:0] WALK_DATA = 12'h084;
  localparam logic [11:0] WALK_STAT = 12'h088;

  typedef struct {
    longint cycle;  // count after the completing edge
    int value;
  } stamped_t;

  int num_channels;
  int epoch;

  // HOST VIEW OF THE CURRENT EPOCH
  int addr_segment;
  int addr_channel;
  int addr_bank;
  int base[BANKS];
  int shift[BANKS];
  int offset[BANKS][64][SEGMENTS];
  int slope[BANKS][64][SEGMENTS];  // signed

  // WRITE HISTORY OF EVERY EPOCH
  // A hit reads the words and WALK_CTRL as they stood in its cycle e. Words
  // missing from the history hold the clearing pass's zero.
  local stamped_t word_history[longint][$];
  local stamped_t ctrl_history[longint][$];

  // COUNTS
  int words_written;
  int corrections;

  function new(int num_channels);
    this.num_channels = num_channels;
    reset(0);
  endfunction

  // A reset of the block starts a new epoch with cleared banks
  function void reset(int new_epoch);
    epoch = new_epoch;
    addr_segment = 0;
    addr_channel = 0;
    addr_bank = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      base[bank]  = 0;
      shift[bank] = SHIFT_RESET;
      for (int channel = 0; channel < 64; channel++) begin
        for (int segment = 0; segment < SEGMENTS; segment++) begin
          offset[bank][channel][segment] = 0;
          slope[bank][channel][segment]  = 0;
        end
      end
    end
  endfunction

  // ARITHMETIC
  static function int clamp_shift(int value);
    if (value < SHIFT_MIN) return SHIFT_MIN;
    if (value > SHIFT_MAX) return SHIFT_MAX;
    return value;
  endfunction

  static function int signed_slope(int field);
    return (field >= 2 ** (SLOPE_W - 1)) ? field - 2 ** SLOPE_W : field;
  endfunction

  // Segment of a width, SEGMENTS when beyond the last one
  static function int segment_of(longint width, int base_value, int shift_value);
    longint d = width - longint'(base_value);
    if (d < 0) d = 0;
    if ((d >> shift_value) >= SEGMENTS) return SEGMENTS;
    return int'(d >> shift_value);
  endfunction

  static function int residual_of(longint width, int base_value, int shift_value);
    longint d = width - longint'(base_value);
    if (d < 0) d = 0;
    return int'((d >> (shift_value - 8)) & 255);
  endfunction

  // c from one segment's word; beyond the last segment c = o + m
  static function int segment_correction(int offset_value, int slope_value, int residual,
                                         bit beyond);
    longint c;
    if (beyond) c = longint'(offset_value) + longint'(slope_value);
    else c = longint'(offset_value) + ((longint'(slope_value) * longint'(residual) + 128) >>> 8);
    if (c < 0) c = 0;
    if (c > OFFSET_MAX) c = OFFSET_MAX;
    return int'(c);
  endfunction

  // Corrected coarse and fine, with BEFORE when the time falls before the
  // frame or window start
  static function void correct_time(int coarse, int fine, int c, output int new_coarse,
                                    output int new_fine, output bit before_start);
    longint t = longint'(coarse) * FINE_ONE + longint'(fine) - longint'(c);
    before_start = t < 0;
    if (before_start) t += longint'(COARSE_SPAN) * FINE_ONE;
    new_coarse = int'(t / FINE_ONE);
    new_fine   = int'(t % FINE_ONE);
  endfunction

  // The inverse: the uncorrected coarse and fine of a received corrected
  // word. Returns 0 when BEFORE comes with a coarse field other than 4095.
  static function bit restore_time(int coarse, int fine, bit before_start, int c, output int old_coarse,
                                   output int old_fine);
    longint t;
    old_coarse = -1;
    old_fine = -1;
    if (before_start && coarse != COARSE_SPAN - 1) return 1'b0;
    t = before_start ? longint'(fine) - FINE_ONE : longint'(coarse) * FINE_ONE + longint'(fine);
    t += longint'(c);
    if (t < 0) return 1'b0;
    old_coarse = int'(t / FINE_ONE);
    old_fine   = int'(t % FINE_ONE);
    return 1'b1;
  endfunction

  // HISTORY
  local function longint word_key(int of_epoch, int bank, int channel, int segment);
    return (longint'(of_epoch) << 20) | (longint'(bank) << 16) | (longint'(channel) << 5) |
        longint'(segment);
  endfunction

  local function longint ctrl_key(int of_epoch, int bank);
    return (longint'(of_epoch) << 1) | longint'(bank);
  endfunction

  // Table word {m, o} as the register holds it, as it stood in a cycle
  function int word_at(int of_epoch, int bank, int channel, int segment, longint cycle);
    longint key = word_key(of_epoch, bank, channel, segment);
    if (!word_history.exists(key)) return 0;
    for (int i = word_history[key].size() - 1; i >= 0; i--) begin
      if (word_history[key][i].cycle <= cycle) return word_history[key][i].value;
    end
    return 0;
  endfunction

  // WALK_CTRL as {shift, base} with shift at bit 24
  function int ctrl_at(int of_epoch, int bank, longint cycle);
    longint key = ctrl_key(of_epoch, bank);
    if (ctrl_history.exists(key)) begin
      for (int i = ctrl_history[key].size() - 1; i >= 0; i--) begin
        if (ctrl_history[key][i].cycle <= cycle) return ctrl_history[key][i].value;
      end
    end
    return SHIFT_RESET << 24;
  endfunction

  // CORRECTION OF ONE HIT
  // c for a TOT hit of width w whose record carried the bank, read with the
  // table as it stood in the hit's cycle
  function int correction(int of_epoch, int bank, int channel, longint width, longint cycle);
    int ctrl = ctrl_at(of_epoch, bank, cycle);
    int base_value = ctrl & BASE_MASK;
    int shift_value = (ctrl >> 24) & 31;
    int segment = segment_of(width, base_value, shift_value);
    bit beyond = segment == SEGMENTS;
    int word;
    if (beyond) segment = SEGMENTS - 1;
    word = word_at(of_epoch, bank, channel, segment, cycle);
    corrections++;
    return segment_correction(
        word & OFFSET_MAX, signed_slope((word >> 16) & (2 ** SLOPE_W - 1)),
        residual_of(width, base_value, shift_value), beyond);
  endfunction

  // Where a width falls: its segment (SEGMENTS beyond the last one), its
  // residual, the slope read and c before the clamp
  function void classify(int of_epoch, int bank, int channel, longint width, longint cycle,
                         output int segment, output int residual, output int slope_value,
                         output int unclamped, output bit below_base);
    int ctrl = ctrl_at(of_epoch, bank, cycle);
    int base_value = ctrl & BASE_MASK;
    int shift_value = (ctrl >> 24) & 31;
    int word;
    int offset_value;
    segment = segment_of(width, base_value, shift_value);
    residual = residual_of(width, base_value, shift_value);
    below_base = width < longint'(base_value);
    word = word_at(of_epoch, bank, channel, (segment == SEGMENTS) ? SEGMENTS - 1 : segment, cycle);
    offset_value = word & OFFSET_MAX;
    slope_value = signed_slope((word >> 16) & (2 ** SLOPE_W - 1));
    if (segment == SEGMENTS) unclamped = offset_value + slope_value;
    else unclamped = offset_value + int'((longint'(slope_value) * longint'(residual) + 128) >>> 8);
  endfunction

  // REGISTERS
  function bit is_walk_register(logic [11:0] addr);
    return addr inside {WALK_CTRL0, WALK_CTRL1, WALK_ADDR, WALK_DATA, WALK_STAT};
  endfunction

  function logic [31:0] ctrl_value(int bank);
    return {3'd0, 5'(shift[bank]), 3'd0, 21'(base[bank])};
  endfunction

  function logic [31:0] addr_value();
    return {15'd0, 1'(addr_bank), 5'd0, 6'(addr_channel), 5'(addr_segment)};
  endfunction

  function logic [31:0] data_value();
    return {
      3'd0,
      13'(slope[addr_bank][addr_channel][addr_segment]),
      4'd0,
      12'(offset[addr_bank][addr_channel][addr_segment])
    };
  endfunction

  // Read data of a register other than WALK_STAT
  function logic [31:0] read_back(logic [11:0] addr);
    case (addr)
      WALK_CTRL0: return ctrl_value(0);
      WALK_CTRL1: return ctrl_value(1);
      WALK_ADDR:  return addr_value();
      WALK_DATA:  return data_value();
      default:    return 32'd0;
    endcase
  endfunction

  local function logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                    logic [3:0] strb);
    logic [31:0] value = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) value[8*lane+:8] = new_value[8*lane+:8];
    end
    return value;
  endfunction

  // WALK_ADDR steps through the segments, then the channels of the build,
  // and keeps its bank
  function void step_address();
    addr_segment++;
    if (addr_segment == SEGMENTS) begin
      addr_segment = 0;
      addr_channel++;
      if (addr_channel >= num_channels) addr_channel = 0;
    end
  endfunction

  // A write the block accepted, with the count of the cycle after its
  // completing edge
  function void write_accepted(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                               longint cycle);
    // WALK_DATA takes the whole word whatever the byte strobes
    logic [31:0] value = (addr == WALK_DATA) ? data : merge(read_back(addr), data, strb);
    stamped_t entry;
    entry.cycle = cycle;
    case (addr)
      WALK_CTRL0, WALK_CTRL1: begin
        int bank = (addr == WALK_CTRL1) ? 1 : 0;
        base[bank] = int'(value[20:0]);
        shift[bank] = clamp_shift(int'(value[28:24]));
        entry.value = (shift[bank] << 24) | base[bank];
        ctrl_history[ctrl_key(epoch, bank)].push_back(entry);
      end
      WALK_ADDR: begin
        addr_segment = int'(value[4:0]);
        addr_channel = int'(value[10:5]);
        addr_bank = int'(value[16]);
      end
      WALK_DATA: begin
        offset[addr_bank][addr_channel][addr_segment] = int'(value[11:0]);
        slope[addr_bank][addr_channel][addr_segment] = signed_slope(int'(value[28:16]));
        entry.value = int'({value[28:16], 4'd0, value[11:0]});
        word_history[word_key(epoch, addr_bank, addr_channel, addr_segment)].push_back(entry);
        words_written++;
        step_address();
      end
      default: ;
    endcase
  endfunction

  function void data_read_accepted();
    step_address();
  endfunction

endclass
