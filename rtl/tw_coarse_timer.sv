// Common coarse count of frames and cycles within a frame.
module tw_coarse_timer (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_mode,
    output logic [tw_pkg::COUNT_W-1:0] o_count,
    output logic                       o_frame_last
);

  import tw_pkg::*;

  localparam int HALF_W = FRAME_W / 2;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(FRAME_CYCLES - 1);
  localparam logic [CYCLE_W-1:0] BEFORE_LAST_CYCLE = CYCLE_W'(FRAME_CYCLES - 2);

  logic [CYCLE_W-1:0] cycle_r;
  logic               frame_last_r;
  logic [ HALF_W-1:0] frame_low_r;
  logic [ HALF_W-1:0] frame_high_r;
  logic               low_full_r;  // low half of the frame number is all ones

  // CYCLE WITHIN FRAME
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r      <= '0;
      frame_last_r <= 1'b0;
    end else begin
      cycle_r      <= cycle_r + 1'b1;
      frame_last_r <= (cycle_r == BEFORE_LAST_CYCLE);
    end
  end

  // FRAME NUMBER
  // The frame number is split in two halves so that no carry crosses 40 bits
  // in one cycle. The carry into the high half is registered a whole frame
  // ahead of its use.

  // Both halves sit behind a gate that opens at a frame end, because
  // synthesis can fold that enable into the increment and leave the number
  // on the free clock.
  logic frame_clk;

  tw_clock_gate u_frame_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_enable   (frame_last_r),
      .o_clk      (frame_clk)
  );

  always_ff @(posedge frame_clk) begin
    if (!i_rst_n) begin
      frame_low_r  <= '0;
      frame_high_r <= '0;
    end else if (frame_last_r) begin
      frame_low_r <= frame_low_r + 1'b1;
      if (low_full_r) begin
        frame_high_r <= frame_high_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_full_r <= 1'b0;
    end else begin
      low_full_r <= &frame_low_r;
    end
  end

  assign o_count      = {frame_high_r, frame_low_r, cycle_r};
  assign o_frame_last = frame_last_r;

  // ASSERTIONS
  property p_frame_last_matches_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_frame_last == (cycle_r == LAST_CYCLE);
  endproperty
  a_frame_last_matches_cycle :
  assert property (p_frame_last_matches_cycle);

  property p_count_steps_by_one;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_count == $past(
        o_count
    ) + 1'b1;
  endproperty
  a_count_steps_by_one :
  assert property (p_count_steps_by_one);

endmodule
