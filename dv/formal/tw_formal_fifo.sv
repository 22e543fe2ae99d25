// Proof wrapper of one channel FIFO with a tracked record.
module tw_formal_fifo (
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_wr_valid,
    input tw_pkg::fe_rec_t [1:0] i_wr_rec,
    input logic i_pop
);

  import tw_pkg::*;

  // RESET
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // DESIGN
  logic head_valid;
  fe_rec_t head;
  logic [LOST_INC_W-1:0] drop_count;

  tw_chan_fifo u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (1'b0),
      .i_wr_valid  (i_wr_valid),
      .i_wr_rec    (i_wr_rec),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_pop       (i_pop),
      .o_drop_count(drop_count),
      .o_empty     ()
  );

  // TRACKED RECORD
  // A register that only holds its value starts at any value in the proof,
  // which makes it a free constant.
  fe_rec_t tracked;
  logic [1:0] write_match;
  logic [1:0] valid_writes;
  logic port_index;
  logic written;
  logic lost_at_write;
  logic leave;
  logic written_r;
  logic lost_r;
  logic [1:0] left_r;
  logic pending;
  logic [3:0] ahead_r;  // records to leave before the tracked one

  always_ff @(posedge i_clk) begin
    tracked <= tracked;
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_match[port] = i_wr_valid[port] && i_wr_rec[port] == tracked;
    end
    valid_writes = 2'(i_wr_valid[0]) + 2'(i_wr_valid[1]);
    port_index = write_match[1] && i_wr_valid[0];
    written = write_match != '0;
    // Writes are kept in port order, so a drop takes the last valid ones.
    lost_at_write = written && (2'(port_index) >= valid_writes - 2'(drop_count));
    leave = head_valid && i_pop && head == tracked;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      lost_r <= 1'b0;
      left_r <= '0;
    end else begin
      if (written) written_r <= 1'b1;
      if (lost_at_write) lost_r <= 1'b1;
      if (leave && left_r != '1) left_r <= left_r + 2'd1;
    end
  end

  assign pending = written_r && !lost_r && left_r == '0;

  // Records stored ahead of the tracked one, counted from the interface
  logic [3:0] stored_r;
  logic [3:0] stored_nxt;

  always_comb begin
    stored_nxt = stored_r + 4'(valid_writes) - 4'(drop_count) - 4'(head_valid && i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
      ahead_r  <= '0;
    end else begin
      stored_r <= stored_nxt;
      if (written && !lost_at_write) begin
        ahead_r <= stored_r - 4'(head_valid && i_pop) + 4'(port_index);
      end else if (pending && head_valid && i_pop && ahead_r != '0) begin
        ahead_r <= ahead_r - 4'd1;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    assume (i_rst_n == !start_r);
    if (!start_r) begin
      assume (write_match != 2'b11);
      assume (!(written_r && written));
    end
  end

  // PROPERTIES
  always_comb begin
    if (!start_r) begin
      a_at_most_once : assert (2'(lost_r) + left_r <= 2'(written_r));
      a_leaves_after_records_ahead :
      assert (!pending || ahead_r != '0 || (head_valid && head == tracked));
      a_stored_in_range : assert (stored_r <= 4'(FIFO_DEPTH));
      a_head_valid_when_stored : assert (head_valid == (stored_r != '0));
    end
  end

  // INDUCTION INVARIANTS
  // The tracked record is held exactly once while it is pending, at its
  // place in the queue: in the head register when it is the oldest, else in
  // its slot. The slot at the read pointer is not counted, because the head
  // register stands for it and a record left out may overwrite it.
  logic [3:0] copies;
  logic [2:0] tracked_slot;

  assign tracked_slot = 3'(u_fifo.rd_ptr_r + 3'(ahead_r));

  always_comb begin
    copies = 4'(head_valid && head == tracked);
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (3'(3'(slot) - u_fifo.rd_ptr_r) != 3'd0
          && 3'(3'(slot) - u_fifo.rd_ptr_r) < u_fifo.occupancy_r && u_fifo.entry_r[slot] == tracked) begin
        copies = copies + 4'd1;
      end
    end
  end

  always_comb begin
    if (!start_r) begin
      a_copies_match_pending : assert (copies == 4'(pending));
      a_tracked_in_place :
      assert (!pending || (ahead_r < stored_r
          && (ahead_r == '0 ? head == tracked : u_fifo.entry_r[tracked_slot] == tracked)));
      a_occupancy_counted : assert (u_fifo.occupancy_r == stored_r);
      a_pointers : assert (u_fifo.wr_ptr_r == 3'(u_fifo.rd_ptr_r + u_fifo.occupancy_r));
      a_not_out_before_written : assert (written_r || (!lost_r && left_r == '0));
    end
  end

endmodule
