// Collects the member hits of each formed cluster into one group buffer entry.
module tw_cluster_accumulator #(
    parameter int LOST_PORTS = 1
) (
    input  logic                                                                   i_clk,
    input  logic                                                                   i_rst_n,
    input  logic                                                                   i_test_mode,
    // slots written by the finder
    input  logic                   [tw_pkg::CLUSTER_SLOTS-1:0]                     i_alloc_valid,
    input  tw_pkg::cluster_alloc_t [tw_pkg::CLUSTER_SLOTS-1:0]                     i_alloc,
    // lookup output
    input  logic                                                                   i_hit_valid,
    input  tw_pkg::conv_hit_t                                                      i_hit,
    // members lost on the way
    input  logic                   [           LOST_PORTS-1:0]                     i_lost_valid,
    input  logic                   [           LOST_PORTS-1:0][tw_pkg::SLOT_W-1:0] i_lost_slot,
    // group buffer
    output logic                                                                   o_hit_valid,
    output tw_pkg::conv_hit_t                                                      o_hit,
    output logic                   [tw_pkg::CLUSTER_SLOTS-1:0]                     o_slot_free,
    output logic                   [                      2:0]                     o_held,
    output logic                                                                   o_block,
    // span completion and power
    output logic                                                                   o_oldest_valid,
    output logic                   [      tw_pkg::STAMP_W-1:0]                     o_oldest_stamp,
    output logic                                                                   o_busy
);

  import tw_pkg::*;

  localparam int SLOTS = CLUSTER_SLOTS;
  localparam int MEMBERS_MAX = 8;
  localparam int REPORT_W = $clog2(LOST_PORTS + 1);
  localparam int PENDING_W = CLUSTER_SIZE_W;

  // One member as the earliest-member rules see it
  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [FINE_W-1:0] fine;
    logic [GROUP_CHAN_W-1:0] channel;
  } member_t;

  // Calibrated order: stamp, then fine, then the lower channel
  function automatic logic before_in_time(input member_t first, input member_t second);
    if (first.stamp != second.stamp) return stamp_older(first.stamp, second.stamp);
    if (first.fine != second.fine) return first.fine < second.fine;
    return first.channel < second.channel;
  endfunction

  // Order of the RAW rule: stamp, then the lower channel
  function automatic logic before_in_stamp(
      input logic [STAMP_W-1:0] first_stamp, input logic [GROUP_CHAN_W-1:0] first_channel,
      input logic [STAMP_W-1:0] second_stamp, input logic [GROUP_CHAN_W-1:0] second_channel);
    if (first_stamp != second_stamp) return stamp_older(first_stamp, second_stamp);
    return first_channel < second_channel;
  endfunction

  // SLOT STATE
  logic [SLOTS-1:0] allocated_r;
  cluster_alloc_t [SLOTS-1:0] alloc_r;  // first channel and size
  logic [SLOTS-1:0][PENDING_W-1:0] pending_r;  // members neither arrived nor lost
  logic [SLOTS-1:0][MEMBERS_MAX-1:0] mask_r;
  hit_flags_t [SLOTS-1:0] flags_r;
  logic [SLOTS-1:0][CLUSTER_ACC_SUM_W-1:0] sum_r;
  member_t [SLOTS-1:0] by_time_r;
  member_t [SLOTS-1:0] by_stamp_r;

  logic [SLOTS-1:0] held;  // a member arrived, entry not yet written
  logic [SLOTS-1:0] complete;
  logic [SLOTS-1:0] writable;
  logic [SLOTS-1:0] write_slot;
  logic [SLOTS-1:0] release_slot;

  // CLOCK GATE
  // The loss report stage below stays on the group clock, because its
  // sources must see only a flop and the report valids would otherwise
  // reach the gate enable in the same cycle.
  logic acc_clk;
  logic clock_enable;

  tw_clock_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (clock_enable),
      .o_clk      (acc_clk)
  );

  // LOSS REPORTS
  // Reports are registered before they are counted, so that the sources,
  // among them the arbiter's age check, see only a flop.
  logic [LOST_PORTS-1:0] lost_valid_r;
  logic [LOST_PORTS-1:0][SLOT_W-1:0] lost_slot_r;
  logic [SLOTS-1:0][REPORT_W-1:0] lost_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_valid_r <= '0;
    end else if ((i_lost_valid != '0) || (lost_valid_r != '0)) begin
      lost_valid_r <= i_lost_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < LOST_PORTS; port++) begin
      if (i_lost_valid[port]) begin
        lost_slot_r[port] <= i_lost_slot[port];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      lost_count[slot] = '0;
      for (int port = 0; port < LOST_PORTS; port++) begin
        lost_count[slot] += REPORT_W'(lost_valid_r[port] && (lost_slot_r[port] == SLOT_W'(slot)));
      end
    end
  end

  // MEMBER UPDATE
  // One datapath serves the slot named by the member's decision. It reads
  // the slot registers and writes them back in the same cycle, so members
  // of one slot may follow each other back to back. Each slot has an adder
  // of its own for the width sum, because the slot select in front of one
  // shared adder put the sum past the period.
  logic                                                 member_in;
  logic                                                 pass_in;
  logic       [       SLOTS-1:0]                        member_slot;
  logic       [      SLOT_W-1:0]                        slot_in;
  hit_flags_t                                           member_flags;
  logic       [     WIDTH_W-1:0]                        member_width;
  member_t                                              incoming;
  logic                                                 first_member;
  logic                                                 take_time;
  logic                                                 take_stamp;
  logic       [GROUP_CHAN_W-1:0]                        offset;
  logic       [ MEMBERS_MAX-1:0]                        mask_next;
  hit_flags_t                                           flags_next;
  logic       [       SLOTS-1:0][CLUSTER_ACC_SUM_W-1:0] sum_next;

  assign member_in = i_hit_valid && i_hit.dec.member;
  assign pass_in = i_hit_valid && !i_hit.dec.member;

  // Member fields are taken through the member flag, so the passing hit bus
  // does not toggle the slot registers' inputs.
  assign slot_in = i_hit.dec.slot & {SLOT_W{member_in}};
  assign member_flags = i_hit.flags & {$bits(hit_flags_t) {member_in}};
  assign member_width = i_hit.width & {WIDTH_W{member_in}};

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      member_slot[slot] = member_in && (slot_in == SLOT_W'(slot));
    end
  end

  assign incoming.stamp = i_hit.stamp & {STAMP_W{member_in}};
  assign incoming.fine = i_hit.fine & {FINE_W{member_in}};
  assign incoming.channel = i_hit.channel[GROUP_CHAN_W-1:0] & {GROUP_CHAN_W{member_in}};

  assign first_member = (mask_r[slot_in] == '0);
  assign take_time = first_member || before_in_time(incoming, by_time_r[slot_in]);
  assign take_stamp = first_member || before_in_stamp(
      incoming.stamp, incoming.channel, by_stamp_r[slot_in].stamp, by_stamp_r[slot_in].channel
  );

  assign offset = incoming.channel - alloc_r[slot_in].first;
  assign mask_next = mask_r[slot_in] | (MEMBERS_MAX'(1) << offset);
  assign flags_next = flags_r[slot_in] | member_flags;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sum_next[slot] = sum_r[slot] + CLUSTER_ACC_SUM_W'(member_width);
    end
  end

  // SLOT REGISTERS
  // A slot loads on its allocation, a member, a loss report or its release.
  always_ff @(posedge acc_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_alloc_valid[slot]) begin
          allocated_r[slot] <= 1'b1;
        end else if (release_slot[slot]) begin
          allocated_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge acc_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      mask_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_alloc_valid[slot]) begin
          pending_r[slot] <= i_alloc[slot].size;
          mask_r[slot] <= '0;
        end else begin
          if (member_slot[slot] || (lost_count[slot] != '0)) begin
            pending_r[slot] <= pending_r[slot] - PENDING_W'(member_slot[slot])
                - PENDING_W'(lost_count[slot]);
          end
          if (member_slot[slot]) begin
            mask_r[slot] <= mask_next;
          end
        end
      end
    end
  end

  always_ff @(posedge acc_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_alloc_valid[slot]) begin
        alloc_r[slot] <= i_alloc[slot];
        flags_r[slot] <= '0;
        sum_r[slot]   <= '0;
      end else if (member_slot[slot]) begin
        flags_r[slot] <= flags_next;
        sum_r[slot]   <= sum_next[slot];
      end
      if (member_slot[slot] && take_time) begin
        by_time_r[slot] <= incoming;
      end
      if (member_slot[slot] && take_stamp) begin
        by_stamp_r[slot] <= incoming;
      end
    end
  end

  // COMPLETION
  // A slot whose members have all arrived or been reported lost is done.
  // With a member it leaves as an entry, otherwise it is freed at once.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      held[slot] = allocated_r[slot] && (mask_r[slot] != '0);
      complete[slot] = allocated_r[slot] && (pending_r[slot] == '0);
    end
  end

  assign writable = complete & held;

  // ENTRY WRITE
  // An entry takes a cycle in which no hit passes, lowest slot first.
  logic write_any;
  logic [SLOTS-1:0] write_first;
  logic block_nxt;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      write_first[slot] = writable[slot] && !seen;
      seen |= writable[slot];
    end
  end

  assign write_any = (writable != '0) && !pass_in;
  assign write_slot = write_first & {SLOTS{write_any}};
  assign release_slot = write_slot | (complete & ~held);

  // An entry stands for a RAW cluster at its earliest stamp, and otherwise
  // at its earliest calibrated time.
  member_t [SLOTS-1:0] chosen;
  conv_hit_t entry;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen[slot] = flags_r[slot].raw ? by_stamp_r[slot] : by_time_r[slot];
    end
  end

  always_comb begin
    member_t                                                  pick;
    cluster_alloc_t                                           alloc;
    logic           [                        MEMBERS_MAX-1:0] mask;
    hit_flags_t                                               flags;
    logic           [                  CLUSTER_ACC_SUM_W-1:0] sum;
    logic           [CLUSTER_ACC_SUM_W-CLUSTER_SUM_SHIFT-1:0] sum_periods;
    cluster_info_t                                            info;
    pick  = '0;
    alloc = '0;
    mask  = '0;
    flags = '0;
    sum   = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pick |= chosen[slot] & {$bits(member_t) {write_first[slot]}};
      alloc |= alloc_r[slot] & {$bits(cluster_alloc_t) {write_first[slot]}};
      mask |= mask_r[slot] & {MEMBERS_MAX{write_first[slot]}};
      flags |= flags_r[slot] & {$bits(hit_flags_t) {write_first[slot]}};
      sum |= sum_r[slot] & {CLUSTER_ACC_SUM_W{write_first[slot]}};
    end

    sum_periods = sum[CLUSTER_ACC_SUM_W-1:CLUSTER_SUM_SHIFT];
    info.first  = alloc.first;
    info.mask   = mask;
    if (sum_periods > (CLUSTER_ACC_SUM_W - CLUSTER_SUM_SHIFT)'(2 ** CLUSTER_SUM_W - 1)) begin
      info.sum = '1;
    end else begin
      info.sum = CLUSTER_SUM_W'(sum_periods);
    end

    entry = '0;
    entry.stamp = pick.stamp;
    entry.channel = CHAN_W'(pick.channel);
    entry.edge_type = EDGE_CLUSTER;
    entry.flags = flags;
    entry.fine = pick.fine;
    entry.width = info;
    entry.size_less = 3'(alloc.size - 1'b1);
  end

  // OUTPUT
  assign o_hit_valid = pass_in || write_any;
  assign o_hit = write_any ? entry : i_hit;

  // A completed entry that found no gap holds the lookup's intake from the
  // next cycle, until the records already inside have passed.
  assign block_nxt = (writable & ~write_slot) != '0;

  always_ff @(posedge acc_clk) begin
    if (!i_rst_n) begin
      o_block <= 1'b0;
    end else begin
      o_block <= block_nxt;
    end
  end

  // HELD PLACES
  // A member on the input is counted with its slot, because the hit has
  // left the buffer's count of hits on its port and its slot does not show
  // it yet.
  always_comb begin
    o_held = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_held += 3'(held[slot] || member_slot[slot]);
    end
  end

  // OLDEST HELD STAMP
  // The register takes this cycle's member beside the slots, so it covers a
  // member from the cycle after the lookup stopped covering it. A slot
  // written in this cycle still counts, which keeps the write select off
  // the compares, and the register loads once more after the write to drop
  // it. Every pair of candidates is compared side by side and the one that
  // none beats is taken, ties to the lower index, so the stage holds one
  // compare instead of a tree of them.
  localparam int LEAVES = SLOTS + 1;

  logic [ LEAVES-1:0]              leaf_valid;
  logic [ LEAVES-1:0][STAMP_W-1:0] leaf_stamp;
  logic [ LEAVES-1:0]              leaf_pick;
  logic                            oldest_valid_nxt;
  logic [STAMP_W-1:0]              oldest_stamp_nxt;
  logic                            oldest_valid_r;
  logic                            oldest_load;
  logic                            wrote_r;
  logic [STAMP_W-1:0]              oldest_stamp_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      leaf_valid[slot] = held[slot];
      leaf_stamp[slot] = by_stamp_r[slot].stamp;
    end
    leaf_valid[SLOTS] = member_in;
    leaf_stamp[SLOTS] = incoming.stamp;
  end

  always_comb begin
    oldest_stamp_nxt = '0;
    for (int a = 0; a < LEAVES; a++) begin
      leaf_pick[a] = leaf_valid[a];
      for (int b = 0; b < LEAVES; b++) begin
        if (a < b) begin
          leaf_pick[a] &= !leaf_valid[b] || stamp_older(leaf_stamp[a], leaf_stamp[b]);
        end else if (a > b) begin
          leaf_pick[a] &= !leaf_valid[b] || !stamp_older(leaf_stamp[b], leaf_stamp[a]);
        end
      end
      oldest_stamp_nxt |= leaf_stamp[a] & {STAMP_W{leaf_pick[a]}};
    end
  end

  assign oldest_valid_nxt = (leaf_valid != '0);

  assign oldest_load = member_in || wrote_r;

  always_ff @(posedge acc_clk) begin
    if (!i_rst_n) begin
      wrote_r <= 1'b0;
      oldest_valid_r <= 1'b0;
    end else begin
      wrote_r <= write_any;
      if (oldest_load) begin
        oldest_valid_r <= oldest_valid_nxt;
      end
    end
  end

  always_ff @(posedge acc_clk) begin
    if (oldest_load) begin
      oldest_stamp_r <= oldest_stamp_nxt;
    end
  end

  assign o_oldest_valid = oldest_valid_r;
  assign o_oldest_stamp = oldest_stamp_r;

  // The register of the oldest stamp loads once more after the last write.
  assign o_busy = (allocated_r != '0) || wrote_r;
  assign o_slot_free = ~allocated_r;

  // GATE ENABLE
  // Open for a member, a counted loss, an allocation, a completed slot, a
  // held block and the oldest stamp's load after the last write.
  assign clock_enable = member_in || (i_alloc_valid != '0) || (lost_valid_r != '0)
      || (complete != '0) || o_block || wrote_r;

  // ASSERTIONS
  logic [SLOTS-1:0][REPORT_W:0] taken;  // members and losses counted this cycle

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      taken[slot] = (REPORT_W + 1)'(member_slot[slot]) + (REPORT_W + 1)'(lost_count[slot]);
    end
  end

  // With the enable low every gated register would keep its value, so a
  // closed gate loses nothing.
  a_gate_open_for_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clock_enable |-> (i_alloc_valid == '0) && (member_slot == '0) && (lost_count == '0)
      && (release_slot == '0) && (block_nxt == o_block) && (write_any == wrote_r) && !oldest_load);

  a_member_for_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      member_in |-> allocated_r[slot_in] && (pending_r[slot_in] != '0))
  else $error("accumulator: member for slot %0d, which waits for none", slot_in);

  a_member_inside_cluster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      member_in |-> (PENDING_W'(offset) < alloc_r[slot_in].size) && !mask_r[slot_in][offset])
  else $error("accumulator: member channel %0d outside its cluster or repeated", incoming.channel);

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      write_slot
  ) && !(write_any && pass_in));

  a_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_any |-> !$isunknown(entry));

  a_entry_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (writable != '0) |-> ##[0:16] write_any)
  else $error("accumulator: a completed entry found no gap");

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      oldest_load && oldest_valid_nxt |-> $onehot(
      leaf_pick
  ));

  a_held_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_held <= 3'(SLOTS));

  a_held_covers_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(held) <= int'(o_held));

  a_oldest_clear_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> !o_oldest_valid);

  a_busy_with_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_block |-> o_busy);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_alloc_free_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[slot] |-> !allocated_r[slot])
    else $error("accumulator: slot %0d allocated while in use", slot);

    a_alloc_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[slot] |-> (i_alloc[slot].size >= PENDING_W'(2))
        && (int'(i_alloc[slot].first) + int'(i_alloc[slot].size) <= MEMBERS_MAX));

    a_loss_for_open_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (lost_count[slot] != '0) |-> allocated_r[slot] && !i_alloc_valid[slot]);

    // Arrived and lost members never exceed the size.
    a_within_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        allocated_r[slot] |-> taken[slot] <= (REPORT_W + 1)'(pending_r[slot]))
    else $error("accumulator: slot %0d counts more members than its size", slot);

    a_pending_by_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        allocated_r[slot] |-> int'(pending_r[slot]) + $countones(
        mask_r[slot]
    ) <= int'(alloc_r[slot].size));

    a_raw_earliest_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held[slot] |-> stamp_older(
        by_stamp_r[slot].stamp, by_time_r[slot].stamp
    ));

    a_oldest_covers_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held[slot] |-> o_oldest_valid && stamp_older(
        o_oldest_stamp, by_stamp_r[slot].stamp
    ))
    else $error("accumulator: oldest stamp later than slot %0d", slot);
  end

endmodule
