// Per-channel new-edge classification, coarse correction and edge modes.
module tw_edge_assembler #(
    parameter int NUM_TAPS  = tw_pkg::NUM_TAPS_MAX,
    parameter int IMAGE_TOL = (NUM_TAPS >= 128) ? 12 : 1  // taps of INL and span error on an image
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic             [tw_pkg::STAMP_W-1:0] i_count,
    input  tw_pkg::enc_out_t                       i_enc,
    input  tw_pkg::fe_cfg_t                        i_cfg,
    output logic             [                1:0] o_rec_valid,
    output tw_pkg::fe_rec_t  [                1:0] o_rec,
    output logic                                   o_tot_open,
    output logic             [tw_pkg::STAMP_W-1:0] o_tot_stamp,
    output logic                                   o_enc_err,
    output logic                                   o_rec_drop,
    output logic                                   o_drop_wait,
    output tw_pkg::lead_flags_t                    o_lead,
    output logic                                   o_lead_cluster
);

  import tw_pkg::*;

  localparam int SPAN_FRAC = 4;  // image distance filter weight 1/16
  localparam int P0_FRAC = 2;  // P0 filter weight 1/4
  localparam int SPAN_ACC_W = CODE_W + SPAN_FRAC;
  localparam int P0_ACC_W = CODE_W + P0_FRAC;
  localparam int BOUND_W = CODE_W + 3;
  localparam int AGE_W = TOT_CYC_W + 1;
  localparam int P0_NEAR_TAPS = 2;
  localparam int COUNT_LAG = 1;  // i_count is the group's copy, a cycle behind the coarse timer
  localparam logic [STAMP_W-1:0] STAMP_OFFSET = STAMP_W'(ENC_LATENCY + SNAP_TO_CYCLE - COUNT_LAG);
  localparam logic [STAMP_W-1:0] STAGE_C_OFFSET = STAMP_OFFSET + STAMP_W'(2);  // count to stage C stamp
  localparam logic signed [BOUND_W-1:0] TOL = BOUND_W'(IMAGE_TOL);

  typedef struct packed {
    logic               valid;
    logic               rise;
    logic               late;
    logic [STAMP_W-1:0] stamp;
    logic [CODE_W-1:0]  code;
    res_e               res;
    walk_sel_t          walk;
    logic               cluster;
  } new_edge_t;

  // STAGE A: INPUT REGISTER
  // A snapshot is taken in only when it holds a transition, an error or a
  // level change, or brings a new configuration. A quiet snapshot of the
  // same configuration only ends the previous snapshot's edges, which
  // prev_valid_a records, so it leaves every other register as it is.
  // The configuration is compared with the copies kept in stage B rather than
  // with cfg_a, because synthesis drops an enable that only guards against
  // loading the value already held. The snapshot after a change is then taken
  // in as well.
  enc_out_t               enc_a;
  fe_cfg_t                cfg_a;
  logic     [STAMP_W-1:0] stamp_a;
  fe_cfg_t                cfg_taken;  // configuration of the last snapshot through stage B
  logic                   load_a;
  logic                   snap_valid_a;
  logic                   prev_valid_a;  // the snapshot before this one was taken in

  assign load_a = (i_enc.found != '0) || i_enc.more || i_enc.err || (i_enc.level != enc_a.level) ||
      (i_cfg != cfg_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_a <= 1'b0;
      prev_valid_a <= 1'b0;
    end else begin
      snap_valid_a <= load_a;
      prev_valid_a <= snap_valid_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_a <= '0;
      cfg_a <= '0;
    end else if (load_a) begin
      enc_a <= i_enc;
      cfg_a <= i_cfg;
    end
  end

  // The stamp is data behind snap_valid_a and is left out of reset, which
  // keeps the reset tree off its load path.
  always_ff @(posedge i_clk) begin
    if (load_a) begin
      stamp_a <= i_count - STAMP_OFFSET;
    end
  end

  // STAGE B: CLASSIFICATION STATE
  logic                  history_r;  // previous snapshot was enabled
  logic                  level_r;
  logic [           1:0] prev_count_r;
  logic [    CODE_W-1:0] prev_pos_r;  // raw position nearest tap 0
  logic [SPAN_ACC_W-1:0] span_acc_r;
  logic [  P0_ACC_W-1:0] p0_acc_r;
  logic                  p0_measured_r;
  logic                  cfg_seen_r;
  logic [    CODE_W-1:0] span_cfg_r;
  res_e                  res_cfg_r;
  logic [           1:0] prev_count;  // new edges of the snapshot just before, if any

  // Span and P0 restart
  logic                  restart;
  logic [    CODE_W-1:0] span_measured;
  logic [    CODE_W-1:0] p0;
  logic                  p0_valid;

  assign prev_count    = prev_valid_a ? prev_count_r : 2'd0;
  assign restart       = !cfg_seen_r || (cfg_a.tdl_span != span_cfg_r) || (cfg_a.res != res_cfg_r);
  assign span_measured = span_acc_r[SPAN_ACC_W-1:SPAN_FRAC];
  assign p0            = p0_acc_r[P0_ACC_W-1:P0_FRAC];
  assign p0_valid      = p0_measured_r && !restart;

  // Image window
  // An image lies one period beyond its edge, which is P0 taps for an edge
  // near tap 0 and S taps on average. With uneven bins the distance moves
  // between the two along the line, so the window spans both plus the INL.
  // The window is set from this snapshot's state and checked against the
  // snapshot arriving at i_enc in the same cycle, so that stage B only reads
  // registered flags. It still holds for the next snapshot whenever that one
  // has a previous edge to match: a lone image that moves S or P0 leaves no
  // new edge behind, and a TDL_SPAN or resolution change in the next snapshot
  // takes the window from i_cfg instead. A quiet snapshot in between clears
  // the previous edges, so the flags are unused.
  logic                      low_from_p0;
  logic                      high_from_p0;
  logic                      restart_next;
  logic        [ CODE_W-1:0] low_measured;
  logic        [ CODE_W-1:0] high_measured;
  logic        [        1:0] in_window_r  [2];  // [new position][previous position]

  function automatic logic in_window(input logic signed [BOUND_W-1:0] distance,
                                     input logic [CODE_W-1:0] low_base,
                                     input logic [CODE_W-1:0] high_base);
    logic signed [BOUND_W-1:0] low_limit;
    logic signed [BOUND_W-1:0] high_limit;
    low_limit  = $signed({3'b000, low_base}) - TOL;
    high_limit = $signed({3'b000, high_base}) + TOL;
    return (distance >= low_limit) && (distance <= high_limit);
  endfunction

  // P0 is compared with the measured span only, because a valid P0 excludes
  // a restart. The compare then runs beside the restart decode.
  assign low_from_p0 = p0_measured_r && (p0 < span_measured);
  assign high_from_p0 = p0_measured_r && (p0 > span_measured);
  assign restart_next = (i_cfg.tdl_span != cfg_a.tdl_span) || (i_cfg.res != cfg_a.res);
  assign low_measured = low_from_p0 ? p0 : span_measured;
  assign high_measured = high_from_p0 ? p0 : span_measured;

  // The distance from the previous position is tested against the window of
  // each base (a span change in i_cfg, a restart, or the measured span and
  // P0), and the two restart decodes select among the results. Decoding the
  // restarts in front of the base select and the limit adders missed the
  // clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_window_r <= '{default: '0};
    end else if (load_a) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          logic signed [BOUND_W-1:0] distance;
          distance = $signed({3'b000, i_enc.pos[i]}) - $signed({3'b000, enc_a.pos[j]});
          in_window_r[i][j] <= restart_next ? in_window(distance, i_cfg.tdl_span, i_cfg.tdl_span)
              : restart ? in_window(distance, cfg_a.tdl_span, cfg_a.tdl_span)
              : in_window(distance, low_measured, high_measured);
        end
      end
    end
  end

  // Image match
  logic [1:0] match;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      match[i] = 1'b0;
      for (int j = 0; j < 2; j++) begin
        if ((2'(j) < prev_count) && in_window_r[i][j]) begin
          match[i] = enc_a.found[i];
        end
      end
    end
  end

  // New-edge count
  logic [1:0] visible;
  logic [1:0] matched;
  logic [1:0] old_count;
  logic [1:0] new_by_match;
  logic       parity;
  logic [1:0] new_count;
  logic       contradiction;

  assign visible = 2'(enc_a.found[0]) + 2'(enc_a.found[1]) + 2'(enc_a.more);
  assign matched = 2'(match[0]) + 2'(match[1]) + 2'(enc_a.more);
  assign old_count = (matched < prev_count) ? matched : prev_count;
  assign new_by_match = visible - old_count;
  assign parity = enc_a.level ^ level_r;

  always_comb begin
    new_count     = 2'd0;
    contradiction = 1'b0;
    if (!cfg_a.enable) begin
      new_count = 2'd0;
    end else if (!history_r) begin
      new_count     = (visible > 2'd2) ? 2'd2 : visible;
      contradiction = (visible > 2'd2);
    end else if (!parity) begin
      // An unmatched lone transition under even parity is an image whose
      // position the span did not predict well, so it is taken as old.
      case (new_by_match)
        2'd0, 2'd1: new_count = 2'd0;
        2'd2: new_count = 2'd2;
        default: begin
          new_count     = 2'd2;
          contradiction = 1'b1;
        end
      endcase
    end else begin
      case (new_by_match)
        2'd0: begin
          new_count     = enc_a.found[0] ? 2'd1 : 2'd0;
          contradiction = 1'b1;
        end
        2'd1: new_count = 2'd1;
        2'd2: begin
          new_count     = (prev_count > old_count) ? 2'd1 : 2'd2;
          contradiction = 1'b1;
        end
        default: begin
          new_count     = 2'd2;
          contradiction = 1'b1;
        end
      endcase
    end
  end

  // Coarse correction
  new_edge_t [1:0] candidate;  // per visible transition, [0] nearest tap 0
  new_edge_t [1:0] edge_nxt;  // [0] older
  logic            snap_err;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      candidate[i].valid = 1'b1;
      candidate[i].rise  = enc_a.rise[i];
      candidate[i].late  = p0_valid && (enc_a.pos[i] >= p0);
      candidate[i].stamp = candidate[i].late ? stamp_a - 1'b1 : stamp_a;
      candidate[i].code  = candidate[i].late ? enc_a.pos[i] - p0 : enc_a.pos[i];
      candidate[i].res   = cfg_a.res;
      candidate[i].walk  = cfg_a.walk;
      candidate[i].cluster = cfg_a.cluster;
    end
  end

  always_comb begin
    edge_nxt = '0;
    case (new_count)
      2'd1: edge_nxt[0] = candidate[0];
      2'd2: begin
        edge_nxt[0] = candidate[1];
        edge_nxt[1] = candidate[0];
      end
      default: edge_nxt = '0;
    endcase
  end

  assign snap_err = cfg_a.enable && (enc_a.err || contradiction);

  // Span and P0 measurement
  logic                  lone_image;
  logic [    CODE_W-1:0] sample;
  logic [SPAN_ACC_W-1:0] span_acc_nxt;
  logic [  P0_ACC_W-1:0] p0_acc_nxt;

  assign lone_image = snap_valid_a && cfg_a.enable && history_r && !parity && enc_a.found[0] &&
      !enc_a.found[1] && !enc_a.more && !enc_a.err && (prev_count == 2'd1) &&
      (enc_a.pos[0] > prev_pos_r);
  assign sample = enc_a.pos[0] - prev_pos_r;
  assign span_acc_nxt = span_acc_r - (span_acc_r >> SPAN_FRAC) + SPAN_ACC_W'(sample);
  assign p0_acc_nxt = p0_measured_r ? p0_acc_r - (p0_acc_r >> P0_FRAC) + P0_ACC_W'(sample) : {sample, 2'b10};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_seen_r    <= 1'b0;
      span_cfg_r    <= '0;
      res_cfg_r     <= RES_FULL;
      span_acc_r    <= '0;
      p0_acc_r      <= '0;
      p0_measured_r <= 1'b0;
    end else if (snap_valid_a) begin
      cfg_seen_r <= 1'b1;
      span_cfg_r <= cfg_a.tdl_span;
      res_cfg_r  <= cfg_a.res;
      if (restart) begin
        span_acc_r    <= {cfg_a.tdl_span, 4'b1000};
        p0_acc_r      <= {cfg_a.tdl_span, 2'b10};
        p0_measured_r <= 1'b0;
      end else if (lone_image) begin
        span_acc_r <= span_acc_nxt;
        if (prev_pos_r <= CODE_W'(P0_NEAR_TAPS)) begin
          p0_acc_r      <= p0_acc_nxt;
          p0_measured_r <= 1'b1;
        end
      end
    end
  end

  // Parity history and previous new edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r    <= 1'b0;
      level_r      <= 1'b0;
      prev_count_r <= '0;
      prev_pos_r   <= '0;
    end else if (snap_valid_a) begin
      history_r    <= cfg_a.enable;
      level_r      <= enc_a.level;
      prev_count_r <= new_count;
      prev_pos_r   <= enc_a.pos[0];
    end
  end

  // Stage B output register
  // The edge mode is decoded here so that the pairing stage starts from two
  // flags instead of comparing the mode field on every path. The mode flags
  // follow cfg_a, which only changes with a snapshot taken in.
  new_edge_t  [          1:0] edge_b;
  logic       [          1:0] edge_valid_b;
  logic                       err_b;
  logic                       tot_mode_b;
  logic                       pass_fall_b;  // falling edges leave as EDGE_TRAIL records
  edge_mode_e                 edge_mode_b;
  logic                       bypass_b;
  logic       [TOT_CYC_W-1:0] tot_max_b;
  walk_sel_t                  walk_b;
  logic                       cluster_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_valid_b <= '0;
      err_b        <= 1'b0;
    end else begin
      edge_valid_b <= {edge_nxt[1].valid, edge_nxt[0].valid} & {2{snap_valid_a}};
      err_b        <= snap_valid_a && snap_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_mode_b  <= 1'b0;
      pass_fall_b <= 1'b0;
      edge_mode_b <= EMODE_LEAD;
      bypass_b    <= 1'b0;
      tot_max_b   <= '0;
      walk_b      <= '0;
      cluster_b   <= 1'b0;
    end else if (snap_valid_a) begin
      tot_mode_b  <= cfg_a.enable && (cfg_a.edge_mode == EMODE_TOT);
      pass_fall_b <= (cfg_a.edge_mode == EMODE_LEAD_TRAIL);
      edge_mode_b <= cfg_a.edge_mode;
      bypass_b    <= cfg_a.bypass;
      tot_max_b   <= cfg_a.tot_max;
      walk_b      <= cfg_a.walk;
      cluster_b   <= cfg_a.cluster;
    end
  end

  always_comb begin
    cfg_taken           = '0;
    cfg_taken.enable    = history_r;
    cfg_taken.edge_mode = edge_mode_b;
    cfg_taken.res       = res_cfg_r;
    cfg_taken.bypass    = bypass_b;
    cfg_taken.tot_max   = tot_max_b;
    cfg_taken.tdl_span  = span_cfg_r;
    cfg_taken.walk      = walk_b;
    cfg_taken.cluster   = cluster_b;
  end

  // The edges load with every snapshot taken in, so that the enable comes
  // from a register rather than from the classification.
  always_ff @(posedge i_clk) begin
    if (snap_valid_a) begin
      edge_b <= edge_nxt;
    end
  end

  // Leading edges for the coincidence trigger and clustering
  // They are taken from the classified edges, so a pulse's rising edge is
  // flagged in TOT mode as soon as it is found. The cluster bit is that of
  // the same snapshot, which every leading record of a flagged edge carries.
  always_comb begin
    o_lead = '0;
    for (int i = 0; i < 2; i++) begin
      if (edge_valid_b[i] && edge_b[i].rise) begin
        o_lead.late |= edge_b[i].late;
        o_lead.now  |= !edge_b[i].late;
      end
    end
  end

  assign o_lead_cluster = cluster_b;

  // STAGE C: EDGE MODES AND TOT PAIRING
  // Pairing is written out case by case instead of walking over the two
  // edges, so that every record and flag is a few gates from the registers.
  // It relies on two facts: a second edge comes only with a first one, and
  // after the first edge a pulse is open exactly when that edge rises.
  // The pulse age is the count less a base taken when the pulse opens, so
  // that no register counts while the line is quiet.
  logic                  open_r;
  new_edge_t             lead_r;
  logic                  lead_err_r;
  logic      [AGE_W-1:0] age_base_r;  // leading stamp plus the count's lead on stage C
  logic      [AGE_W-1:0] age;  // nominal cycle of the snapshot in stage C minus leading stamp
  logic                  age_over_r;  // age is beyond TOT_MAX
  logic                  late_over_r;  // age - 1 is beyond TOT_MAX, for a late trailing edge
  logic                  drop_fall_r;  // trailing edge of an overflowed pulse still to come

  new_edge_t [      1:0] edge_c;
  logic      [      1:0] rising;
  logic      [      1:0] falling;
  logic      [AGE_W-1:0] tot_max;
  logic      [AGE_W-1:0] tot_max_next;  // TOT_MAX of the snapshot in stage B

  always_comb begin
    edge_c = edge_b;
    for (int k = 0; k < 2; k++) begin
      edge_c[k].valid = edge_valid_b[k];
    end
  end

  assign age          = AGE_W'(i_count) - age_base_r;
  assign rising[0]    = edge_c[0].valid && edge_c[0].rise;
  assign rising[1]    = edge_c[1].valid && edge_c[1].rise;
  assign falling[0]   = edge_c[0].valid && !edge_c[0].rise;
  assign falling[1]   = edge_c[1].valid && !edge_c[1].rise;
  assign tot_max      = AGE_W'(tot_max_b);
  assign tot_max_next = AGE_W'(cfg_a.tot_max);

  function automatic fe_rec_t single_record(input logic rise, input logic [STAMP_W-1:0] stamp,
                                            input logic [CODE_W-1:0] code, input logic err,
                                            input logic bypass, input res_e res,
                                            input walk_sel_t walk, input logic cluster);
    fe_rec_t record;
    record           = '0;
    record.edge_type = rise ? EDGE_LEAD : EDGE_TRAIL;
    record.stamp     = stamp;
    record.code      = code;
    record.enc_err   = err;
    record.bypass    = bypass;
    record.res       = res;
    record.walk      = walk;
    record.cluster   = rise && cluster;
    return record;
  endfunction

  function automatic fe_rec_t pulse_record(
      input logic [STAMP_W-1:0] stamp, input logic [CODE_W-1:0] code,
      input logic [TOT_CYC_W-1:0] width, input logic [CODE_W-1:0] trail_code, input logic overflow,
      input logic err, input logic bypass, input res_e res, input walk_sel_t walk,
      input logic cluster);
    fe_rec_t record;
    record            = '0;
    record.edge_type  = EDGE_TOT;
    record.stamp      = stamp;
    record.code       = code;
    record.tot_cycles = width;
    record.trail_code = trail_code;
    record.enc_err    = err;
    record.tot_ovf    = overflow;
    record.bypass     = bypass;
    record.res        = res;
    record.walk       = walk;
    record.cluster    = cluster;
    return record;
  endfunction

  // Open pulse after the snapshot
  logic      open_end;
  logic      fresh;  // a leading edge opened by this snapshot is still the lead
  new_edge_t lead_nxt;
  logic      lead_err_nxt;
  logic      end_over;
  logic      open_nxt;

  assign open_end = edge_c[1].valid ? edge_c[1].rise : edge_c[0].valid ? edge_c[0].rise : open_r;
  assign fresh = rising[0] || rising[1];
  assign lead_nxt = rising[1] ? edge_c[1] : rising[0] ? edge_c[0] : lead_r;
  assign lead_err_nxt = fresh ? err_b : lead_err_r;
  assign end_over = fresh ? (lead_nxt.late && (tot_max == '0)) : age_over_r;
  assign open_nxt = tot_mode_b && open_end && !end_over;

  // Candidate records, in the order they leave
  fe_rec_t [3:0] cand;
  logic    [3:0] cand_valid;
  logic          close_lead;  // the first edge ends the open pulse within TOT_MAX
  logic          close_fresh;  // the second edge ends the pulse the first one opened
  logic          fresh_width;
  logic          orphan;
  logic          drop_fall_nxt;

  assign close_lead  = falling[0] && !(edge_c[0].late ? late_over_r : age_over_r);
  assign fresh_width = edge_c[0].late && !edge_c[1].late;
  assign close_fresh = falling[1] && !(fresh_width && (tot_max == '0));

  always_comb begin
    fe_rec_t lead_overflow;
    lead_overflow = pulse_record(lead_r.stamp, lead_r.code, tot_max_b, '0, 1'b1, lead_err_r | err_b,
                                 bypass_b, lead_r.res, lead_r.walk, lead_r.cluster);

    // Leaving TOT mode or disable
    cand[0] = lead_overflow;
    cand_valid[0] = !tot_mode_b && open_r;

    // New edges
    if (tot_mode_b) begin
      cand[1] = lead_overflow;
      if (close_lead) begin
        cand[1] = pulse_record(
          lead_r.stamp,
          lead_r.code,
          TOT_CYC_W'(age - AGE_W'(edge_c[0].late)),
          edge_c[0].code,
          1'b0,
          lead_err_r | err_b,
          bypass_b,
          lead_r.res,
          lead_r.walk,
          lead_r.cluster
        );
      end
      cand[2] = pulse_record(edge_c[0].stamp, edge_c[0].code, tot_max_b, '0, 1'b1, err_b, bypass_b,
                             edge_c[0].res, edge_c[0].walk, edge_c[0].cluster);
      if (close_fresh) begin
        cand[2] = pulse_record(
          edge_c[0].stamp,
          edge_c[0].code,
          TOT_CYC_W'(fresh_width),
          edge_c[1].code,
          1'b0,
          err_b,
          bypass_b,
          edge_c[0].res,
          edge_c[0].walk,
          edge_c[0].cluster
        );
      end
      cand_valid[1] = edge_c[0].valid && open_r;
      cand_valid[2] = edge_c[1].valid && rising[0];
    end else begin
      cand[1] = single_record(edge_c[0].rise, edge_c[0].stamp, edge_c[0].code, err_b, bypass_b,
                              edge_c[0].res, edge_c[0].walk, edge_c[0].cluster);
      cand[2] = single_record(edge_c[1].rise, edge_c[1].stamp, edge_c[1].code, err_b, bypass_b,
                              edge_c[1].res, edge_c[1].walk, edge_c[1].cluster);
      cand_valid[1] = rising[0] || (falling[0] && pass_fall_b);
      cand_valid[2] = rising[1] || (falling[1] && pass_fall_b);
    end

    // Overflow of a pulse still open
    cand[3] = pulse_record(
      lead_nxt.stamp,
      lead_nxt.code,
      tot_max_b,
      '0,
      1'b1,
      lead_err_nxt | err_b,
      bypass_b,
      lead_nxt.res,
      lead_nxt.walk,
      lead_nxt.cluster
    );
    cand_valid[3] = tot_mode_b && open_end && end_over;
  end

  assign orphan = tot_mode_b && ((falling[0] && !open_r && !drop_fall_r) ||
                                 (falling[1] && !rising[0] && !(open_r && drop_fall_r)));

  always_comb begin
    drop_fall_nxt = 1'b0;
    if (!edge_c[0].valid) begin
      drop_fall_nxt = drop_fall_r;
    end else if (!edge_c[1].valid) begin
      drop_fall_nxt = falling[0] && open_r && drop_fall_r;
    end
    drop_fall_nxt = tot_mode_b && (drop_fall_nxt || cand_valid[3]);
  end

  // Pulse age for the next snapshot
  // Both overflow flags are compared here against the TOT_MAX of the next
  // snapshot, so that stage C reads them from registers. The next age is
  // age + 1, which is beyond TOT_MAX exactly when age is at least TOT_MAX.
  // An open pulse closes by TOT_MAX + 1, so the age never wraps while it
  // matters.
  logic [AGE_W-1:0] age_base_nxt;
  logic             age_over_nxt;
  logic             late_over_nxt;

  assign age_base_nxt = AGE_W'(lead_nxt.stamp + STAGE_C_OFFSET);

  always_comb begin
    if (fresh) begin
      age_over_nxt  = lead_nxt.late ? (tot_max_next <= AGE_W'(1)) : (tot_max_next == '0);
      late_over_nxt = lead_nxt.late && (tot_max_next == '0);
    end else begin
      age_over_nxt  = age >= tot_max_next;
      late_over_nxt = age > tot_max_next;
    end
  end

  // Output packing
  // Three records are due when a snapshot leaves TOT mode for LEAD_TRAIL
  // with a pulse open and brings two new edges. The ports take two, so the
  // newest record is dropped and reported on o_rec_drop to be counted lost.
  fe_rec_t [1:0] rec_nxt;
  logic    [1:0] rec_valid_nxt;
  logic          rec_drop_nxt;
  logic          drop_wait_nxt;

  always_comb begin
    logic [2:0] total;
    total = 3'(cand_valid[0]) + 3'(cand_valid[1]) + 3'(cand_valid[2]) + 3'(cand_valid[3]);
    rec_valid_nxt[0] = |cand_valid;
    rec_valid_nxt[1] = total >= 3'd2;
    rec_drop_nxt = total >= 3'd3;
    rec_nxt[0] = cand_valid[0] ? cand[0] : cand_valid[1] ? cand[1] : cand_valid[2] ? cand[2] : cand[3];
    rec_nxt[1] = cand[3];
    if (cand_valid[0] && cand_valid[1]) begin
      rec_nxt[1] = cand[1];
    end else if ((cand_valid[0] || cand_valid[1]) && cand_valid[2]) begin
      rec_nxt[1] = cand[2];
    end
  end

  // The dropped record is the third valid candidate. It is cand[3] whenever
  // that one is valid, because cand[3] excludes cand[0].
  assign drop_wait_nxt = rec_drop_nxt && (cand_valid[3] ? cand[3].cluster : cand[2].cluster);

  // Open pulse seen by span completion
  // The oldest TOT stamp is that of the pulse open before the snapshot, or
  // else of the first rising edge in TOT mode, which every record of the
  // snapshot follows.
  logic               tot_open_nxt;
  logic [STAMP_W-1:0] tot_stamp_nxt;

  assign tot_open_nxt  = open_r || (tot_mode_b && fresh);
  assign tot_stamp_nxt = open_r ? lead_r.stamp : rising[0] ? edge_c[0].stamp : edge_c[1].stamp;

  // Stage C registers
  // The leading edge is held from the snapshot that opens its pulse, and the
  // TOT stamp loads only when it changes, so an open pulse loads nothing in
  // a quiet cycle.
  logic tot_stamp_load;

  assign tot_stamp_load = tot_open_nxt && (!o_tot_open || (tot_stamp_nxt != o_tot_stamp));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      age_over_r  <= 1'b0;
      late_over_r <= 1'b0;
      drop_fall_r <= 1'b0;
      o_rec_valid <= '0;
      o_enc_err   <= 1'b0;
      o_rec_drop  <= 1'b0;
      o_drop_wait <= 1'b0;
      o_tot_open  <= 1'b0;
    end else begin
      open_r      <= open_nxt;
      drop_fall_r <= drop_fall_nxt;
      o_rec_valid <= rec_valid_nxt;
      o_enc_err   <= err_b || orphan;
      o_rec_drop  <= rec_drop_nxt;
      o_drop_wait <= drop_wait_nxt;
      o_tot_open  <= tot_open_nxt;
      if (open_nxt) begin
        age_over_r  <= age_over_nxt;
        late_over_r <= late_over_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r     <= '0;
      lead_err_r <= 1'b0;
      age_base_r <= '0;
    end else if (open_nxt && fresh) begin
      lead_r     <= lead_nxt;
      lead_err_r <= lead_err_nxt;
      age_base_r <= age_base_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_valid_nxt[0]) begin
      o_rec[0] <= rec_nxt[0];
    end
    if (rec_valid_nxt[1]) begin
      o_rec[1] <= rec_nxt[1];
    end
    if (tot_stamp_load) begin
      o_tot_stamp <= tot_stamp_nxt;
    end
  end

  // ASSERTIONS
  function automatic logic not_after(input logic [STAMP_W-1:0] earlier,
                                     input logic [STAMP_W-1:0] later);
    logic [STAMP_W-1:0] distance;
    distance = later - earlier;
    return !distance[STAMP_W-1];
  endfunction

  property p_enc_found_ordered;
    @(posedge i_clk) disable iff (!i_rst_n) i_enc.found[1] |-> i_enc.found[0];
  endproperty
  a_enc_found_ordered :
  assert property (p_enc_found_ordered);

  property p_disabled_encoder_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !i_cfg.enable |-> (i_enc == '0);
  endproperty
  a_disabled_encoder_quiet :
  assert property (p_disabled_encoder_quiet);

  // The image bounds are taken one snapshot early, which holds only while
  // these two facts do.
  property p_lone_image_leaves_no_edge;
    @(posedge i_clk) disable iff (!i_rst_n) lone_image |=> (prev_count_r == 2'd0);
  endproperty
  a_lone_image_leaves_no_edge :
  assert property (p_lone_image_leaves_no_edge);

  property p_restart_foreseen;
    @(posedge i_clk) disable iff (!i_rst_n) snap_valid_a && (prev_count != 2'd0) |-> (restart == $past(
        restart_next
    ));
  endproperty
  a_restart_foreseen :
  assert property (p_restart_foreseen);

  property p_records_packed;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid[1] |-> o_rec_valid[0];
  endproperty
  a_records_packed :
  assert property (p_records_packed);

  property p_records_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) (&o_rec_valid) |-> not_after(
        o_rec[0].stamp, o_rec[1].stamp
    );
  endproperty
  a_records_in_order :
  assert property (p_records_in_order);

  property p_code_on_line(int slot);
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid[slot] |-> (o_rec[slot].code < CODE_W'(NUM_TAPS));
  endproperty
  a_code_on_line_0 :
  assert property (p_code_on_line(0));
  a_code_on_line_1 :
  assert property (p_code_on_line(1));

  property p_tot_record_covered(int slot);
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid[slot] && (o_rec[slot].edge_type == EDGE_TOT) |-> o_tot_open &&
        not_after(
        o_tot_stamp, o_rec[slot].stamp
    );
  endproperty
  a_tot_record_covered_0 :
  assert property (p_tot_record_covered(0));
  a_tot_record_covered_1 :
  assert property (p_tot_record_covered(1));

  property p_overflow_without_trail;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid[0] && o_rec[0].tot_ovf |-> (o_rec[0].trail_code == '0);
  endproperty
  a_overflow_without_trail :
  assert property (p_overflow_without_trail);

  property p_open_pulse_reported;
    @(posedge i_clk) disable iff (!i_rst_n) open_r |-> o_tot_open;
  endproperty
  a_open_pulse_reported :
  assert property (p_open_pulse_reported);

  property p_no_pulse_outside_tot;
    @(posedge i_clk) disable iff (!i_rst_n) !tot_mode_b |=> !open_r;
  endproperty
  a_no_pulse_outside_tot :
  assert property (p_no_pulse_outside_tot);

  property p_drop_with_full_ports;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_drop |-> (&o_rec_valid);
  endproperty
  a_drop_with_full_ports :
  assert property (p_drop_with_full_ports);

  // The pulse age is kept in AGE_W bits of the count, which holds while an
  // open pulse closes by TOT_MAX + 1.
  property p_open_pulse_age_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) open_r |-> (age <= AGE_W'(TOT_MAX_LIMIT + 1));
  endproperty
  a_open_pulse_age_bounded :
  assert property (p_open_pulse_age_bounded);

  property p_lead_cycle(int slot);
    @(posedge i_clk) disable iff (!i_rst_n) edge_valid_b[slot] && edge_b[slot].rise |->
        (edge_b[slot].stamp == i_count - STAMP_W'(COINC_FLAG_LATENCY - COUNT_LAG) - STAMP_W'(edge_b[slot].late));
  endproperty
  a_lead_cycle_0 :
  assert property (p_lead_cycle(0));
  a_lead_cycle_1 :
  assert property (p_lead_cycle(1));

  property p_open_pulse_not_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) open_r |-> !drop_fall_r;
  endproperty
  a_open_pulse_not_dropped :
  assert property (p_open_pulse_not_dropped);

  property p_three_candidates_at_most;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(cand_valid) <= 3;
  endproperty
  a_three_candidates_at_most :
  assert property (p_three_candidates_at_most);

  property p_one_rising_edge;
    @(posedge i_clk) disable iff (!i_rst_n)
        !(edge_valid_b[0] && edge_b[0].rise && edge_valid_b[1] && edge_b[1].rise);
  endproperty
  a_one_rising_edge :
  assert property (p_one_rising_edge);

  property p_trail_never_waits(int slot);
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid[slot] && (o_rec[slot].edge_type == EDGE_TRAIL) |-> !o_rec[slot].cluster;
  endproperty
  a_trail_never_waits_0 :
  assert property (p_trail_never_waits(0));
  a_trail_never_waits_1 :
  assert property (p_trail_never_waits(1));

  property p_no_decision_yet(int slot);
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid[slot] |-> (o_rec[slot].dec == '0);
  endproperty
  a_no_decision_yet_0 :
  assert property (p_no_decision_yet(0));
  a_no_decision_yet_1 :
  assert property (p_no_decision_yet(1));

  property p_drop_wait_with_drop;
    @(posedge i_clk) disable iff (!i_rst_n) o_drop_wait |-> o_rec_drop;
  endproperty
  a_drop_wait_with_drop :
  assert property (p_drop_wait_with_drop);

  // Flags and waiting records
  // The stamps of rising edges flagged with the cluster bit queue up here.
  // Each record with .cluster, on the ports or dropped, must take the oldest
  // one, and once the records of a cycle are out, only the flag of a pulse
  // still open may be left.
  localparam int FLAG_DEPTH = 4;
  localparam int FLAG_COUNT_W = $clog2(FLAG_DEPTH + 1);

  logic [FLAG_DEPTH-1:0][STAMP_W-1:0] flag_stamp_r;
  logic [FLAG_DEPTH-1:0][STAMP_W-1:0] flag_stamp_nxt;
  logic [FLAG_COUNT_W-1:0] flag_count_r;
  logic [FLAG_COUNT_W-1:0] flag_count_nxt;
  logic [FLAG_COUNT_W-1:0] flag_left;
  logic [STAMP_W-1:0] drop_stamp_r;  // stamp of the record on o_rec_drop
  logic flag_new;
  logic [STAMP_W-1:0] flag_new_stamp;
  logic [2:0] wait_out;  // o_rec[0], o_rec[1], dropped
  logic [2:0][STAMP_W-1:0] wait_stamp;
  logic [FLAG_COUNT_W-1:0] wait_count;
  logic flags_in_order;

  always_ff @(posedge i_clk) begin
    drop_stamp_r <= cand_valid[3] ? cand[3].stamp : cand[2].stamp;
  end

  always_comb begin
    flag_new = 1'b0;
    flag_new_stamp = '0;
    for (int i = 0; i < 2; i++) begin
      if (edge_valid_b[i] && edge_b[i].rise) begin
        flag_new = cluster_b;
        flag_new_stamp = edge_b[i].stamp;
      end
    end
  end

  always_comb begin
    wait_out[0] = o_rec_valid[0] && o_rec[0].cluster;
    wait_out[1] = o_rec_valid[1] && o_rec[1].cluster;
    wait_out[2] = o_drop_wait;
    wait_stamp = {drop_stamp_r, o_rec[1].stamp, o_rec[0].stamp};
    wait_count = '0;
    flags_in_order = 1'b1;
    for (int k = 0; k < 3; k++) begin
      if (wait_out[k]) begin
        flags_in_order &= (wait_count < flag_count_r) && (flag_stamp_r[wait_count] == wait_stamp[k]);
        wait_count += 1'b1;
      end
    end
  end

  always_comb begin
    flag_left = (wait_count < flag_count_r) ? flag_count_r - wait_count : '0;
    for (int k = 0; k < FLAG_DEPTH; k++) begin
      flag_stamp_nxt[k] = (k + int'(wait_count) < FLAG_DEPTH) ? flag_stamp_r[k+int'(wait_count)] : '0;
    end
    flag_count_nxt = flag_left;
    if (flag_new && (flag_left < FLAG_COUNT_W'(FLAG_DEPTH))) begin
      flag_stamp_nxt[flag_left] = flag_new_stamp;
      flag_count_nxt = flag_left + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_count_r <= '0;
    end else begin
      flag_count_r <= flag_count_nxt;
    end
    flag_stamp_r <= flag_stamp_nxt;
  end

  property p_waiting_record_in_flag_order;
    @(posedge i_clk) disable iff (!i_rst_n) flags_in_order;
  endproperty
  a_waiting_record_in_flag_order :
  assert property (p_waiting_record_in_flag_order);

  property p_flag_left_only_for_open_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) flag_left == FLAG_COUNT_W'(open_r && lead_r.cluster);
  endproperty
  a_flag_left_only_for_open_pulse :
  assert property (p_flag_left_only_for_open_pulse);

endmodule
