// Active configuration of the block as the reference model tracks it.
class tw_cfg;
  logic [63:0] ch_en = '0;
  bit triggered;
  int edge_mode;  // 0 LEAD, 1 LEAD_TRAIL, 2 TOT
  bit half;
  int tot_max = 255;
  int tdl_span = 268;
  int trig_lat;
  int trig_win;
  int cal_mode;
  int hits_log2 = 16;
  int cal_timeout = 64;
  bit idle_gate;
  int idle_cycles = 64;

  function tw_cfg copy();
    tw_cfg other = new();
    other.ch_en = ch_en;
    other.triggered = triggered;
    other.edge_mode = edge_mode;
    other.half = half;
    other.tot_max = tot_max;
    other.tdl_span = tdl_span;
    other.trig_lat = trig_lat;
    other.trig_win = trig_win;
    other.cal_mode = cal_mode;
    other.hits_log2 = hits_log2;
    other.cal_timeout = cal_timeout;
    other.idle_gate = idle_gate;
    other.idle_cycles = idle_cycles;
    return other;
  endfunction
endclass
