// Active configuration of the block as the reference model tracks it.
class tw_cfg;
  logic [63:0] ch_en = '0;
  bit triggered;
  int edge_mode;  // 0 LEAD, 1 LEAD_TRAIL, 2 TOT
  bit half;
  bit walk;  // MODE.walk
  int walk_bank;  // MODE.walk_bank
  int tot_max = 255;
  int tdl_span = 268;
  int trig_lat;
  int trig_win;
  int cal_mode;
  int hits_log2 = 16;
  int cal_timeout = 64;
  bit idle_gate;
  int idle_cycles = 64;
  int coinc_source;  // 0 EXTERNAL, 1 COINCIDENCE, 2 EITHER
  int coinc_window;
  int coinc_holdoff = 4;
  int pair_a[32];
  int pair_b[32];
  bit pair_en[32];
  bit cluster_en;  // CLUSTER_CTRL.enable
  int cluster_window;
  logic [63:0] cluster_break = '0;

  function tw_cfg copy();
    tw_cfg other = new();
    other.ch_en = ch_en;
    other.triggered = triggered;
    other.edge_mode = edge_mode;
    other.half = half;
    other.walk = walk;
    other.walk_bank = walk_bank;
    other.tot_max = tot_max;
    other.tdl_span = tdl_span;
    other.trig_lat = trig_lat;
    other.trig_win = trig_win;
    other.cal_mode = cal_mode;
    other.hits_log2 = hits_log2;
    other.cal_timeout = cal_timeout;
    other.idle_gate = idle_gate;
    other.idle_cycles = idle_cycles;
    other.coinc_source = coinc_source;
    other.coinc_window = coinc_window;
    other.coinc_holdoff = coinc_holdoff;
    other.pair_a = pair_a;
    other.pair_b = pair_b;
    other.pair_en = pair_en;
    other.cluster_en = cluster_en;
    other.cluster_window = cluster_window;
    other.cluster_break = cluster_break;
    return other;
  endfunction
endclass
