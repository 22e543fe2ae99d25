// Proof wrapper of a two-channel group arbiter with a tracked record.
module tw_formal_arbiter (
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_head_valid,
    input tw_pkg::fe_rec_t [1:0] i_head,
    input logic [1:0] i_head_ready,
    input logic i_rec_ready
);

  import tw_pkg::*;

  localparam int CHANNELS = 2;

  typedef logic [STAMP_W-1:0] stamp_t;

  // RESET AND COUNT
  logic   start_r = 1'b1;
  stamp_t count_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + stamp_t'(1);
    end
  end

  // DESIGN
  logic [CHANNELS-1:0] pop;
  logic [CHANNELS-1:0] age_drop;
  logic rec_valid;
  arb_rec_t rec;

  tw_group_arbiter #(
      .CHANNELS     (CHANNELS),
      .FIRST_CHANNEL(0)
  ) u_arbiter (
      .i_clk         (i_clk),
      .i_clk_gated   (i_clk),
      .i_rst_n       (i_rst_n),
      .i_count       (count_r),
      .i_head_valid  (i_head_valid),
      .i_head        (i_head),
      .i_head_ready  (i_head_ready),
      .o_pop         (pop),
      .o_age_drop    (age_drop),
      .i_tot_open    ('0),
      .i_tot_stamp   ('0),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .i_rec_ready   (i_rec_ready),
      .o_oldest_stamp()
  );

  // FIFO HEAD RULES
  // A head stays until it is popped, and the tracked record is a head of
  // its channel for one stay only. A head that waits for its cluster
  // decision may become ready, and stays ready until it is popped.
  logic [CHANNELS-1:0] head_valid_r;
  fe_rec_t [CHANNELS-1:0] head_r;
  logic [CHANNELS-1:0] head_ready_r;
  logic [CHANNELS-1:0] pop_r;

  always_ff @(posedge i_clk) begin
    head_valid_r <= i_head_valid & {CHANNELS{i_rst_n}};
    head_r <= i_head;
    head_ready_r <= i_head_ready;
    pop_r <= pop;
  end

  // TRACKED RECORD
  // A register that only holds its value starts at any value in the proof,
  // which makes it a free constant.
  logic tracked_channel;
  fe_rec_t tracked;
  logic at_head;
  logic granted;
  logic aged;
  logic leave;
  logic popped_r;
  logic lost_r;
  logic [1:0] left_r;
  logic waiting_r;

  always_ff @(posedge i_clk) begin
    tracked_channel <= tracked_channel;
    tracked <= tracked;
  end

  assign at_head = i_head_valid[tracked_channel] && i_head[tracked_channel] == tracked;
  assign aged = at_head && age_drop[tracked_channel];
  assign granted = at_head && pop[tracked_channel] && !age_drop[tracked_channel];
  assign leave = rec_valid && i_rec_ready && rec.channel == CHAN_W'(tracked_channel) && rec.rec == tracked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r <= 1'b0;
      lost_r <= 1'b0;
      left_r <= '0;
      waiting_r <= 1'b0;
    end else begin
      if (granted) popped_r <= 1'b1;
      if (aged) lost_r <= 1'b1;
      if (leave && left_r != '1) left_r <= left_r + 2'd1;
      waiting_r <= (granted || waiting_r) && !leave;
    end
  end

  // ENVIRONMENT
  always_comb begin
    assume (i_rst_n == !start_r);
    if (!start_r) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (head_valid_r[ch] && !pop_r[ch]) assume (i_head_valid[ch] && i_head[ch] == head_r[ch]);
        if (head_valid_r[ch] && !pop_r[ch] && head_ready_r[ch]) assume (i_head_ready[ch]);
      end
      if (popped_r || lost_r)
        assume (!at_head || (head_valid_r[tracked_channel] && !pop_r[tracked_channel]));
    end
  end

  // PROPERTIES
  // A granted record leaves the output once, a head that is not ready
  // stays, and round robin pops a requesting channel in the first or second
  // cycle the output is free.
  logic [CHANNELS-1:0] request;
  logic out_free;
  logic [CHANNELS-1:0] passed_r;

  assign out_free = !rec_valid || i_rec_ready;
  assign request  = i_head_valid & i_head_ready & ~age_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      passed_r <= request & ~pop & {CHANNELS{out_free}};
    end
  end

  always_comb begin
    if (!start_r) begin
      a_left_once_if_granted : assert (left_r <= 2'(popped_r));
      a_waiting_head_stays : assert ((pop & ~i_head_ready) == '0);
      a_not_granted_and_aged : assert (!(popped_r && lost_r));
      a_granted_in_output :
      assert (waiting_r == (rec_valid && rec.channel == CHAN_W'(tracked_channel)
          && rec.rec == tracked));
      a_waiting_once : assert (!waiting_r || (popped_r && left_r == '0));
      a_granted_within_two : assert ((passed_r & request & ~pop & {CHANNELS{out_free}}) == '0);
      a_count_copy : assert (u_arbiter.count_r == count_r);
      a_gone_after_pop :
      assert (!(popped_r || lost_r) || !(head_valid_r[tracked_channel]
          && !pop_r[tracked_channel] && head_r[tracked_channel] == tracked));
    end
  end

endmodule
