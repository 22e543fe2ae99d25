// Pairs the waiting records of one channel with their cluster decisions.
module tw_cluster_match (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_test_mode,
    // records offered to the FIFO, and the assembler's dropped one
    input  logic                 [                   1:0] i_rec_valid,
    input  logic                 [                   1:0] i_rec_wait,
    input  logic                 [tw_pkg::LOST_INC_W-1:0] i_fifo_drop,
    input  logic                                          i_drop_wait,
    // decisions in record order
    input  logic                                          i_dec_valid,
    input  tw_pkg::cluster_dec_t                          i_dec,
    // FIFO head
    input  logic                                          i_head_valid,
    input  logic                                          i_head_wait,
    input  logic                                          i_pop,
    output logic                                          o_head_ready,
    output tw_pkg::cluster_dec_t                          o_head_dec,
    // member records lost before the FIFO
    output logic                                          o_lost_valid,
    output logic                 [    tw_pkg::SLOT_W-1:0] o_lost_slot,
    output logic                                          o_busy
);

  import tw_pkg::*;

  // QUEUE DEPTHS
  // A LEAD record is written in the cycle its flag reaches the group's flag
  // registers, so it waits CLUSTER_DEC_DELAY cycles for its decision and one
  // more to be paired. Flags come at most one a cycle, and a TOT record can
  // join them in the same cycle. That makes 12 records, and the rest is
  // margin, for instance for a register stage on the decision path. A
  // decision comes first only for a pulse still open, and a channel holds
  // one pulse at a time. Decisions for the head wait only for records kept
  // in the FIFO.
  localparam int RECORD_DEPTH = 16;
  localparam int DECISION_DEPTH = 2;
  localparam int HEAD_DEPTH = FIFO_DEPTH;
  localparam int RECORD_PTR_W = $clog2(RECORD_DEPTH);
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int DECISION_PTR_W = $clog2(DECISION_DEPTH);
  localparam int DECISION_COUNT_W = $clog2(DECISION_DEPTH + 1);
  localparam int HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int WAIT_PORTS = 3;  // o_rec[0], o_rec[1], the assembler's dropped record
  localparam int PUSH_W = $clog2(WAIT_PORTS + 1);

  // NEW WAITING RECORDS
  // The FIFO drops the newest records of a cycle, so the first ones offered
  // are the ones it keeps.
  logic [WAIT_PORTS-1:0] wait_in;
  logic [WAIT_PORTS-1:0] kept_in;
  logic [1:0] offered;
  logic [1:0] accepted;
  logic [WAIT_PORTS-1:0] push_kept;  // kept flags of the new records, packed from 0
  logic [PUSH_W-1:0] record_push;

  assign offered  = 2'(i_rec_valid[0]) + 2'(i_rec_valid[1]);
  assign accepted = offered - 2'(i_fifo_drop);

  always_comb begin
    wait_in = {i_drop_wait, i_rec_valid[1] && i_rec_wait[1], i_rec_valid[0] && i_rec_wait[0]};
    kept_in = {1'b0, accepted >= 2'd2, accepted >= 2'd1};
  end

  always_comb begin
    push_kept   = '0;
    record_push = '0;
    for (int port = 0; port < WAIT_PORTS; port++) begin
      if (wait_in[port]) begin
        push_kept[record_push] = kept_in[port];
        record_push = record_push + 1'b1;
      end
    end
  end

  // PAIRING
  // The oldest record and the oldest decision are paired from the queue
  // registers, which keeps the inputs off the pairing logic. Decisions come
  // at most one a cycle, so one pair a cycle keeps up with them.
  logic [RECORD_DEPTH-1:0] record_kept_r;
  logic [RECORD_PTR_W-1:0] record_wr_r;
  logic [RECORD_PTR_W-1:0] record_rd_r;
  logic [RECORD_COUNT_W-1:0] record_count_r;
  cluster_dec_t [DECISION_DEPTH-1:0] decision_r;
  logic [DECISION_PTR_W-1:0] decision_wr_r;
  logic [DECISION_PTR_W-1:0] decision_rd_r;
  logic [DECISION_COUNT_W-1:0] decision_count_r;
  cluster_dec_t [HEAD_DEPTH-1:0] head_dec_r;
  logic [HEAD_PTR_W-1:0] head_wr_r;
  logic [HEAD_PTR_W-1:0] head_rd_r;
  logic [HEAD_COUNT_W-1:0] head_count_r;

  logic pair;
  logic pair_kept;
  cluster_dec_t pair_dec;
  logic head_push;
  logic head_pop;

  assign pair = (record_count_r != '0) && (decision_count_r != '0);
  assign pair_kept = record_kept_r[record_rd_r];
  assign pair_dec = decision_r[decision_rd_r];
  assign head_push = pair && pair_kept;
  assign head_pop = i_pop && i_head_wait;

  // A member record that never reached the FIFO is reported to its slot.
  assign o_lost_valid = pair && !pair_kept && pair_dec.member;
  assign o_lost_slot = pair_dec.slot;

  // CLOCK GATE
  logic clock_enable;
  logic match_clk;

  assign clock_enable = (wait_in != '0) || i_dec_valid || pair || head_pop;

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (clock_enable),
      .o_clk      (match_clk)
  );

  // RECORD QUEUE
  always_ff @(posedge match_clk) begin
    for (int offset = 0; offset < WAIT_PORTS; offset++) begin
      if (PUSH_W'(offset) < record_push) begin
        record_kept_r[record_wr_r+RECORD_PTR_W'(offset)] <= push_kept[offset];
      end
    end
  end

  always_ff @(posedge match_clk) begin
    if (!i_rst_n) begin
      record_wr_r    <= '0;
      record_rd_r    <= '0;
      record_count_r <= '0;
    end else begin
      record_wr_r    <= record_wr_r + RECORD_PTR_W'(record_push);
      record_rd_r    <= record_rd_r + RECORD_PTR_W'(pair);
      record_count_r <= record_count_r + RECORD_COUNT_W'(record_push) - RECORD_COUNT_W'(pair);
    end
  end

  // DECISION QUEUE
  always_ff @(posedge match_clk) begin
    if (i_dec_valid) begin
      decision_r[decision_wr_r] <= i_dec;
    end
  end

  always_ff @(posedge match_clk) begin
    if (!i_rst_n) begin
      decision_wr_r    <= '0;
      decision_rd_r    <= '0;
      decision_count_r <= '0;
    end else begin
      decision_wr_r <= decision_wr_r + DECISION_PTR_W'(i_dec_valid);
      decision_rd_r <= decision_rd_r + DECISION_PTR_W'(pair);
      decision_count_r <= decision_count_r + DECISION_COUNT_W'(i_dec_valid)
          - DECISION_COUNT_W'(pair);
    end
  end

  // HEAD DECISIONS
  // Kept waiting records leave the FIFO in order, so the oldest decision
  // here belongs to the head whenever the head waits.
  always_ff @(posedge match_clk) begin
    if (head_push) begin
      head_dec_r[head_wr_r] <= pair_dec;
    end
  end

  always_ff @(posedge match_clk) begin
    if (!i_rst_n) begin
      head_wr_r    <= '0;
      head_rd_r    <= '0;
      head_count_r <= '0;
    end else begin
      head_wr_r    <= head_wr_r + HEAD_PTR_W'(head_push);
      head_rd_r    <= head_rd_r + HEAD_PTR_W'(head_pop);
      head_count_r <= head_count_r + HEAD_COUNT_W'(head_push) - HEAD_COUNT_W'(head_pop);
    end
  end

  assign o_head_ready = !i_head_wait || (head_count_r != '0);
  assign o_head_dec = head_dec_r[head_rd_r];

  assign o_busy = (record_count_r != '0) || (decision_count_r != '0) || (head_count_r != '0);

  // ASSERTIONS
  logic [RECORD_COUNT_W:0] records_next;
  logic [DECISION_COUNT_W:0] decisions_next;
  logic [HEAD_COUNT_W:0] head_next;

  assign records_next = (RECORD_COUNT_W + 1)'(record_count_r) + (RECORD_COUNT_W + 1)'(record_push)
      - (RECORD_COUNT_W + 1)'(pair);
  assign decisions_next = (DECISION_COUNT_W + 1)'(decision_count_r)
      + (DECISION_COUNT_W + 1)'(i_dec_valid) - (DECISION_COUNT_W + 1)'(pair);
  assign head_next = (HEAD_COUNT_W + 1)'(head_count_r) + (HEAD_COUNT_W + 1)'(head_push)
      - (HEAD_COUNT_W + 1)'(head_pop);

  a_records_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    records_next <= (RECORD_COUNT_W + 1)'(RECORD_DEPTH));

  a_decisions_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decisions_next <= (DECISION_COUNT_W + 1)'(DECISION_DEPTH));

  a_head_decisions_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_next <= (HEAD_COUNT_W + 1)'(HEAD_DEPTH));

  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid[1] |-> i_rec_valid[0]);

  a_drop_within_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 2'(i_fifo_drop) <= offered);

  a_pop_of_waiting_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> head_count_r != '0);

  a_head_decision_for_fifo_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_count_r != '0 |-> i_head_valid);

  a_decision_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> !$isunknown(i_dec));

endmodule
