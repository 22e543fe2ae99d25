// One frame or event as received on the stream.
class tw_frame;
  int epoch;  // resets seen before the frame
  bit is_event;
  bit cut;
  logic [19:0] trig_stamp;
  longint unsigned number;
  logic [63:0] hits[$];
  logic [63:0] clusters[$];  // cluster words
  int hit_count;  // from the trailer
  int lost_count;
  bit lost_sat;
  logic [31:0] crc;
  longint unsigned header_cycle;
  longint unsigned trailer_cycle;
endclass
