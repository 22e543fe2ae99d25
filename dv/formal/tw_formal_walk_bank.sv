// Proof wrapper of the time-walk banks: register block, bank state and unit.
module tw_formal_walk_bank (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // APB master
    input logic                      i_psel,
    input logic                      i_penable,
    input logic                      i_pwrite,
    input logic [              11:0] i_paddr,
    input logic [              31:0] i_pwdata,
    input logic [               3:0] i_pstrb,
    // frames, triggers and readout
    input logic                      i_frame_last,
    input logic                      i_switch_room,
    input logic                      i_trig_seen,
    input logic                      i_queue_empty,
    input logic                      i_emit_events,
    // words into the unit
    input logic                      i_word_valid,
    input logic [tw_pkg::WORD_W-1:0] i_word,
    input logic                      i_word_walk,
    input logic                      i_word_bank,
    input logic                      i_word_ready
);

  import tw_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int NUM_TAPS = 16;
  localparam int WORDS = NUM_CHANNELS * WALK_SEGMENTS;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int CLEAR_W = ADDR_W + 1;
  localparam int NUMBER_SINCE = 2 ** TRIG_LAT_W + TRIG_STAMP_LATENCY;  // 8,194
  localparam int QUIET_SINCE = 2 ** TRIG_LAT_W + 16;  // 8,208
  localparam int SINCE_W = $clog2(QUIET_SINCE + 1);
  localparam int FREE_CYCLES = 4;
  localparam int AGE_W = 3;
  localparam logic [FRAME_W-1:0] NUMBER_HALF = FRAME_W'(1) << (FRAME_W - 1);

  // RESET
  logic start_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  assign rst_n = i_rst_n && !start_r;

  // FRAMES AND TRIGGER NUMBERS
  // Frames have any length of one cycle or more. A trigger seen in cycle c
  // was at t = c - TRIG_STAMP_LATENCY and takes its number at the end of c.
  logic [FRAME_W-1:0] frame_r;
  logic frame_first_r = 1'b0;
  logic [EVENT_W-1:0] number_r;

  always_ff @(posedge i_clk) begin
    if (i_frame_last) frame_r <= frame_r + 1'b1;
    frame_first_r <= i_frame_last;
  end

  // Both numbers start anywhere and wrap, so the proof covers the wrap of
  // the release compare.
  always_ff @(posedge i_clk) begin
    if (i_trig_seen) number_r <= number_r + 1'b1;
  end

  // DESIGN
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  coinc_cfg_t coinc_cfg;
  logic irq;
  logic [WALK_BANKS-1:0] busy;
  logic clearing;
  walk_ctrl_t [WALK_BANKS-1:0] walk_ctrl;
  logic [WALK_BANKS-1:0] host_en;
  logic [WALK_BANKS-1:0] host_we;
  logic [WALK_BANKS-1:0][ADDR_W-1:0] host_addr;
  walk_seg_t [WALK_BANKS-1:0] host_wdata;
  walk_seg_t [WALK_BANKS-1:0] host_rdata;
  logic word_ready;
  logic out_valid;
  logic [WORD_W-1:0] out_word;

  tw_apb_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_test_mode    (1'b0),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (3'b000),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .i_frame_last   (i_frame_last),
      .i_frame_number (frame_r),
      .i_switch_room  (i_switch_room),
      .o_cfg          (cfg),
      .o_coinc_cfg    (coinc_cfg),
      .o_cluster_cfg  (),
      .o_cfg_change   (),
      .i_lost_inc     ('0),
      .i_enc_err      ('0),
      .i_trig_seen    (1'b0),
      .i_trig_lost    (1'b0),
      .i_coinc_found  (1'b0),
      .i_cluster_formed('0),
      .i_cluster_missed('0),
      .i_cal_channel  ('0),
      .i_cal_state    ('0),
      .i_cal_abandon  (1'b0),
      .i_table_swap   (1'b0),
      .i_gated        ('0),
      .o_irq          (irq),
      .i_walk_busy    (busy),
      .i_walk_clearing(clearing),
      .o_walk_ctrl    (walk_ctrl),
      .o_walk_en      (host_en),
      .o_walk_we      (host_we),
      .o_walk_addr    (host_addr),
      .o_walk_wdata   (host_wdata),
      .i_walk_rdata   (host_rdata)
  );

  tw_walk_busy u_walk_busy (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_frame      (frame_r),
      .i_bank       (cfg.walk.bank),
      .i_clearing   (clearing),
      .i_word_accept(i_word_valid && word_ready),
      .i_word       (i_word),
      .i_next_number(number_r),
      .i_queue_empty(i_queue_empty),
      .i_emit_events(i_emit_events),
      .o_busy       (busy)
  );

  tw_walk #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_word_valid(i_word_valid),
      .i_word      (i_word),
      .i_word_walk (i_word_walk),
      .i_word_bank (i_word_bank),
      .o_word_ready(word_ready),
      .o_word_valid(out_valid),
      .o_word      (out_word),
      .i_word_ready(i_word_ready),
      .i_walk_ctrl (walk_ctrl),
      .i_host_en   (host_en),
      .i_host_we   (host_we),
      .i_host_addr (host_addr),
      .i_host_wdata(host_wdata),
      .o_host_rdata(host_rdata),
      .o_clearing  (clearing)
  );

  // Only the bank decisions are checked here
  logic unused;
  assign unused = ^{prdata, pready, pslverr, cfg, coinc_cfg, irq, out_valid, out_word};

  // APB MASTER
  // The host keeps its transfer through reset, so an access phase can
  // follow a setup cycle that lay in reset.
  logic access_due_r = 1'b0;
  logic [48:0] transfer_r;

  always_ff @(posedge i_clk) begin
    access_due_r <= i_psel && (!i_penable || !pready);
    transfer_r   <= {i_paddr, i_pwrite, i_pwdata, i_pstrb};
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
    if (!i_psel) assume (!i_penable);
    assume ((i_psel && i_penable) == access_due_r);
    if (access_due_r) assume ({i_paddr, i_pwrite, i_pwdata, i_pstrb} == transfer_r);
  end

  // CLEARING PASS
  // The pass runs in cycles 0 to WORDS - 1 after every reset.
  logic [CLEAR_W-1:0] cleared_r;
  logic clear_running;

  always_ff @(posedge i_clk) begin
    if (!rst_n) cleared_r <= '0;
    else if (clear_running) cleared_r <= cleared_r + 1'b1;
  end

  assign clear_running = (cleared_r < CLEAR_W'(WORDS));

  // NUMBER ORDER
  // Of two numbers less than 2^39 apart, the newer one lies less than 2^39
  // ahead of the other, modulo 2^40.
  function automatic logic newer(input logic [FRAME_W-1:0] number, input logic [FRAME_W-1:0] than);
    logic [FRAME_W-1:0] distance;
    distance = number - than;
    return !distance[FRAME_W-1];
  endfunction

  // BANK IN FORCE AND BANK LEFT
  // The bank that MODE.walk_bank leaves at boundary B stays busy until the
  // unit takes in the header of a frame from B on, or the header of an
  // event whose trigger lies at B + 8,192 or later, or a cycle from
  // B + 8,208 on finds triggered output and an empty readout queue.
  logic in_force;
  logic in_force_prev_r;
  logic switch_now;
  logic left_r;
  logic left;
  logic [FRAME_W-1:0] left_frame_r;
  logic [FRAME_W-1:0] left_frame;
  logic [SINCE_W-1:0] since_r;
  logic [SINCE_W-1:0] since;
  logic late_valid_r;
  logic [EVENT_W-1:0] late_number_r;
  header_word_t in_header;
  logic header_in;
  logic release_frame;
  logic release_event;
  logic release_quiet;
  logic released;
  logic [AGE_W-1:0] free_age_r;

  assign in_force = cfg.walk.bank;
  assign switch_now = rst_n && (in_force != in_force_prev_r);
  assign left = switch_now || left_r;
  assign left_frame = switch_now ? frame_r : left_frame_r;
  assign since = switch_now ? '0 : since_r;

  assign in_header = i_word;
  assign header_in = i_word_valid && word_ready && (in_header.tag == TAG_HEADER);
  assign release_frame = header_in && !in_header.is_event && newer(in_header.number, left_frame);
  assign release_event = header_in && in_header.is_event && !switch_now && late_valid_r && newer(
      in_header.number, late_number_r
  );
  assign release_quiet = (since == SINCE_W'(QUIET_SINCE)) && i_emit_events && i_queue_empty;
  assign released = left && (release_frame || release_event || release_quiet);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_force_prev_r <= 1'b0;
      left_r <= 1'b0;
      since_r <= '0;
      late_valid_r <= 1'b0;
      free_age_r <= '1;
    end else begin
      in_force_prev_r <= in_force;
      left_r <= left && !released;
      if (left && since != SINCE_W'(QUIET_SINCE)) since_r <= since + 1'b1;
      if (switch_now) late_valid_r <= 1'b0;
      else if (left && since == SINCE_W'(NUMBER_SINCE)) late_valid_r <= 1'b1;
      if (released) free_age_r <= '0;
      else if (free_age_r != '1) free_age_r <= free_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (switch_now) left_frame_r <= frame_r;
    if (left && !switch_now && since == SINCE_W'(NUMBER_SINCE)) late_number_r <= number_r;
  end

  // Busy as specified, and the banks that may hold hits on their way
  logic [WALK_BANKS-1:0] model_busy;
  logic [WALK_BANKS-1:0] model_left;
  logic [WALK_BANKS-1:0] holds_hits;
  logic [WALK_BANKS-1:0] holds_hits_r;
  logic [WALK_BANKS-1:0] model_busy_r;
  logic [WALK_BANKS-1:0] model_busy_r2;
  logic [WALK_BANKS-1:0] barred_r;
  logic rst_n_r;
  walk_ctrl_t [WALK_BANKS-1:0] walk_ctrl_r;

  always_comb begin
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      model_left[bank] = left && (in_force != 1'(bank));
      holds_hits[bank] = (in_force == 1'(bank)) || model_left[bank];
      model_busy[bank] = !rst_n || clear_running || holds_hits[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    holds_hits_r <= rst_n ? holds_hits : '0;
    model_busy_r <= model_busy;
    model_busy_r2 <= model_busy_r;
    barred_r <= model_left | {WALK_BANKS{!rst_n || clear_running}};
    rst_n_r <= rst_n;
    walk_ctrl_r <= walk_ctrl;
  end

  // WORDS INTO THE UNIT
  // A hit reaches the unit at least two cycles after its cycle e, so its
  // bank has held hits in this cycle and the one before. No corrected hit
  // comes during the clearing pass, which ends before the first boundary at
  // which MODE.walk can take effect. A frame's header passes the unit after
  // the frame's first cycle, and an event's header after its trigger has
  // been numbered.
  hit_word_t in_hit;
  logic in_correct;

  assign in_hit = i_word;
  assign in_correct = (in_hit.tag == TAG_HIT) && (in_hit.edge_type == EDGE_TOT) && i_word_walk
      && !in_hit.flags.raw && !in_hit.flags.tot_ovf;

  always_comb begin
    if (i_word_valid && word_ready && in_correct) begin
      assume (!clear_running && holds_hits[i_word_bank] && holds_hits_r[i_word_bank]);
    end
    if (header_in && in_header.is_event) begin
      assume (newer(number_r, in_header.number) && in_header.number != number_r);
    end
    if (header_in && !in_header.is_event) begin
      assume (newer(frame_r, in_header.number) && !(frame_first_r && in_header.number == frame_r));
    end
  end

  // A bank is freed long before 2^39 frames or triggers pass its switch.
  always_comb begin
    if (rst_n && left_r && i_frame_last) assume (frame_r - left_frame_r != NUMBER_HALF - 1);
    if (rst_n && left_r && late_valid_r && i_trig_seen) begin
      assume (number_r - late_number_r != NUMBER_HALF - 1);
    end
  end

  // INVARIANTS
  // The bank state and the clearing pass follow the model register by
  // register, which k-induction needs over the long counts.
  always_comb begin
    if (rst_n) begin
      assert (u_walk.clearing_r == clear_running);
      if (clear_running) assert (u_walk.clear_addr_r == cleared_r[ADDR_W-1:0]);
      if (u_regs.after_reset_r) assert (!u_regs.pready_r);
      if (!u_regs.after_reset_r) assert (u_regs.in_access_r == access_due_r);
      assert (cleared_r <= CLEAR_W'(WORDS));
      assert (u_walk_busy.bank_r == in_force_prev_r);
      if (left_r) begin
        assert (u_walk_busy.draining_r);
        assert (u_walk_busy.switch_frame_r == left_frame_r);
        assert (u_walk_busy.since_r == since_r);
        assert (u_walk_busy.number_ready_r == late_valid_r);
        if (late_valid_r) assert (u_walk_busy.first_number_r == late_number_r);
      end else if (u_walk_busy.draining_r) begin
        assert (free_age_r == '0);
      end
      assert (since_r <= SINCE_W'(QUIET_SINCE));
      if (left_r) assert (newer(frame_r, left_frame_r));
      if (left_r && late_valid_r) assert (newer(number_r, late_number_r));
      if (left_r && since_r <= SINCE_W'(NUMBER_SINCE)) assert (!late_valid_r);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_clearing_as_specified : assert (clearing == clear_running);
      a_shift_clamped :
      assert (walk_ctrl[0].shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN)
              && walk_ctrl[0].shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX)
              && walk_ctrl[1].shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN)
              && walk_ctrl[1].shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX));
    end
  end

  for (genvar bank = 0; bank < WALK_BANKS; bank++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        a_busy_as_specified : assert (!model_busy[bank] || busy[bank]);
        a_free_in_time :
        assert (!busy[bank] || model_busy[bank] || free_age_r < AGE_W'(FREE_CYCLES));
        a_access_free_bank : assert (!host_en[bank] || !model_busy_r[bank]);
        a_write_not_left :
        assert (!(host_en[bank] && host_we[bank]) || !model_left[bank] && !clear_running);
        a_no_access_clearing : assert (!(clearing && host_en[bank]));
        a_no_hit_collision : assert (!(u_walk.hit_read[bank] && host_en[bank]));
      end
      if (rst_n && rst_n_r) begin
        a_ctrl_free_bank :
        assert (walk_ctrl[bank] == walk_ctrl_r[bank] || !model_busy_r2[bank] && !barred_r[bank]);
      end
    end
  end

endmodule
