// Frame parser and checker for the output stream.
class tw_stream_checker;

  localparam int COUNT_MAX = 2 ** 14 - 1;

  tw_axis_sink sink;
  tw_frame frames[$];
  int errors;
  int epoch;
  int words_seen;
  bit frame_gaps;  // frames of triggered periods are not sent, so numbers may jump ahead
  bit cluster_words;  // clustering may be on, so words with tag 00 are expected

  local int next_word;
  local tw_frame open_frame;
  local longint unsigned next_frame;
  local bit event_seen;
  local longint unsigned last_event;
  local logic [31:0] crc_table[256];
  local logic [31:0] crc_running;

  function new(tw_axis_sink sink);
    this.sink = sink;
    build_crc_table();
  endfunction

  // CRC-32 (IEEE 802.3, zlib), byte-wise with a table
  local function void build_crc_table();
    logic [31:0] value;
    for (int byte_value = 0; byte_value < 256; byte_value++) begin
      value = 32'(byte_value);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
      end
      crc_table[byte_value] = value;
    end
  endfunction

  local function void crc_add_word(logic [63:0] word);
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      crc_running = crc_table[(crc_running^32'(word[8*byte_index+:8]))&32'hFF] ^ (crc_running >> 8);
    end
  endfunction

  // Self-check of the CRC against the standard check value of "123456789"
  function bit crc_selftest();
    logic [71:0] text = "123456789";
    crc_running = 32'hFFFF_FFFF;
    for (int byte_index = 8; byte_index >= 0; byte_index--) begin
      crc_running = crc_table[(crc_running^32'(text[8*byte_index+:8]))&32'hFF] ^ (crc_running >> 8);
    end
    return (~crc_running) == 32'hCBF4_3926;
  endfunction

  // Starts a new reset epoch, in which frame numbers restart from 0
  function void reset();
    open_frame = null;
    next_frame = 0;
    event_seen = 1'b0;
    epoch++;
    next_word = sink.words.size();
  endfunction

  function void report(string text);
    errors++;
    $error("STREAM %s", text);
  endfunction

  task run();
    forever begin
      @(posedge sink.vif.clk);
      poll();
    end
  endtask

  function void poll();
    while (next_word < sink.words.size()) begin
      consume(sink.words[next_word]);
      next_word++;
    end
  endfunction

  local function void consume(tw_axis_word_t word);
    logic [1:0] tag = word.data[63:62];
    words_seen++;

    if (word.last !== (tag == 2'b11)) begin
      report($sformatf("tlast %b on a word with tag %b at cycle %0d", word.last, tag, word.cycle));
    end

    case (tag)
      2'b01: begin
        if (open_frame != null) begin
          report($sformatf("header at cycle %0d inside frame %0d", word.cycle, open_frame.number));
        end
        open_frame = new();
        open_frame.epoch = epoch;
        open_frame.is_event = word.data[61];
        open_frame.cut = word.data[60];
        open_frame.trig_stamp = word.data[59:40];
        open_frame.number = 64'(word.data[39:0]);
        open_frame.header_cycle = word.cycle;
        crc_running = 32'hFFFF_FFFF;
        crc_add_word(word.data);
        check_header(open_frame);
      end
      2'b10: begin
        if (open_frame == null) begin
          report($sformatf("hit word %016h outside a frame at cycle %0d", word.data, word.cycle));
        end else begin
          if (word.data[48]) begin
            report($sformatf("hit word %016h has reserved bit 48 set", word.data));
          end
          // WALK only on a calibrated TOT hit, BEFORE only with WALK
          if (word.data[50] && (word.data[55:54] != 2'd2 || word.data[53] || word.data[51])) begin
            report($sformatf("hit word %016h has WALK on a word that is never corrected", word.data));
          end
          if (word.data[49] && !(word.data[50] && word.data[47:36] == 12'hFFF)) begin
            report($sformatf("hit word %016h has BEFORE without WALK and coarse 4095", word.data));
          end
          if (word.data[55:54] == 2'd3) begin
            report($sformatf("hit word %016h has edge type 3", word.data));
          end
          open_frame.hits.push_back(word.data);
          crc_add_word(word.data);
        end
      end
      2'b11: begin
        if (open_frame == null) begin
          report($sformatf("trailer %016h outside a frame at cycle %0d", word.data, word.cycle));
        end else begin
          close_frame(word);
        end
      end
      default: begin
        if (!cluster_words) begin
          report($sformatf("word %016h with tag 00 at cycle %0d", word.data, word.cycle));
        end else if (open_frame == null) begin
          report($sformatf("cluster word %016h outside a frame at cycle %0d", word.data, word.cycle));
        end else begin
          check_cluster_word(word.data);
          open_frame.clusters.push_back(word.data);
          crc_add_word(word.data);
        end
      end
    endcase
  endfunction

  // Fields of a cluster word that hold whatever its members were
  local function void check_cluster_word(logic [63:0] data);
    int size = int'(data[55:53]) + 1;
    int mask = int'(data[22:15]);
    if (size < 2) report($sformatf("cluster word %016h of one member", data));
    if (int'(data[52:50]) >= size) report($sformatf("cluster word %016h: earliest member beyond its size", data));
    if (mask == 0 || (mask >> size) != 0) report($sformatf("cluster word %016h: mask %02h for size %0d", data, mask, size));
    if (data[14:10] != 5'd0) report($sformatf("cluster word %016h: bits 14:10 set", data));
    if (int'(data[61:56]) % 8 + size > 8) report($sformatf("cluster word %016h crosses a group", data));
  endfunction

  local function void check_header(tw_frame frame);
    if (!frame.is_event) begin
      if (frame.cut || frame.trig_stamp != 0) begin
        report($sformatf(
               "frame %0d header has CUT %b stamp %0h", frame.number, frame.cut, frame.trig_stamp));
      end
      if (frame.number != next_frame && !(frame_gaps && frame.number > next_frame)) begin
        report($sformatf("frame number %0d where %0d was due", frame.number, next_frame));
      end
      next_frame = frame.number + 1;
    end else begin
      if (event_seen && frame.number <= last_event) begin
        report($sformatf("event %0d after event %0d", frame.number, last_event));
      end
      event_seen = 1'b1;
      last_event = frame.number;
    end
  endfunction

  local function void close_frame(tw_axis_word_t word);
    tw_frame frame = open_frame;
    logic [31:0] crc_expected = ~crc_running;
    frame.hit_count = int'(word.data[59:46]);
    frame.lost_count = int'(word.data[45:32]);
    frame.lost_sat = word.data[60];
    frame.crc = word.data[31:0];
    frame.trailer_cycle = word.cycle;

    if (word.data[61] != frame.is_event) begin
      report($sformatf("trailer type %b in a %s", word.data[61], frame.is_event ? "event" : "frame"
             ));
    end
    if (frame.hits.size() + frame.clusters.size() > COUNT_MAX) begin
      report($sformatf(
             "frame %0d carries %0d hits, beyond the count field",
             frame.number,
             frame.hits.size() + frame.clusters.size()
             ));
    end
    if (frame.hit_count != frame.hits.size() + frame.clusters.size()) begin
      report($sformatf(
             "frame %0d trailer counts %0d hits, %0d sent",
             frame.number,
             frame.hit_count,
             frame.hits.size() + frame.clusters.size()
             ));
    end
    if (frame.crc !== crc_expected) begin
      report($sformatf("frame %0d CRC %08h, expected %08h", frame.number, frame.crc, crc_expected));
    end
    if (frame.lost_sat && frame.lost_count != COUNT_MAX) begin
      report($sformatf("frame %0d LOST_SAT with lost count %0d", frame.number, frame.lost_count));
    end
    frames.push_back(frame);
    open_frame = null;
  endfunction

  function int total_lost();
    int sum = 0;
    foreach (frames[i]) sum += frames[i].lost_count;
    return sum;
  endfunction

endclass
