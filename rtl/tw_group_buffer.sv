// Group hit buffer with a time index, held trigger windows and scans into the merger stream.
module tw_group_buffer #(
    parameter int DEPTH = tw_pkg::BUF_DEPTH,
    parameter int INDEX_STEP = tw_pkg::INDEX_STEP,  // cycles between index entries, power of two
    parameter int INDEX_SLOTS = tw_pkg::INDEX_SLOTS,  // power of two
    parameter int WINDOW_DEPTH = tw_pkg::TRIG_DEPTH,  // power of two
    parameter int QUEUE_DEPTH = 8
) (
    input  logic                                        i_clk,
    input  logic                                        i_clk_write,     // the group's gated clock
    input  logic                                        i_rst_n,
    input  logic                                        i_test_mode,
    input  logic              [    tw_pkg::COUNT_W-1:0] i_count,
    input  logic                                        i_hit_valid,
    input  tw_pkg::conv_hit_t                           i_hit,
    output logic                                        o_ready,
    output logic                                        o_write_busy,
    input  logic              [                    2:0] i_held,
    input  logic              [    tw_pkg::STAMP_W-1:0] i_oldest_stamp,
    output logic                                        o_word_valid,
    output tw_pkg::grp_word_t                           o_word,
    input  logic                                        i_word_ready,
    // readout queue
    input  logic                                        i_item_valid,
    input  tw_pkg::item_t                               i_item,
    output logic                                        o_item_pop,
    input  logic                                        i_stale_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The stale horizon is used at index resolution.
    input  logic              [tw_pkg::BUF_STAMP_W-1:0] i_stale_stamp,
    // verilator lint_on UNUSEDSIGNAL
    // windows released by the trigger unit
    input  logic                                        i_window_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A window start is looked up at index resolution.
    input  logic              [tw_pkg::BUF_STAMP_W-1:0] i_window_start,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              [tw_pkg::BUF_STAMP_W-1:0] i_window_stop,
    // full-buffer policy
    output logic                                        o_blocked,
    output logic              [    tw_pkg::STAMP_W-1:0] o_blocked_stop
);

  // WIDTHS AND TYPES
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = $clog2(INDEX_SLOTS * INDEX_STEP + DEPTH);  // outlasts the time index
  localparam int STAMP_W = tw_pkg::BUF_STAMP_W;
  localparam int SHORT_W = tw_pkg::STAMP_W;
  localparam int STEP_W = $clog2(INDEX_STEP);
  localparam int INDEX_W = $clog2(INDEX_SLOTS);
  localparam int SLOT_W = STAMP_W - STEP_W;
  localparam int SEQ_W = tw_pkg::SEQ_W;
  localparam int CYCLE_W = tw_pkg::CYCLE_W;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int CREDIT_W = QUEUE_W + 2;
  localparam int WINDOW_W = $clog2(WINDOW_DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [FILL_W:0] age_t;  // distance back from the write pointer, top bit set past the depth
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic {
    SCAN_FRAME  = 1'b0,
    SCAN_WINDOW = 1'b1
  } scan_kind_e;

  // One scan covers the stamps [start, stop).
  typedef struct packed {
    stamp_t start;
    stamp_t stop;
    logic [SEQ_W-1:0] seq;
    scan_kind_e kind;
  } scan_req_t;


  typedef struct packed {
    logic marker;
    scan_req_t req;
  } token_t;

  typedef enum logic [2:0] {
    STATE_WAIT,
    STATE_LOOKUP,
    STATE_START,
    STATE_LIMIT,
    STATE_RUN
  } scan_state_e;

  function automatic stamp_t widen(input logic [SHORT_W-1:0] stamp, input stamp_t count);
    logic borrow;
    borrow = stamp > count[SHORT_W-1:0];
    return {count[STAMP_W-1:SHORT_W] - (STAMP_W - SHORT_W)'(borrow), stamp};
  endfunction

  // Signed distance test, valid while both stamps lie within half the stamp range.
  function automatic logic at_or_after(input stamp_t stamp, input stamp_t mark);
    stamp_t difference;
    difference = stamp - mark;
    return !difference[STAMP_W-1];
  endfunction

  // Order of two live pointers, those from the head to the write pointer.
  // They lie within a buffer's depth of each other, so the sign of their
  // difference in one bit more than the depth orders them without a
  // subtraction from the head.
  function automatic logic ptr_at_or_after(input logic [FILL_W:0] pointer,
                                           input logic [FILL_W:0] mark);
    logic [FILL_W:0] difference;
    difference = pointer - mark;
    return !difference[FILL_W];
  endfunction

  // An age is the distance from a pointer forward to the write pointer, kept
  // exactly up to the depth and marked far beyond it, which is all a live
  // test against the fill level needs. The high bits are only compared, so
  // the carry chain is as short as the fill level.
  localparam int FAR_W = PTR_W - FILL_W;

  function automatic age_t age_of(input ptr_t pointer, input ptr_t write);
    logic [FILL_W:0] low;
    logic [FAR_W-1:0] far_write;
    logic [FAR_W-1:0] far_pointer;
    logic far;
    low = {1'b0, write[FILL_W-1:0]} - {1'b0, pointer[FILL_W-1:0]};
    far_write = write[PTR_W-1:FILL_W];
    far_pointer = pointer[PTR_W-1:FILL_W];
    if (low[FILL_W]) begin
      far = far_write != far_pointer + 1'b1;
    end else begin
      far = far_write != far_pointer;
    end
    return {far, low[FILL_W-1:0]};
  endfunction

  function automatic age_t age_step(input age_t age, input logic step);
    age_t sum;
    sum = age + age_t'(step);
    return {age[FILL_W] | sum[FILL_W], sum[FILL_W-1:0]};
  endfunction

  // INPUT STAGE
  // The hit and the write pointer run on the group's gated clock. The count
  // and the oldest stamp keep the free clock, because the time index and
  // span completion go on while the group is closed.
  logic                            in_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  tw_pkg::conv_hit_t               in_hit_r;  // its cluster decision is spent upstream
  // verilator lint_on UNUSEDSIGNAL
  stamp_t                          in_count_r;
  logic              [SHORT_W-1:0] in_oldest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r  <= '0;
      in_oldest_r <= '0;
    end else begin
      in_count_r  <= i_count[STAMP_W-1:0];
      in_oldest_r <= i_oldest_stamp;
    end
  end

  always_ff @(posedge i_clk_write) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_hit_valid;
    end
  end

  always_ff @(posedge i_clk_write) begin
    if (i_hit_valid) begin
      in_hit_r <= i_hit;
    end
  end

  assign o_write_busy = in_valid_r;

  // WRITE STAGE
  // The fill level is a register that follows every write and head move, so
  // the full test and the live tests compare with it and none waits on a
  // subtraction from the head.
  ptr_t             wr_ptr_r;
  ptr_t             head_r;
  fill_t            used_r;  // entries from the head to the write pointer
  fill_t            used_step;  // fill level after the write alone
  ptr_t             used;
  ptr_t             wr_next;
  logic             full;
  logic             write_en;
  tw_pkg::buf_hit_t write_data;

  assign used = ptr_t'(used_r);
  assign full = (used_r == fill_t'(DEPTH));
  assign write_en = in_valid_r && !full;
  assign wr_next = wr_ptr_r + ptr_t'(write_en);
  assign used_step = used_r + fill_t'(write_en);

  // A cluster entry has no walk selection, and its size less one takes that
  // field and the spare bit.
  always_comb begin
    write_data.stamp = widen(in_hit_r.stamp, in_count_r);
    write_data.spare = 1'b0;
    write_data.channel = in_hit_r.channel[tw_pkg::GROUP_CHAN_W-1:0];
    write_data.walk = in_hit_r.walk;
    write_data.edge_type = in_hit_r.edge_type;
    write_data.flags = in_hit_r.flags;
    write_data.fine = in_hit_r.fine;
    write_data.width = in_hit_r.width;
    if (in_hit_r.edge_type == tw_pkg::EDGE_CLUSTER) begin
      {write_data.spare, write_data.walk} = in_hit_r.size_less;
    end
  end

  always_ff @(posedge i_clk_write) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (write_en) begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
    end
  end

  // The live tests of a released window read a copy of the write pointer,
  // because the pointer's fan-out put the window's start select, which
  // drives every slot of the window store, past the period. The copy is
  // kept, so that synthesis does not merge it back.
  (* keep *) ptr_t wr_ptr_take_r;

  always_ff @(posedge i_clk_write) begin
    if (!i_rst_n) begin
      wr_ptr_take_r <= '0;
    end else if (write_en) begin
      wr_ptr_take_r <= wr_ptr_take_r + 1'b1;
    end
  end

  // TIME INDEX
  // The entry of slot a (stamps 128 a to 128 a + 127) holds the write pointer
  // seen while the write stage count equals 128 a, before that cycle's write.
  // It is loaded in the first cycle of its slot, because a frame scan asks for
  // it a few cycles after the boundary. Entries are written in slot order, so
  // an entry holds the slot asked for when that slot is among the last loads,
  // and no tag is stored.
  ptr_t                index_r                                             [INDEX_SLOTS];
  logic                index_clk;
  slot_t               last_slot_r;  // slot of the newest entry
  logic  [  INDEX_W:0] loads_r;  // entries written since reset, saturating
  logic                index_load;
  logic  [INDEX_W-1:0] index_waddr;

  function automatic logic slot_written(input slot_t slot, input slot_t last,
                                        input logic [INDEX_W:0] loads);
    slot_t age;
    age = last - slot;
    return age < SLOT_W'(loads);
  endfunction

  // The count stays at zero for a cycle after reset, and that slot is loaded
  // once, so the load count never covers a slot from before the reset.
  assign index_load  = (in_count_r[STEP_W-1:0] == '0)
      && ((in_count_r[STAMP_W-1:STEP_W] != last_slot_r) || (loads_r == '0));
  assign index_waddr = in_count_r[STEP_W+:INDEX_W];

  always_ff @(posedge index_clk) begin
    if (!i_rst_n) begin
      last_slot_r <= '0;
      loads_r <= '0;
    end else if (index_load) begin
      last_slot_r <= in_count_r[STAMP_W-1:STEP_W];
      if (!loads_r[INDEX_W]) begin
        loads_r <= loads_r + 1'b1;
      end
    end
  end

  // The write pointer would drive all entries, so each quarter of the index
  // loads from a copy of its own. A copy takes the pointer a cycle before
  // the load, and the write of that cycle is added at the load, which keeps
  // the write enable off the pointer's increment.
  localparam int INDEX_COPIES = (INDEX_SLOTS >= 32) ? 4 : 1;
  localparam int COPY_SHIFT = INDEX_W - $clog2(INDEX_COPIES);
  localparam int COPY_W = (INDEX_COPIES > 1) ? $clog2(INDEX_COPIES) : 1;

  ptr_t              index_copy_r                                [INDEX_COPIES];
  logic              copy_step_r;
  logic              copy_load;
  logic [COPY_W-1:0] copy_wsel;  // copy of the next slot
  logic [COPY_W-1:0] copy_rsel;  // copy of the slot being loaded

  assign copy_load = i_count[STEP_W-1:0] == '0;
  assign copy_wsel = COPY_W'(i_count[STEP_W+:INDEX_W] >> COPY_SHIFT);
  assign copy_rsel = COPY_W'(index_waddr >> COPY_SHIFT);

  // The index loads in two cycles a slot, so it sits behind a gate of its
  // own. The gates that synthesis inserts for its entries, several to an
  // entry, then see no free clock.
  tw_clock_gate u_index_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (copy_load || index_load),
      .o_clk      (index_clk)
  );

  always_ff @(posedge index_clk) begin
    if (!i_rst_n) begin
      index_copy_r <= '{default: '0};
      copy_step_r  <= 1'b0;
    end else if (copy_load) begin
      index_copy_r[copy_wsel] <= wr_ptr_r;
      copy_step_r <= write_en;
    end
  end

  always_ff @(posedge index_clk) begin
    for (int slot = 0; slot < INDEX_SLOTS; slot++) begin
      if (index_load && (index_waddr == INDEX_W'(slot))) begin
        index_r[slot] <= index_copy_r[slot>>COPY_SHIFT] + ptr_t'(copy_step_r);
      end
    end
  end

  // Scan and stale read, with its own stage
  scan_state_e state_r;
  scan_req_t   req_r;
  slot_t       read_slot;
  logic        index_read;
  logic        index_rd_valid_r;
  ptr_t        index_rd_ptr_r;
  age_t        index_rd_age;

  // While waiting in event mode the port looks up the stale horizon.
  logic        stale_valid_r;
  logic        cursor_valid;
  logic        cursor_event;

  always_comb begin
    case (state_r)
      STATE_WAIT: read_slot = i_stale_stamp[STAMP_W-1:STEP_W];
      STATE_LOOKUP: read_slot = req_r.start[STAMP_W-1:STEP_W];
      default: read_slot = req_r.stop[STAMP_W-1:STEP_W];
    endcase
  end

  assign index_read = (state_r == STATE_WAIT) || (state_r == STATE_LOOKUP) || (state_r == STATE_START);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_valid_r <= 1'b0;
      index_rd_valid_r <= 1'b0;
    end else begin
      stale_valid_r <= (state_r == STATE_WAIT) && i_stale_valid && !cursor_valid;
      if (index_read) begin
        index_rd_valid_r <= slot_written(read_slot, last_slot_r, loads_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_read) begin
      index_rd_ptr_r <= index_r[read_slot[INDEX_W-1:0]];
    end
  end

  // An entry is live while its age is at most the fill level.
  assign index_rd_age = age_of(index_rd_ptr_r, wr_ptr_r);

  // SPAN COMPLETION
  // The oldest stamp is widened one stage after the input register, so it is
  // compared against a write pointer that holds every hit delivered before it.
  stamp_t                   oldest_r;
  logic                     passed_r;
  logic                     slot_passed_r;  // the current slot's start is passed
  logic   [INDEX_SLOTS-1:0] index_passed_r;  // the entry holds every hit of the slot before

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r <= '0;
      passed_r <= 1'b0;
      slot_passed_r <= 1'b0;
    end else begin
      oldest_r <= widen(in_oldest_r, in_count_r);
      passed_r <= at_or_after(oldest_r, req_r.stop);
      slot_passed_r <= at_or_after(oldest_r, {in_count_r[STAMP_W-1:STEP_W], {STEP_W{1'b0}}});
    end
  end

  always_ff @(posedge index_clk) begin
    if (!i_rst_n) begin
      index_passed_r <= '0;
    end else if (index_load) begin
      index_passed_r[index_waddr] <= slot_passed_r;
    end
  end

  // HELD WINDOWS
  // A released window takes its start pointer from the index at once, while
  // the entry is still live. Its stop pointer is the write pointer when span
  // completion passes its end. A window whose end was passed before it came
  // in takes the entry two slot starts after its last cycle instead, when
  // that entry was loaded after its slot start was passed, or else the
  // write pointer at once.
  logic   [      WINDOW_W:0] win_wr_r;
  logic   [      WINDOW_W:0] win_end_r;  // next window to test for its end
  logic   [      WINDOW_W:0] win_rd_r;  // window being scanned or next
  logic   [WINDOW_DEPTH-1:0] win_ended_r;
  ptr_t                      win_start_ptr_r                               [WINDOW_DEPTH];
  ptr_t                      win_stop_ptr_r                                [WINDOW_DEPTH];
  stamp_t                    win_stop_r                                    [WINDOW_DEPTH];
  logic                      take_valid_r;
  logic                      take_written_r;
  ptr_t                      take_ptr_r;
  age_t                      take_age;
  stamp_t                    take_stop_r;
  logic                      take_passed_r;
  logic                      take_stop_usable_r;
  ptr_t                      take_stop_entry_r;
  age_t                      take_stop_age;
  ptr_t                      take_start_ptr;
  ptr_t                      take_stop_ptr;
  slot_t                     take_slot;
  slot_t                     take_stop_slot;
  // verilator lint_off UNUSEDSIGNAL
  // A window's last cycle is looked up at index resolution.
  stamp_t                    window_last;
  // verilator lint_on UNUSEDSIGNAL
  logic                      end_pass_r;
  logic                      end_skip;
  logic                      window_held;
  logic                      window_ended;
  logic                      end_waiting;
  logic                      window_done;
  ptr_t                      held_start_ptr;
  age_t                      held_age_r;  // age of the held start pointer
  logic                      take_start_live;
  logic   [    WINDOW_W-1:0] rd_next_slot;
  logic   [    WINDOW_W-1:0] win_after_slot;
  logic   [    WINDOW_W-1:0] win_rd_slot;
  logic   [    WINDOW_W-1:0] win_end_slot;
  logic   [    WINDOW_W-1:0] win_wr_slot;

  assign take_slot = i_window_start[STAMP_W-1:STEP_W];
  assign window_last = i_window_stop - 1'b1;
  assign take_stop_slot = window_last[STAMP_W-1:STEP_W] + SLOT_W'(2);
  assign win_rd_slot = win_rd_r[WINDOW_W-1:0];
  assign win_end_slot = win_end_r[WINDOW_W-1:0];
  assign win_wr_slot = win_wr_r[WINDOW_W-1:0];
  assign window_held = (win_rd_r != win_wr_r);
  assign window_ended = win_ended_r[win_rd_slot];
  assign end_waiting = (win_end_r != win_wr_r);
  assign end_skip = end_waiting && win_ended_r[win_end_slot];
  assign held_start_ptr = win_start_ptr_r[win_rd_slot];

  // An entry that is not live any more gives the head instead, which the
  // scan may then read from without loss.
  assign take_age = age_of(take_ptr_r, wr_ptr_take_r);
  assign take_start_live = take_written_r && (take_age <= age_t'(used_r));
  assign take_start_ptr = take_start_live ? take_ptr_r : head_r;
  assign take_stop_age = age_of(take_stop_entry_r, wr_ptr_take_r);
  assign take_stop_ptr = (take_stop_usable_r && (take_stop_age <= age_t'(used_r))) ? take_stop_entry_r
      : wr_ptr_take_r;

  // The held windows load only while a window comes in or is held, so they
  // sit behind a gate of their own. No window is held in triggerless
  // readout, where the gate stays closed.
  logic window_open;
  logic window_clk;

  assign window_open = i_window_valid || take_valid_r || end_pass_r || window_held;

  tw_clock_gate u_window_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (window_open),
      .o_clk      (window_clk)
  );

  always_ff @(posedge window_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
    end else begin
      take_valid_r <= i_window_valid;
    end
  end

  always_ff @(posedge window_clk) begin
    if (i_window_valid) begin
      take_written_r <= slot_written(take_slot, last_slot_r, loads_r);
      take_ptr_r <= index_r[take_slot[INDEX_W-1:0]];
      take_stop_r <= i_window_stop;
      take_passed_r <= at_or_after(oldest_r, i_window_stop);
      take_stop_usable_r <= slot_written(
          take_stop_slot, last_slot_r, loads_r
      ) && index_passed_r[take_stop_slot[INDEX_W-1:0]];
      take_stop_entry_r <= index_r[take_stop_slot[INDEX_W-1:0]];
    end
  end

  always_ff @(posedge window_clk) begin
    if (take_valid_r) begin
      win_start_ptr_r[win_wr_slot] <= take_start_ptr;
      win_stop_r[win_wr_slot] <= take_stop_r;
    end

    // A window taken already ended and the end pass of an earlier one can
    // meet in one cycle, when the later window ends first. They write
    // different slots, so both are made.
    if (take_valid_r && take_passed_r) begin
      win_stop_ptr_r[win_wr_slot] <= take_stop_ptr;
    end
    if (end_pass_r) begin
      win_stop_ptr_r[win_end_slot] <= wr_ptr_r;
    end
  end

  // The pass test is registered like the frame end, and the test pointer
  // moves on only after it, so each test sees the window it ends. Windows
  // that came in ended are stepped over.
  always_ff @(posedge window_clk) begin
    if (!i_rst_n) begin
      win_wr_r <= '0;
      win_end_r <= '0;
      win_rd_r <= '0;
      win_ended_r <= '0;
      end_pass_r <= 1'b0;
    end else begin
      end_pass_r <= !end_pass_r && end_waiting && !win_ended_r[win_end_slot] && at_or_after(
          oldest_r, win_stop_r[win_end_slot]
      );
      if (take_valid_r) begin
        win_wr_r <= win_wr_r + 1'b1;
        win_ended_r[win_wr_slot] <= take_passed_r;
      end
      if (end_pass_r) begin
        win_ended_r[win_end_slot] <= 1'b1;
      end
      if (end_pass_r || end_skip) begin
        win_end_r <= win_end_r + 1'b1;
      end
      if (window_done) begin
        win_rd_r <= win_rd_r + 1'b1;
      end
    end
  end

  // The age of the oldest held start is kept for the slot read next, from
  // the window written into it or from the stored pointer, so the head move
  // tests it without a subtraction. Both ages are kept nets, because
  // synthesis otherwise merges them into one subtraction after the select.
  (* keep *)age_t taken_start_age;
  (* keep *)age_t after_start_age;

  assign win_after_slot = win_rd_slot + 1'b1;
  assign rd_next_slot = window_done ? win_after_slot : win_rd_slot;
  assign taken_start_age = age_of(take_ptr_r, wr_next);
  assign after_start_age = age_of(win_start_ptr_r[win_after_slot], wr_next);

  // The stop pointer of the slot read next is kept in a register of its own,
  // because the slot mux in front of the scan's stop test took most of the
  // period. It follows both writes of the stop pointers.
  ptr_t held_stop_ptr_r;
  ptr_t held_stop_ptr_nxt;
  logic take_to_next_slot;
  logic end_to_next_slot;

  assign take_to_next_slot = window_done ? (win_wr_slot == win_after_slot)
      : (win_wr_slot == win_rd_slot);
  assign end_to_next_slot = window_done ? (win_end_slot == win_after_slot)
      : (win_end_slot == win_rd_slot);

  always_comb begin
    held_stop_ptr_nxt = window_done ? win_stop_ptr_r[win_after_slot] : held_stop_ptr_r;
    if (take_valid_r && take_passed_r && take_to_next_slot) begin
      held_stop_ptr_nxt = take_stop_ptr;
    end
    if (end_pass_r && end_to_next_slot) begin
      held_stop_ptr_nxt = wr_ptr_r;
    end
  end

  always_ff @(posedge window_clk) begin
    held_stop_ptr_r <= held_stop_ptr_nxt;
  end

  always_ff @(posedge window_clk) begin
    if (take_valid_r && (win_wr_slot == rd_next_slot)) begin
      held_age_r <= take_start_live ? taken_start_age : age_t'(used_step);
    end else if (window_done) begin
      held_age_r <= after_start_age;
    end else if (window_held && write_en) begin
      held_age_r <= age_step(held_age_r, 1'b1);
    end
  end

  // A record waiting at a full buffer can get in only once the oldest held
  // window has ended, so the group drops records stamped before that end.
  // The stop is read only with the flag, which is set only while a window
  // is held, so it keeps the window clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_blocked <= 1'b0;
    end else begin
      o_blocked <= cursor_event && window_held && !window_ended;
    end
  end

  always_ff @(posedge window_clk) begin
    if (!i_rst_n) begin
      o_blocked_stop <= '0;
    end else begin
      o_blocked_stop <= win_stop_r[win_rd_slot][SHORT_W-1:0];
    end
  end

  // SCAN CONTROL
  ptr_t                            scan_ptr_r;
  ptr_t                            end_ptr_r;
  logic                            end_latched_r;
  ptr_t                            limit_r;
  logic                            limit_known_r;
  ptr_t                            bound;
  logic                            room;
  logic                            issue_read;
  logic                            issue_marker;
  logic                            entry_usable;
  ptr_t                            start_ptr;
  logic                            limit_capture;
  logic                            limit_lost;
  // verilator lint_off UNUSEDSIGNAL
  // Only the frame bits inside the buffer stamp name a frame's start.
  logic      [tw_pkg::FRAME_W-1:0] cursor_frame;
  logic      [tw_pkg::FRAME_W-1:0] cursor_frame_next;
  // verilator lint_on UNUSEDSIGNAL
  logic                            load_req;
  scan_req_t                       cursor_req;

  logic                            rd0_valid_r;
  token_t                          rd0_r;
  logic                            rd1_valid_r;
  token_t                          rd1_r;
  logic      [          QUEUE_W:0] queue_count_r;

  assign bound = end_latched_r ? end_ptr_r : wr_ptr_r;
  assign room = (CREDIT_W'(queue_count_r) + CREDIT_W'(rd0_valid_r) + CREDIT_W'(rd1_valid_r))
      < CREDIT_W'(QUEUE_DEPTH);
  assign issue_read = (state_r == STATE_RUN) && room && (scan_ptr_r != bound);
  assign issue_marker = (state_r == STATE_RUN) && room && end_latched_r && (scan_ptr_r == end_ptr_r);
  assign window_done = issue_marker && (req_r.kind == SCAN_WINDOW);

  // A scan that chased the write pointer may already be past its window's
  // stop pointer, and then ends where it stands. The test uses the scan
  // pointer before its increment, which keeps the adder off the compare.
  ptr_t scan_next;
  ptr_t window_end_ptr;
  logic scan_at_stop;

  assign scan_next = scan_ptr_r + ptr_t'(issue_read);
  assign scan_at_stop = ptr_at_or_after(scan_ptr_r[FILL_W:0], held_stop_ptr_r[FILL_W:0]);
  assign window_end_ptr = scan_at_stop ? scan_next : held_stop_ptr_r;

  // A looked-up entry is used only when it was written for this stamp and lies
  // between the head and the write pointer; otherwise the scan starts at the head.
  assign entry_usable = index_rd_valid_r && (index_rd_age <= age_t'(used_r));
  assign start_ptr = (req_r.kind == SCAN_WINDOW) ? held_start_ptr
      : entry_usable ? index_rd_ptr_r : head_r;

  // Frame free limit: the write pointer at the frame end, taken live from the
  // write stage or from the index when the write stage is already past it.
  assign limit_capture = !limit_known_r && (req_r.kind == SCAN_FRAME) && (in_count_r == req_r.stop);
  assign limit_lost = !entry_usable && !at_or_after(req_r.stop, in_count_r);

  // READOUT SEQUENCE
  tw_item_cursor u_cursor (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_count     (i_count),
      .i_item_valid(i_item_valid),
      .i_item      (i_item),
      .o_item_pop  (o_item_pop),
      .o_valid     (cursor_valid),
      .o_is_event  (cursor_event),
      .o_frame     (cursor_frame),
      .o_frame_next(cursor_frame_next),
      .i_done      (issue_marker)
  );

  // An event's item reaches the port a cycle before its window is held.
  assign load_req = (state_r == STATE_WAIT) && cursor_valid && (!cursor_event || window_held);

  always_comb begin
    cursor_req.seq = req_r.seq;
    if (cursor_event) begin
      cursor_req.start = i_item.start;
      cursor_req.stop  = i_item.stop;
      cursor_req.kind  = SCAN_WINDOW;
    end else begin
      cursor_req.start = {cursor_frame[STAMP_W-CYCLE_W-1:0], {CYCLE_W{1'b0}}};
      cursor_req.stop  = cursor_req.start + stamp_t'(tw_pkg::FRAME_CYCLES);
      cursor_req.kind  = SCAN_FRAME;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_WAIT;
      req_r.start <= '0;
      req_r.stop <= stamp_t'(tw_pkg::FRAME_CYCLES);
      req_r.seq <= '0;
      req_r.kind <= SCAN_FRAME;
      scan_ptr_r <= '0;
      end_ptr_r <= '0;
      end_latched_r <= 1'b0;
    end else begin
      case (state_r)
        STATE_WAIT: begin
          if (load_req) begin
            req_r   <= cursor_req;
            state_r <= STATE_LOOKUP;
          end
        end
        STATE_LOOKUP: state_r <= STATE_START;
        STATE_START: begin
          scan_ptr_r <= start_ptr;
          state_r <= STATE_LIMIT;
        end
        STATE_LIMIT:  state_r <= STATE_RUN;
        default: begin
          if (!end_latched_r) begin
            if ((req_r.kind == SCAN_FRAME) && passed_r) begin
              end_ptr_r <= wr_ptr_r;
              end_latched_r <= 1'b1;
            end else if ((req_r.kind == SCAN_WINDOW) && window_ended) begin
              end_ptr_r <= window_end_ptr;
              end_latched_r <= 1'b1;
            end
          end
          if (issue_read) begin
            scan_ptr_r <= scan_ptr_r + 1'b1;
          end
          if (issue_marker) begin
            req_r.seq <= req_r.seq + 1'b1;
            end_latched_r <= 1'b0;
            state_r <= STATE_WAIT;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
      limit_known_r <= 1'b0;
    end else if (issue_marker) begin
      limit_known_r <= 1'b0;
    end else if (limit_capture) begin
      limit_r <= wr_ptr_r;
      limit_known_r <= 1'b1;
    end else if ((state_r == STATE_LIMIT) && !limit_known_r && (req_r.kind == SCAN_FRAME)) begin
      if (entry_usable) begin
        limit_r <= index_rd_ptr_r;
        limit_known_r <= 1'b1;
      end else if (limit_lost) begin
        limit_r <= scan_ptr_r;
        limit_known_r <= 1'b1;
      end
    end
  end

  // Whether the scan has passed a known free limit is kept in a register,
  // taken on the next scan pointer and limit, so the head move of a frame
  // run selects without a compare. The scan pointer stands still in the
  // cycle before the run, so its load at the start is left out.
  logic [FILL_W:0] scan_step;
  logic past_limit_r;
  logic past_limit_nxt;

  assign scan_step = scan_ptr_r[FILL_W:0] + (FILL_W + 1)'(issue_read);

  always_comb begin
    past_limit_nxt = limit_known_r && !ptr_at_or_after(limit_r[FILL_W:0], scan_step);
    if (issue_marker) begin
      past_limit_nxt = 1'b0;
    end else if (limit_capture) begin
      past_limit_nxt = !ptr_at_or_after(wr_ptr_r[FILL_W:0], scan_step);
    end else if ((state_r == STATE_LIMIT) && !limit_known_r && (req_r.kind == SCAN_FRAME)) begin
      if (entry_usable) begin
        past_limit_nxt = !ptr_at_or_after(index_rd_ptr_r[FILL_W:0], scan_ptr_r[FILL_W:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_limit_r <= 1'b0;
    end else begin
      past_limit_r <= past_limit_nxt;
    end
  end

  // HEAD
  // A frame scan frees what it has read up to the free limit, so the next scan
  // can rewind to its own index entry. In event mode the head follows the
  // oldest held window start, or the stale horizon once no window is held.
  ptr_t  head_nxt;
  fill_t head_used;  // fill level after a head move
  logic  head_load;
  logic  frame_run;
  logic  window_move;
  logic  stale_move;

  assign frame_run   = (state_r == STATE_RUN) && (req_r.kind == SCAN_FRAME);
  assign window_move = cursor_event && window_held && (held_age_r <= age_t'(used_r));
  assign stale_move  = stale_valid_r && entry_usable && !window_held && !take_valid_r;
  assign head_load   = frame_run || window_move || stale_move;

  // The fill level after a move is taken for each candidate beside the
  // select, and its low bits are enough because it never exceeds the depth.
  // The four nets are kept, because synthesis otherwise merges them into one
  // subtraction after the select.
  (* keep *)fill_t used_at_scan;
  (* keep *)fill_t used_at_limit;
  (* keep *)fill_t used_at_held;
  (* keep *)fill_t used_at_entry;

  assign used_at_scan  = fill_t'(wr_next) - fill_t'(scan_ptr_r);
  assign used_at_limit = fill_t'(wr_next) - fill_t'(limit_r);
  assign used_at_held  = fill_t'(held_age_r) + fill_t'(write_en);
  assign used_at_entry = fill_t'(wr_next) - fill_t'(index_rd_ptr_r);

  always_comb begin
    head_nxt  = scan_ptr_r;
    head_used = used_at_scan;
    if (past_limit_r) begin
      head_nxt  = limit_r;
      head_used = used_at_limit;
    end
    if (!frame_run) begin
      head_nxt  = window_move ? held_start_ptr : index_rd_ptr_r;
      head_used = window_move ? used_at_held : used_at_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else if (head_load) begin
      head_r <= head_nxt;
    end
  end

  // Fill level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (head_load) begin
      used_r <= head_used;
    end else begin
      used_r <= used_step;
    end
  end

  // READY
  // Leave room for the lookup's slots plus one, because the record granted in
  // the cycle that sees ready still arrives. The hits on the port and in the
  // input stage are counted as written, since ready is registered. So is
  // every cluster entry the accumulator still holds, because an entry is
  // written without waiting for ready.
  logic [PTR_W+1:0] committed;

  assign committed = (PTR_W + 2)'(used) + (PTR_W + 2)'(in_valid_r) + (PTR_W + 2)'(i_hit_valid)
      + (PTR_W + 2)'(i_held);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ready <= 1'b0;
    end else begin
      o_ready <= committed <= (PTR_W + 2)'(DEPTH - tw_pkg::LOOKUP_SLOTS - 1);
    end
  end

  // BUFFER RAM
  // Every write comes from the write stage, so the write port runs on the
  // group's clock. The scans read while the group is closed, so the read
  // port keeps the free clock.
  tw_pkg::buf_hit_t read_data;

  tw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tw_pkg::buf_hit_t))
  ) u_ram (
      .i_clk      (i_clk),
      .i_clk_write(i_clk_write),
      .i_we       (write_en),
      .i_waddr    (wr_ptr_r[ADDR_W-1:0]),
      .i_wdata    (write_data),
      .i_re       (issue_read),
      .i_raddr    (scan_ptr_r[ADDR_W-1:0]),
      .o_rdata    (read_data)
  );

  // READ PIPELINE
  // The read stages and the output queue run on a clock of their own, open
  // while a read or marker is issued or in flight and while a word leaves.
  logic read_open;
  logic read_clk;
  tw_pkg::buf_hit_t rd1_hit_r;

  always_ff @(posedge read_clk) begin
    if (!i_rst_n) begin
      rd0_valid_r <= 1'b0;
      rd1_valid_r <= 1'b0;
    end else begin
      rd0_valid_r <= issue_read || issue_marker;
      rd1_valid_r <= rd0_valid_r;
    end
  end

  always_ff @(posedge read_clk) begin
    if (issue_read || issue_marker) begin
      rd0_r.marker <= issue_marker;
      rd0_r.req <= req_r;
    end
  end

  always_ff @(posedge read_clk) begin
    if (rd0_valid_r) begin
      rd1_r <= rd0_r;
    end
  end

  always_ff @(posedge read_clk) begin
    if (rd0_valid_r && !rd0_r.marker) begin
      rd1_hit_r <= read_data;
    end
  end

  // Window test and word
  logic                            in_window;
  logic                            push;
  logic              [CYCLE_W-1:0] offset;
  tw_pkg::grp_word_t               push_word;

  assign offset = rd1_hit_r.stamp[CYCLE_W-1:0] - rd1_r.req.start[CYCLE_W-1:0];
  assign in_window = at_or_after(
      rd1_hit_r.stamp, rd1_r.req.start
  ) && !at_or_after(
      rd1_hit_r.stamp, rd1_r.req.stop
  );
  assign push = rd1_valid_r && (rd1_r.marker || in_window);

  always_comb begin
    push_word = '0;
    push_word.marker = rd1_r.marker;
    push_word.seq = rd1_r.req.seq;
    if (!rd1_r.marker) begin
      push_word.channel = tw_pkg::CHAN_W'(rd1_hit_r.channel);
      push_word.walk = rd1_hit_r.walk;
      push_word.edge_type = rd1_hit_r.edge_type;
      push_word.flags = rd1_hit_r.flags;
      push_word.coarse = (rd1_r.req.kind == SCAN_WINDOW) ? offset : rd1_hit_r.stamp[CYCLE_W-1:0];
      push_word.fine = rd1_hit_r.fine;
      push_word.width = rd1_hit_r.width;
      if (rd1_hit_r.edge_type == tw_pkg::EDGE_CLUSTER) begin
        push_word.walk = '0;
        push_word.size_less = {rd1_hit_r.spare, rd1_hit_r.walk};
      end
    end
  end

  // OUTPUT QUEUE
  // The oldest word is mirrored in a register, so the merger decodes it from
  // a flop rather than behind the read select. The word behind it is
  // selected ahead, and the merger's pop only enables the load.
  tw_pkg::grp_word_t               queue_mem                                     [QUEUE_DEPTH];
  logic              [QUEUE_W-1:0] queue_wr_r;
  logic              [QUEUE_W-1:0] queue_rd_r;
  logic              [QUEUE_W-1:0] queue_behind;  // slot after the oldest
  logic                            queue_more;  // a word waits behind the oldest
  tw_pkg::grp_word_t               word_r;
  tw_pkg::grp_word_t               word_nxt;
  logic                            word_load;
  logic                            pop;

  assign o_word_valid = (queue_count_r != '0);
  assign o_word = word_r;
  assign pop = o_word_valid && i_word_ready;

  assign queue_behind = (queue_rd_r == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : queue_rd_r + 1'b1;
  assign queue_more = queue_count_r > (QUEUE_W + 1)'(1);
  assign word_nxt = queue_more ? queue_mem[queue_behind] : push_word;
  assign word_load = o_word_valid ? pop && (queue_more || push) : push;

  assign read_open = issue_read || issue_marker || rd0_valid_r || rd1_valid_r || pop;

  tw_clock_gate u_read_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (read_open),
      .o_clk      (read_clk)
  );

  always_ff @(posedge read_clk) begin
    if (push) begin
      queue_mem[queue_wr_r] <= push_word;
    end
  end

  always_ff @(posedge read_clk) begin
    if (word_load) begin
      word_r <= word_nxt;
    end
  end

  always_ff @(posedge read_clk) begin
    if (!i_rst_n) begin
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) begin
        queue_wr_r <= (queue_wr_r == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : queue_wr_r + 1'b1;
      end
      if (pop) begin
        queue_rd_r <= queue_behind;
      end
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
    end
  end

  // ASSERTIONS
  ptr_t scan_offset;
  ptr_t end_offset;

  logic limit_passed;
  logic take_known;
  logic held_known;
  logic entry_known;
  logic take_live_by_head;
  logic take_stop_live_by_head;
  logic held_live_by_head;
  logic entry_live_by_head;

  assign scan_offset = scan_ptr_r - head_r;
  assign limit_passed = !ptr_at_or_after(limit_r[FILL_W:0], scan_ptr_r[FILL_W:0]);
  assign take_known = !$isunknown({take_ptr_r, take_stop_entry_r});
  assign held_known = !$isunknown(held_start_ptr);
  assign entry_known = !$isunknown(index_rd_ptr_r);
  assign take_live_by_head = take_written_r && ((take_ptr_r - head_r) <= used);
  assign take_stop_live_by_head = take_stop_usable_r && ((take_stop_entry_r - head_r) <= used);
  assign held_live_by_head = (held_start_ptr - head_r) <= used;
  assign entry_live_by_head = (index_rd_ptr_r - head_r) <= used;
  assign end_offset = end_ptr_r - head_r;

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !full)
  else $error("hit arrived with the buffer full");

  a_index_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_load |-> index_copy_r[copy_rsel] + ptr_t'(copy_step_r) == wr_ptr_r);

  a_take_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_take_r == wr_ptr_r);

  a_held_stop_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_held && window_ended |-> held_stop_ptr_r == win_stop_ptr_r[win_rd_slot]);

  a_used_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used == wr_ptr_r - head_r);

  a_used_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= ptr_t'(DEPTH));

  // Each live test by age decides as the distance from the head would. A
  // bench that starts the count away from zero leaves slots that the index
  // counts as loaded but never loaded, so only known entries are compared.
  a_take_live_by_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_valid_r && take_known |-> take_start_live == take_live_by_head
      && take_stop_ptr == (take_stop_live_by_head ? take_stop_entry_r : wr_ptr_r));

  a_held_live_by_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_held && held_known |-> (held_age_r <= age_t'(used_r)) == held_live_by_head);

  a_entry_live_by_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_rd_valid_r && entry_known |-> entry_usable == entry_live_by_head);

  // The orders taken by sign decide as the distances from the head would.
  a_limit_order_by_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_run |-> past_limit_r == (limit_known_r && ((scan_ptr_r - head_r) > (limit_r - head_r))));

  a_past_limit_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_RUN) |-> past_limit_r == (limit_known_r && limit_passed));

  a_end_order_by_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_RUN) && (req_r.kind == SCAN_WINDOW) && window_ended && !end_latched_r
      |-> scan_at_stop == ((scan_ptr_r - head_r) >= (held_stop_ptr_r - head_r)));

  a_scan_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_RUN) |-> scan_offset <= used);

  a_scan_behind_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_RUN) && end_latched_r |-> scan_offset <= end_offset && end_offset <= used);

  a_limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      limit_known_r |-> (limit_r - head_r) <= used);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !pop |-> queue_count_r < (QUEUE_W + 1)'(QUEUE_DEPTH));

  a_word_mirrors_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |-> word_r == queue_mem[queue_rd_r]);

  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));

  a_marker_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_marker |=> req_r.seq == $past(
      req_r.seq
  ) + 1'b1);

  a_window_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_valid_r |-> (win_wr_r - win_rd_r) < (WINDOW_W + 1)'(WINDOW_DEPTH));

  a_window_scan_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_WAIT) && (req_r.kind == SCAN_WINDOW) |-> window_held);

  a_stop_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_valid_r && take_passed_r && end_pass_r |-> win_wr_slot != win_end_slot);

  a_window_end_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (win_end_r - win_rd_r) <= (win_wr_r - win_rd_r));

  a_held_start_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cursor_event && window_held |-> (held_start_ptr - head_r) <= used);

  // Each gate of the buffer opens in every cycle in which a register behind
  // it would change.
  a_window_gate_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_waiting || end_skip || window_done || (window_held && write_en) |-> window_open);

  a_read_gate_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push || word_load |-> read_open);

  a_held_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held <= 3'(tw_pkg::CLUSTER_SLOTS));

  a_ready_means_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> used <= ptr_t'(DEPTH - tw_pkg::LOOKUP_SLOTS - 1));

endmodule
