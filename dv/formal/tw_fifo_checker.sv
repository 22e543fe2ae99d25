// Checks that a channel FIFO passes on every accepted record once, in order.
module tw_fifo_checker (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic            [                   1:0] i_wr_valid,
    input tw_pkg::fe_rec_t [                   1:0] i_wr_rec,
    input logic                                     o_head_valid,
    input tw_pkg::fe_rec_t                          o_head,
    input logic                                     i_pop,
    input logic            [tw_pkg::LOST_INC_W-1:0] o_drop_count
);

  import tw_pkg::*;

  // MODEL
  // Writes are kept in port order, so a drop takes the last valid write.
  fe_rec_t queue[$];
  int free_slots;
  int writes;
  int expected_drops;

  always_comb begin
    writes = int'(i_wr_valid[0]) + int'(i_wr_valid[1]);
    free_slots = FIFO_DEPTH - queue.size() + int'(i_pop && o_head_valid);
    expected_drops = (writes > free_slots) ? writes - free_slots : 0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue.delete();
    end else begin
      int kept;
      if (i_pop && queue.size() != 0) void'(queue.pop_front());
      kept = writes - expected_drops;
      for (int port = 0; port < 2; port++) begin
        if (i_wr_valid[port] && kept > 0) begin
          queue.push_back(i_wr_rec[port]);
          kept--;
        end
      end
    end
  end

  // ASSERTIONS
  a_head_valid_when_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid == (queue.size() != 0));

  a_head_is_oldest_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> o_head == queue[0]);

  a_drops_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_drop_count) == expected_drops);

  a_head_held_until_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid && !i_pop |=> o_head_valid && o_head == $past(
      o_head
  ));

endmodule
