// Cluster finder of one group: joins neighbouring leading edges into clusters and assigns their slots.
module tw_cluster_finder #(
    parameter int CHANNELS = tw_pkg::GROUP_CHANNELS
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_test_mode,
    input  tw_pkg::lead_flags_t    [             CHANNELS-1:0] i_flags,
    input  logic                   [                      2:0] i_window,
    input  logic                   [             CHANNELS-1:0] i_breaks,
    input  logic                                               i_cut,
    input  logic                   [tw_pkg::CLUSTER_SLOTS-1:0] i_slot_free,
    output logic                   [tw_pkg::CLUSTER_SLOTS-1:0] o_alloc_valid,
    output tw_pkg::cluster_alloc_t [tw_pkg::CLUSTER_SLOTS-1:0] o_alloc,
    output logic                   [             CHANNELS-1:0] o_dec_valid,
    output tw_pkg::cluster_dec_t   [             CHANNELS-1:0] o_dec,
    output logic                   [                      2:0] o_formed,
    output logic                   [                      2:0] o_missed,
    output logic                                               o_busy
);

  import tw_pkg::*;

  localparam int MAX_WINDOW = 2 ** CLUSTER_WINDOW_W - 1;
  localparam int AGE_BITS = MAX_WINDOW;  // thermometer, bit k: older than k steps
  localparam int LEVELS = $clog2(CHANNELS);
  localparam int RUN_COUNT_W = $clog2(CHANNELS + 1);
  localparam int FREE_W = $clog2(CLUSTER_SLOTS + 1);
  localparam int DELAY = CLUSTER_DEC_DELAY;
  // A now flag is stepped one cycle after it arrives, its cluster closes at
  // most MAX_WINDOW steps later and the slot stage writes the decision one
  // cycle after the close, into the entry that leaves next.
  localparam int WRITE_LATEST = 1 + MAX_WINDOW + 1;
  localparam int RANGE_W = 2 ** CLUSTER_SIZE_W + 8;  // any first and size, for the checks

  typedef logic [AGE_BITS-1:0] age_t;

  // One flag on its way to the output
  typedef struct packed {
    logic valid;
    logic pending;  // member edge of a cluster not yet decided
    cluster_dec_t dec;
  } entry_t;

  // BUILD CHECKS
  if (CHANNELS < 1 || CHANNELS > 8) begin : g_channels_range
    $error("tw_cluster_finder: CHANNELS must be 1 to 8");
  end
  if (DELAY <= WRITE_LATEST) begin : g_delay_too_short
    $error("tw_cluster_finder: CLUSTER_DEC_DELAY must exceed %0d", WRITE_LATEST);
  end

  // CLOCK GATE
  logic unit_clk;
  logic busy;

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (busy),
      .o_clk      (unit_clk)
  );

  // STEP EDGES
  // The step takes the now flags of the previous cycle and the late flags of
  // this one, which belong to the same edge cycle.
  logic [CHANNELS-1:0] now_r;
  logic [CHANNELS-1:0] now_nxt;
  logic [CHANNELS-1:0] member_r;
  logic [CHANNELS-1:0] member_nxt;
  age_t [CHANNELS-1:0] age_r;
  age_t [CHANNELS-1:0] age_nxt;

  logic [CHANNELS-1:0] arrived;
  logic [CHANNELS-1:0] free_now;
  logic [CHANNELS-1:0] free_late;
  logic [CHANNELS-1:0] occupied;
  logic [CHANNELS-1:0] link;  // bit c: channels c and c + 1 in one run

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      arrived[c]   = i_flags[c].now || i_flags[c].late;
      now_nxt[c]   = i_flags[c].now;
      free_now[c]  = now_r[c] && !member_r[c];
      free_late[c] = i_flags[c].late && !now_r[c] && !member_r[c];
    end
    occupied = member_r | free_now | free_late;

    link = '0;
    for (int c = 0; c < CHANNELS - 1; c++) begin
      link[c] = occupied[c] && occupied[c+1] && !i_breaks[c];
    end
  end

  // RUN AGE
  // Segmented OR scans upwards and downwards over the channels. After level
  // l a channel holds the ages of its run within 2^l channels on its side,
  // and joined says the run reaches that far.
  age_t [CHANNELS-1:0] up_age;
  age_t [CHANNELS-1:0] up_age_last;
  logic [CHANNELS-1:0] up_joined;
  logic [CHANNELS-1:0] up_joined_last;
  age_t [CHANNELS-1:0] down_age;
  age_t [CHANNELS-1:0] down_age_last;
  logic [CHANNELS-1:0] down_joined;
  logic [CHANNELS-1:0] down_joined_last;
  age_t [CHANNELS-1:0] run_age;

  always_comb begin
    up_age = age_r;
    down_age = age_r;
    up_joined[0] = 1'b0;
    for (int c = 1; c < CHANNELS; c++) begin
      up_joined[c] = link[c-1];
    end
    down_joined = link;
    up_age_last = age_r;
    up_joined_last = '0;
    down_age_last = age_r;
    down_joined_last = '0;

    for (int level = 0; level < LEVELS; level++) begin
      up_age_last = up_age;
      up_joined_last = up_joined;
      down_age_last = down_age;
      down_joined_last = down_joined;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c >= 2 ** level) begin
          up_age[c] = up_age_last[c] | (up_joined_last[c] ? up_age_last[c-2**level] : '0);
          up_joined[c] = up_joined_last[c] && up_joined_last[c-2**level];
        end else begin
          up_joined[c] = 1'b0;
        end
        if (c + 2 ** level < CHANNELS) begin
          down_age[c] = down_age_last[c] | (down_joined_last[c] ? down_age_last[c+2**level] : '0);
          down_joined[c] = down_joined_last[c] && down_joined_last[c+2**level];
        end else begin
          down_joined[c] = 1'b0;
        end
      end
    end

    run_age = up_age | down_age;
  end

  // CLOSE OR AGE
  logic [CHANNELS-1:0] closing;
  logic [CHANNELS-1:0] close_r;
  logic [CHANNELS-1:0] close_link_r;  // bit c: c and c + 1 in one closing run
  logic [CHANNELS-1:0] close_link_nxt;
  logic [CHANNELS-1:0][AGE_BITS:0] reached;  // bit w: the run is w steps old or older

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      reached[c] = {run_age[c], 1'b1};
      closing[c] = occupied[c] && (i_cut || reached[c][i_window]);
      member_nxt[c] = occupied[c] && !closing[c];
      age_nxt[c] = member_nxt[c] ? {run_age[c][AGE_BITS-2:0], 1'b1} : '0;
    end
  end

  assign close_link_nxt = closing & link;

  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      member_r <= '0;
      age_r <= '0;
      close_r <= '0;
      close_link_r <= '0;
    end else begin
      now_r <= now_nxt;
      member_r <= member_nxt;
      age_r <= age_nxt;
      close_r <= closing;
      close_link_r <= close_link_nxt;
    end
  end

  // CLOSING RUNS
  // Runs of two or more are ranked by their first channel. The rank of every
  // member is the number of such first channels at or below it, less one, so
  // no broadcast along the run is needed. The runs are decoded from the
  // closing flags ahead of their register, because the decode in front of
  // the slot assignment and the accumulator missed the clock.
  logic [CHANNELS-1:0] head_nxt;
  logic [CHANNELS-1:0] grouped_nxt;
  logic [CHANNELS-1:0] run_first_nxt;
  logic [CHANNELS-1:0][RUN_COUNT_W-1:0] order_nxt;
  logic [CHANNELS-1:0][CLUSTER_SIZE_W-1:0] size_nxt;
  logic [CHANNELS-1:0] head_r;  // first channel of a closing run of two or more
  logic [CHANNELS-1:0] grouped_r;  // member of a closing run of two or more
  logic [CHANNELS-1:0] run_first_r;  // first channel of any closing run
  logic [CHANNELS-1:0][RUN_COUNT_W-1:0] order_r;
  logic [CHANNELS-1:0][CLUSTER_SIZE_W-1:0] size_r;
  logic [CHANNELS-1:0] run_span;
  logic [RUN_COUNT_W-1:0] head_count;
  logic [RUN_COUNT_W-1:0] closed_count;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (c > 0) begin
        head_nxt[c] = close_link_nxt[c] && !close_link_nxt[c-1];
        grouped_nxt[c] = close_link_nxt[c] || close_link_nxt[c-1];
        run_first_nxt[c] = closing[c] && !close_link_nxt[c-1];
      end else begin
        head_nxt[c] = close_link_nxt[c];
        grouped_nxt[c] = close_link_nxt[c];
        run_first_nxt[c] = closing[c];
      end
    end

    for (int c = 0; c < CHANNELS; c++) begin
      order_nxt[c] = RUN_COUNT_W'($countones(head_nxt & CHANNELS'((2 ** (c + 1)) - 1)));
      run_span = '0;
      for (int k = c; k < CHANNELS - 1; k++) begin
        run_span[k] = &(close_link_nxt | ~CHANNELS'((2 ** (k + 1)) - 2 ** c));
      end
      size_nxt[c] = CLUSTER_SIZE_W'(1 + $countones(run_span));
    end
  end

  // The reset values are the decode of no closing channel.
  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      grouped_r <= '0;
      run_first_r <= '0;
      order_r <= '0;
      size_r <= {CHANNELS{CLUSTER_SIZE_W'(1)}};
    end else begin
      head_r <= head_nxt;
      grouped_r <= grouped_nxt;
      run_first_r <= run_first_nxt;
      order_r <= order_nxt;
      size_r <= size_nxt;
    end
  end

  always_comb begin
    head_count   = RUN_COUNT_W'($countones(head_r));
    closed_count = RUN_COUNT_W'($countones(run_first_r));
  end

  // SLOT ASSIGNMENT
  // Runs take the free slots in channel order, the lowest first.
  logic [CLUSTER_SLOTS-1:0][FREE_W-1:0] free_below;
  logic [CLUSTER_SLOTS-1:0][SLOT_W-1:0] free_slot;  // entry r: the r-th free slot
  logic [FREE_W-1:0] free_count;
  logic [CHANNELS-1:0][RUN_COUNT_W-1:0] rank;
  logic [CHANNELS-1:0] formed;
  cluster_dec_t [CHANNELS-1:0] decision;
  logic [CLUSTER_SLOTS-1:0][CHANNELS-1:0] take;  // slot s goes to the run at channel c

  always_comb begin
    free_slot = '0;
    for (int s = 0; s < CLUSTER_SLOTS; s++) begin
      free_below[s] = FREE_W'($countones(i_slot_free & CLUSTER_SLOTS'((2 ** s) - 1)));
      for (int r = 0; r < CLUSTER_SLOTS; r++) begin
        if (i_slot_free[s] && free_below[s] == FREE_W'(r)) begin
          free_slot[r] |= SLOT_W'(s);
        end
      end
    end
    free_count = FREE_W'($countones(i_slot_free));

    for (int c = 0; c < CHANNELS; c++) begin
      rank[c] = order_r[c] - 1'b1;
      formed[c] = grouped_r[c] && (32'(rank[c]) < 32'(free_count));
      decision[c].member = formed[c];
      decision[c].slot = '0;
      for (int r = 0; r < CLUSTER_SLOTS; r++) begin
        if (formed[c] && 32'(rank[c]) == r) begin
          decision[c].slot |= free_slot[r];
        end
      end
    end

    o_alloc_valid = '0;
    o_alloc = '0;
    for (int s = 0; s < CLUSTER_SLOTS; s++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        take[s][c] = head_r[c] && i_slot_free[s] && (32'(rank[c]) == 32'(free_below[s]));
        if (take[s][c]) begin
          o_alloc_valid[s] = 1'b1;
          o_alloc[s].first |= 3'(c);
          o_alloc[s].size |= size_r[c];
        end
      end
    end
  end

  // COUNTS
  logic [2:0] formed_r;
  logic [2:0] missed_r;
  logic [2:0] formed_nxt;

  assign formed_nxt = (32'(head_count) < 32'(free_count)) ? 3'(head_count) : 3'(free_count);

  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      formed_r <= '0;
      missed_r <= '0;
    end else begin
      formed_r <= formed_nxt;
      missed_r <= 3'(head_count) - formed_nxt;
    end
  end

  assign o_formed = formed_r;
  assign o_missed = missed_r;

  // DECISION LINE
  // Entry k holds the flag that arrived k cycles ago. A member edge is marked
  // pending when it joins, and the slot stage writes its decision as the
  // entry moves on.
  entry_t [CHANNELS-1:0][DELAY:1] line_r;
  entry_t [CHANNELS-1:0][DELAY:1] line_nxt;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      line_nxt[c][1] = '{valid: arrived[c], pending: free_late[c], dec: '0};
      for (int k = 1; k < DELAY; k++) begin
        line_nxt[c][k+1] = line_r[c][k];
        if (line_r[c][k].pending && close_r[c]) begin
          line_nxt[c][k+1].pending = 1'b0;
          line_nxt[c][k+1].dec = decision[c];
        end
      end
      if (free_now[c]) begin
        line_nxt[c][2].pending = 1'b1;
      end
    end
  end

  always_ff @(posedge unit_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      line_r <= line_nxt;
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_dec_valid[c] = line_r[c][DELAY].valid;
      o_dec[c] = line_r[c][DELAY].dec;
    end
  end

  // GATE ENABLE
  logic [CHANNELS-1:0] in_line;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      in_line[c] = 1'b0;
      for (int k = 1; k <= DELAY; k++) begin
        in_line[c] |= line_r[c][k].valid;
      end
    end
  end

  // An open or closing cluster keeps a pending entry in the line, and the
  // members of a counted cluster are still in it while the count is out, so
  // the line covers clusters, allocations and counts.
  assign busy   = (arrived != '0) || (in_line != '0);
  assign o_busy = busy;

  // ASSERTIONS
  // Flags seen on the free clock, for the decision count
  logic [DELAY-1:0][CHANNELS-1:0] arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_r <= '0;
    end else begin
      arrival_r <= {arrival_r[DELAY-2:0], arrived};
    end
  end

  // With the enable low every gated register would load its own value, so
  // a closed gate changes nothing.
  a_closed_gate_loses_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy |-> (now_nxt == now_r) && (member_nxt == member_r) && (age_nxt == age_r)
      && (closing == close_r) && ((closing & link) == close_link_r) && (line_nxt == line_r)
      && (head_nxt == head_r) && (grouped_nxt == grouped_r) && (run_first_nxt == run_first_r)
      && (order_nxt == order_r) && (size_nxt == size_r)
      && (formed_nxt == formed_r) && (3'(head_count) - formed_nxt == missed_r));

  a_decision_per_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid == arrival_r[DELAY-1]);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    logic [DELAY:1] pending;

    for (genvar k = 1; k <= DELAY; k++) begin : g_pending
      assign pending[k] = line_r[c][k].pending;
    end

    a_one_flag_a_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flags[c].now && i_flags[c].late));

    // The open or closing member edge of a channel is the one pending entry.
    a_one_pending_member :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        pending
    ) == ((member_r[c] || close_r[c]) ? 1 : 0));

    a_decided_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_r[c][DELAY].pending);

    a_no_decision_without_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dec_valid[c] |-> (o_dec[c] == '0));

    a_open_or_closing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(member_r[c] && close_r[c]));

    a_age_thermometer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((age_r[c] & (age_r[c] + 1'b1)) == '0) && (member_r[c] || (age_r[c] == '0)));

    a_member_of_formed_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) decision[c].member |-> close_r[c]);
  end

  for (genvar s = 0; s < CLUSTER_SLOTS; s++) begin : g_slot_checks
    a_alloc_only_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid[s] |-> i_slot_free[s]);

    a_alloc_one_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take[s]));

    logic [RANGE_W-1:0] range_mask;  // channels of the allocated range

    assign range_mask = ((RANGE_W'(1) << o_alloc[s].size) - 1'b1) << o_alloc[s].first;

    a_alloc_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_alloc_valid[s] |-> (o_alloc[s].size >= 2) && (32'(o_alloc[s].size) <= CHANNELS)
        && (range_mask[RANGE_W-1:CHANNELS] == '0));

    // Exactly the channels of the allocated range take the slot, and no break
    // of the step lay between two of them.
    for (genvar c = 0; c < CHANNELS; c++) begin : g_range
      logic in_range;

      assign in_range = range_mask[c];

      a_members_contiguous :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_alloc_valid[s] |-> (decision[c].member && (32'(decision[c].slot) == s)) == in_range);

      if (c < CHANNELS - 1) begin : g_break
        a_members_within_breaks :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            o_alloc_valid[s] && in_range && range_mask[c+1] |-> !$past(
            i_breaks[c]
        ));
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_head_checks
    logic [CLUSTER_SLOTS-1:0] slots;

    for (genvar s = 0; s < CLUSTER_SLOTS; s++) begin : g_slot
      assign slots[s] = take[s][c];
    end

    a_head_one_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slots));
  end

  a_counts_within_closed_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_formed) + 32'(o_missed) <= 32'($past(
      closed_count
  )));

  a_formed_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> 32'(o_formed) == $countones(
      $past(o_alloc_valid)
  ));

endmodule
