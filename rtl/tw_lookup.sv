// Per-group conversion of raw codes into fine times and TOT widths.
module tw_lookup
  import tw_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic      [STAMP_W-1:0] i_count,
    input  logic                    i_rec_valid,
    input  arb_rec_t                i_rec,
    output logic                    o_rec_ready,
    input  logic                    i_buf_ready,
    output tbl_req_t                o_req,
    input  tbl_rsp_t                i_rsp,
    output logic                    o_hit_valid,
    output conv_hit_t               o_hit,
    output logic      [STAMP_W-1:0] o_oldest_stamp,
    output logic                    o_busy,
    output logic                    o_snoop_valid,
    output logic      [ CHAN_W-1:0] o_snoop_channel,
    output logic      [ CODE_W-1:0] o_snoop_code,
    output res_e                    o_snoop_res
);

  // Slot 0 issues the table read, slot TBL_LATENCY meets its response and
  // slot TBL_LATENCY + 1 is the output register.
  localparam int RSP_SLOT = TBL_LATENCY;
  localparam int NUM_SLOTS = TBL_LATENCY + 2;
  localparam int FRACTION = 2 ** FINE_W;

  typedef struct packed {
    logic second;  // trailing read of a TOT record
    logic last;  // the record leaves after this slot
    logic read;  // a table read was issued
    arb_rec_t rec;
  } slot_t;

  // REQUEST SLOT
  logic tot_pending;
  logic rec_ready_core;
  logic accept;
  logic entry_valid;
  slot_t entry;
  logic req_valid_r;
  slot_t req_r;

  // DELAY SLOTS
  logic [RSP_SLOT:1] delay_valid_r;
  slot_t [RSP_SLOT:1] delay_r;
  slot_t head;
  logic head_valid;

  // CONVERSION
  logic lead_cal_r;
  logic [F_W-1:0] lead_f_r;
  logic head_tot;
  logic head_cal;
  logic [F_W-1:0] f_lead;
  logic [F_W:0] f_difference;
  logic [TOT_CYC_W:0] cycles_less;  // TOT cycles less one
  logic [TOT_CYC_W:0] width_cycles;
  conv_hit_t hit;
  logic hit_valid_r;
  conv_hit_t hit_r;

  // OLDEST STAMP
  logic [NUM_SLOTS-1:0] oldest_valid_r;
  logic [NUM_SLOTS-1:0][STAMP_W-1:0] oldest_stamp_r;

  // ACCEPT
  // A TOT record holds the request slot for its trailing read, so the next
  // record waits one cycle.
  assign tot_pending = req_valid_r && !req_r.second && (req_r.rec.rec.edge_type == EDGE_TOT);
  // The port is masked during reset, but the internal accept is not: every
  // register it feeds is reset anyway, and the reset input stays off the
  // path into the oldest-stamp compare.
  assign rec_ready_core = i_buf_ready && !tot_pending;
  assign o_rec_ready = i_rst_n && rec_ready_core;
  assign accept = i_rec_valid && rec_ready_core;

  always_comb begin
    entry = req_r;
    entry_valid = 1'b0;
    if (tot_pending) begin
      entry_valid  = 1'b1;
      entry.second = 1'b1;
      entry.last   = 1'b1;
      entry.read   = !req_r.rec.rec.tot_ovf;
    end else if (accept) begin
      entry_valid = 1'b1;
      entry.second = 1'b0;
      entry.last = (i_rec.rec.edge_type != EDGE_TOT);
      entry.read = 1'b1;
      entry.rec = i_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= entry_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_valid) begin
      req_r <= entry;
    end
  end

  // TABLE REQUEST AND SNOOP
  // An overflowed TOT record has no trailing code to read.
  assign o_req.valid = req_valid_r && req_r.read;
  assign o_req.channel = req_r.rec.channel;
  assign o_req.code = req_r.second ? req_r.rec.rec.trail_code : req_r.rec.rec.code;
  assign o_req.second = req_r.second;

  // Codes of records with ENC_ERR may sit in the wrong bin, and bypassed
  // records can still arrive after calibration is switched back on, so
  // neither is offered to the code-density engine.
  assign o_snoop_valid = o_req.valid && !req_r.rec.rec.enc_err && !req_r.rec.rec.bypass;
  assign o_snoop_channel = o_req.channel;
  assign o_snoop_code = o_req.code;
  assign o_snoop_res = req_r.rec.rec.res;

  // DELAY TO THE RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[RSP_SLOT-1:1], req_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      delay_r[1] <= req_r;
    end
    for (int k = 2; k <= RSP_SLOT; k++) begin
      if (delay_valid_r[k-1]) begin
        delay_r[k] <= delay_r[k-1];
      end
    end
  end

  assign head = delay_r[RSP_SLOT];
  assign head_valid = delay_valid_r[RSP_SLOT];

  // LEADING ENTRY OF A TOT RECORD
  always_ff @(posedge i_clk) begin
    if (head_valid && !head.last) begin
      lead_cal_r <= i_rsp.calibrated;
      lead_f_r   <= i_rsp.f;
    end
  end

  // CONVERSION
  // Raw or calibrated is decided once per record, from the leading read.
  assign head_tot = (head.rec.rec.edge_type == EDGE_TOT);
  assign head_cal = (head_tot ? lead_cal_r : i_rsp.calibrated) && !head.rec.rec.bypass;
  assign f_lead = head_tot ? lead_f_r : i_rsp.f;
  assign f_difference = {1'b0, f_lead} - {1'b0, i_rsp.f};
  // The borrow of the fine difference selects between the cycle counts, so
  // it does not ripple through a second subtraction.
  assign cycles_less = {1'b0, head.rec.rec.tot_cycles} - 1'b1;
  assign width_cycles = f_difference[F_W] ? cycles_less : {1'b0, head.rec.rec.tot_cycles};

  always_comb begin
    hit.stamp = head.rec.rec.stamp;
    hit.channel = head.rec.channel;
    hit.edge_type = head.rec.rec.edge_type;
    hit.flags.raw = !head_cal;
    hit.flags.enc_err = head.rec.rec.enc_err;
    hit.flags.tot_ovf = head.rec.rec.tot_ovf;
    hit.walk = head.rec.rec.walk;
    hit.dec = head.rec.rec.dec;
    hit.size_less = '0;

    if (head_cal) begin
      hit.fine = FINE_W'(FRACTION - int'(f_lead));
    end else begin
      hit.fine = FINE_W'(head.rec.rec.code);
    end

    // Width clamps at zero, which only calibration noise can reach.
    hit.width = '0;
    if (head_tot) begin
      if (head.rec.rec.tot_ovf) begin
        hit.width = '1;
      end else if (!head_cal) begin
        hit.width = {head.rec.rec.tot_cycles, 3'b000, head.rec.rec.trail_code};
      end else if (!width_cycles[TOT_CYC_W]) begin
        hit.width = {width_cycles[TOT_CYC_W-1:0], f_difference[F_W-1:0]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= head_valid && head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid && head.last) begin
      hit_r <= hit;
    end
  end

  assign o_hit_valid = hit_valid_r;
  assign o_hit = hit_r;

  // OLDEST STAMP
  // Entry k holds the oldest stamp of slots 0 to k. Every slot moves on each
  // cycle, so entry k takes entry k-1 against the record entering slot 0.
  // Stamps in flight lie within 2^15 of each other, so the package's
  // wrapped order applies.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= '0;
    end else begin
      oldest_valid_r[0] <= entry_valid;
      for (int k = 1; k < NUM_SLOTS; k++) begin
        oldest_valid_r[k] <= oldest_valid_r[k-1] || entry_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_valid) begin
      oldest_stamp_r[0] <= entry.rec.rec.stamp;
    end
    for (int k = 1; k < NUM_SLOTS; k++) begin
      if (oldest_valid_r[k-1] && (!entry_valid || stamp_older(
              oldest_stamp_r[k-1], entry.rec.rec.stamp
          ))) begin
        oldest_stamp_r[k] <= oldest_stamp_r[k-1];
      end else if (entry_valid) begin
        oldest_stamp_r[k] <= entry.rec.rec.stamp;
      end
    end
  end

  assign o_busy = oldest_valid_r[NUM_SLOTS-1];
  assign o_oldest_stamp = o_busy ? oldest_stamp_r[NUM_SLOTS-1] : i_count;

  // ASSERTIONS
  tot_takes_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tot_pending |-> !o_rec_ready)
  else $error("lookup: record accepted during a TOT trailing read");

  no_accept_without_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_buf_ready)
  else $error("lookup: record accepted while the buffer has no room");

  response_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp.valid == (head_valid && head.read))
  else $error("lookup: table response out of step with its request");

  tot_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.second && head.read |-> i_rsp.calibrated == lead_cal_r)
  else $error("lookup: TOT edges converted with different tables");

  code_on_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req.valid |-> (int'(o_req.code) < NUM_TAPS_MAX))
  else $error("lookup: code %0d beyond the line", o_req.code);

  hit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_valid |-> !$isunknown(o_hit))
  else $error("lookup: hit carries unknown bits");

  calibrated_fine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit_valid && !o_hit.flags.raw |-> (o_hit.fine != '0))
  else $error("lookup: calibrated fine time wrapped to zero");

  busy_when_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_hit_valid || req_valid_r || (delay_valid_r != '0)) |-> o_busy)
  else $error("lookup: record in flight while not busy");

  oldest_covers_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r |-> (STAMP_W'(i_count - o_oldest_stamp) >= STAMP_W'(i_count - req_r.rec.rec.stamp)))
  else $error("lookup: oldest stamp younger than the request slot");

  for (genvar k = 1; k <= RSP_SLOT; k++) begin : g_slot_checks
    oldest_covers_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        delay_valid_r[k] |->
        (STAMP_W'(i_count - o_oldest_stamp) >= STAMP_W'(i_count - delay_r[k].rec.rec.stamp)))
    else $error("lookup: oldest stamp younger than slot %0d", k);
  end

  oldest_covers_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit_valid |-> (STAMP_W'(i_count - o_oldest_stamp) >= STAMP_W'(i_count - o_hit.stamp)))
  else $error("lookup: oldest stamp younger than the output hit");

endmodule
