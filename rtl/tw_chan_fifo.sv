// Derandomizer FIFO of one channel, two writes and one read a cycle.
module tw_chan_fifo (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_test_mode,
    input  logic            [                   1:0] i_wr_valid,
    input  tw_pkg::fe_rec_t [                   1:0] i_wr_rec,
    output logic                                     o_head_valid,
    output tw_pkg::fe_rec_t                          o_head,
    input  logic                                     i_pop,
    output logic            [tw_pkg::LOST_INC_W-1:0] o_drop_count,
    output logic                                     o_empty
);

  import tw_pkg::fe_rec_t;
  import tw_pkg::FIFO_DEPTH;
  import tw_pkg::LOST_INC_W;

  localparam int PTR_W = $clog2(FIFO_DEPTH);
  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);

  fe_rec_t [FIFO_DEPTH-1:0] entry_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [OCC_W-1:0] occupancy_r;
  logic head_valid_r;
  fe_rec_t head_r;

  logic pop;
  logic any_write;
  logic two_writes;
  logic full;
  logic one_free;
  logic one_stored;
  logic accept_one;
  logic accept_two;
  logic [1:0] accept_count;
  logic [1:0] drop_if_held;
  logic [1:0] drop_if_popped;
  logic [PTR_W-1:0] second_ptr;
  logic [PTR_W-1:0] behind_ptr;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [OCC_W-1:0] occupancy_nxt;
  logic [FIFO_DEPTH-1:0] entry_load;
  fe_rec_t [FIFO_DEPTH-1:0] entry_nxt;
  fe_rec_t first_write;
  fe_rec_t next_stored;
  logic head_load;
  fe_rec_t head_nxt;
  logic clock_enable;
  logic fifo_clk;

  // ADMISSION
  // The pop arrives late from the arbiter, so every decision is prepared for
  // both outcomes and the pop only selects at the end. A popped slot is free
  // for this cycle's writes.
  assign pop = i_pop && head_valid_r;
  assign any_write = i_wr_valid != '0;
  assign two_writes = i_wr_valid == 2'b11;
  assign full = occupancy_r == OCC_W'(FIFO_DEPTH);
  assign one_free = occupancy_r == OCC_W'(FIFO_DEPTH - 1);
  assign one_stored = occupancy_r == OCC_W'(1);

  always_comb begin
    accept_one   = any_write && (pop || !full);
    accept_two   = two_writes && (pop ? !full : !full && !one_free);
    accept_count = 2'(accept_one) + 2'(accept_two);
  end

  always_comb begin
    drop_if_held   = '0;
    drop_if_popped = '0;
    if (full) begin
      drop_if_held   = 2'(i_wr_valid[0]) + 2'(i_wr_valid[1]);
      drop_if_popped = 2'(two_writes);
    end else if (one_free) begin
      drop_if_held = 2'(two_writes);
    end
    o_drop_count = LOST_INC_W'(pop ? drop_if_popped : drop_if_held);
  end

  // CLOCK GATE
  // Every register of the FIFO changes only on a write or a pop, so one gate
  // in front of the whole FIFO replaces an enable per entry. The pop is taken
  // before its head_valid qualification to keep it early.
  assign clock_enable = any_write || i_pop;

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (clock_enable),
      .o_clk      (fifo_clk)
  );

  // STORAGE WRITE
  // Only the slot at the write pointer can take record 1 without record 0,
  // so the data select does not wait for the pop. Neither do the slot
  // enables: the pop comes late from the arbiter, and through the lookup's
  // ready it carries the reset, which entry data do not need. The slot at the
  // write pointer loads on every write and the one after it on every second
  // write while the FIFO is not full. Where the pop then leaves a record
  // out, the slot it was written to is the one at the read pointer, whose
  // record the head register holds, and the slot's own copy is never read
  // again: the head reloads from the slot behind it or from the write port.
  assign second_ptr = wr_ptr_r + PTR_W'(1);

  always_comb begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      entry_load[slot] = (any_write && wr_ptr_r == PTR_W'(slot))
          || (two_writes && !full && second_ptr == PTR_W'(slot));
      entry_nxt[slot] = (wr_ptr_r == PTR_W'(slot) && i_wr_valid[0]) ? i_wr_rec[0] : i_wr_rec[1];
    end
  end

  always_ff @(posedge fifo_clk) begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (entry_load[slot]) begin
        entry_r[slot] <= entry_nxt[slot];
      end
    end
  end

  // POINTERS
  assign wr_ptr_nxt = wr_ptr_r + PTR_W'(accept_count);
  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(pop);
  assign occupancy_nxt = occupancy_r + OCC_W'(accept_count) - OCC_W'(pop);

  always_ff @(posedge fifo_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      occupancy_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      occupancy_r <= occupancy_nxt;
    end
  end

  // HEAD REGISTER
  // The head mirrors the entry at the read pointer. When nothing else is
  // stored, it is loaded straight from the write port, because that entry is
  // only being written in this cycle.
  assign first_write = i_wr_valid[0] ? i_wr_rec[0] : i_wr_rec[1];
  assign behind_ptr  = rd_ptr_r + PTR_W'(1);
  assign next_stored = entry_r[behind_ptr];
  assign head_nxt    = (head_valid_r && !one_stored) ? next_stored : first_write;

  always_comb begin
    if (!head_valid_r) begin
      head_load = any_write;
    end else if (one_stored) begin
      head_load = pop && any_write;
    end else begin
      head_load = pop;
    end
  end

  always_ff @(posedge fifo_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= occupancy_nxt != '0;
    end
  end

  always_ff @(posedge fifo_clk) begin
    if (head_load) begin
      head_r <= head_nxt;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_empty = !head_valid_r;

  // ASSERTIONS
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r);

  a_occupancy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_W'(FIFO_DEPTH));

  a_head_valid_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r == (occupancy_r != '0));

  a_pointers_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ptr_r == PTR_W'(rd_ptr_r + occupancy_r));

  // The head slot's own copy may be overwritten by a record left out, so the
  // head is checked against the slot only until that happens.
  logic [FIFO_DEPTH-1:0] accept_load;
  logic head_slot_spent_r;

  always_comb begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      accept_load[slot] = (accept_one && wr_ptr_r == PTR_W'(slot))
          || (accept_two && second_ptr == PTR_W'(slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pop) head_slot_spent_r <= 1'b0;
    else if ((entry_load & ~accept_load) != '0) head_slot_spent_r <= 1'b1;
  end

  a_head_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && !head_slot_spent_r |-> head_r == entry_r[rd_ptr_r]);

  a_left_out_only_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (entry_load & ~accept_load) != '0 |-> head_valid_r && !pop
    && (entry_load & ~accept_load) == FIFO_DEPTH'(1) << rd_ptr_r);

  a_accepted_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accept_load & ~entry_load) == '0);

  a_head_held_until_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && !i_pop |=> head_valid_r && $stable(
      head_r
  ));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_two |=> entry_r[$past(
      second_ptr
  )] == $past(
      i_wr_rec[1]
  ) && entry_r[$past(
      wr_ptr_r
  )] == $past(
      i_wr_rec[0]
  ));

  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_count != '0 |-> occupancy_nxt == OCC_W'(FIFO_DEPTH));

  a_gate_open_for_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (entry_load != '0) || head_load || (accept_count != '0) || pop |-> clock_enable);

  a_writes_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    2'(o_drop_count) + accept_count == 2'(i_wr_valid[0]) + 2'(i_wr_valid[1]));

endmodule
