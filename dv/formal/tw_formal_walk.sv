// Proof wrapper of the time-walk unit with one tracked word.
module tw_formal_walk (
    input logic i_clk,
    input logic i_word_valid,
    input logic [tw_pkg::WORD_W-1:0] i_word,
    input logic i_word_walk,
    input logic i_word_bank,
    input logic i_word_ready,
    input tw_pkg::walk_ctrl_t [tw_pkg::WALK_BANKS-1:0] i_walk_ctrl,
    input logic [tw_pkg::WALK_BANKS-1:0] i_host_en,
    input logic [tw_pkg::WALK_BANKS-1:0] i_host_we,
    input logic [tw_pkg::WALK_BANKS-1:0][5:0] i_host_addr,
    input tw_pkg::walk_seg_t [tw_pkg::WALK_BANKS-1:0] i_host_wdata,
    input logic i_mark  // takes the word accepted in this cycle as the tracked one
);

  import tw_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int AHEAD_W = 3;

  // RESET
  logic start_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  assign rst_n = !start_r;

  // DESIGN
  logic word_ready;
  logic out_valid;
  logic [WORD_W-1:0] out_word;
  walk_seg_t [WALK_BANKS-1:0] host_rdata;
  logic clearing;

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
      .i_walk_ctrl (i_walk_ctrl),
      .i_host_en   (i_host_en),
      .i_host_we   (i_host_we),
      .i_host_addr (i_host_addr),
      .i_host_wdata(i_host_wdata),
      .o_host_rdata(host_rdata),
      .o_clearing  (clearing)
  );

  // INPUT RULES
  // The merger holds a word while the unit stalls, the register block keeps
  // the shift clamped, and the host stays away during the clearing pass.
  logic held_valid_r;
  logic [WORD_W+1:0] held_word_r;

  always_ff @(posedge i_clk) begin
    held_valid_r <= rst_n && i_word_valid && !word_ready;
    held_word_r  <= {i_word, i_word_walk, i_word_bank};
  end

  always_comb begin
    if (held_valid_r) assume (i_word_valid && {i_word, i_word_walk, i_word_bank} == held_word_r);
    for (int bank = 0; bank < WALK_BANKS; bank++) begin
      assume (i_walk_ctrl[bank].shift >= WALK_SHIFT_W'(WALK_SHIFT_MIN)
              && i_walk_ctrl[bank].shift <= WALK_SHIFT_W'(WALK_SHIFT_MAX));
      if (clearing) assume (!i_host_en[bank]);
    end
  end

  // TRACKED WORD
  // The fields that a correction never changes identify the word at the
  // output, and a word that is not corrected must leave unchanged.
  hit_word_t in_hit;
  hit_word_t out_hit;
  logic accept;
  logic leave;
  logic in_correct;
  logic [AHEAD_W-1:0] occupancy;
  logic pending_r;
  logic left_r;
  logic plain_r;
  logic [WORD_W-1:0] tracked_r;
  logic [AHEAD_W-1:0] ahead_r;  // words to leave before the tracked one
  logic [AHEAD_W-1:0] ready_cycles_r;  // ready cycles since the tracked word entered

  assign in_hit = i_word;
  assign out_hit = out_word;
  assign accept = i_word_valid && word_ready;
  assign leave = out_valid && i_word_ready;
  assign in_correct = (in_hit.tag == TAG_HIT) && (in_hit.edge_type == EDGE_TOT) && i_word_walk
      && !in_hit.flags.raw && !in_hit.flags.tot_ovf;
  assign occupancy = AHEAD_W'(u_walk.s1_valid_r) + AHEAD_W'(u_walk.s2_valid_r)
      + AHEAD_W'(u_walk.s3_valid_r) + AHEAD_W'(u_walk.s4_valid_r) + AHEAD_W'(u_walk.s5_valid_r)
      + AHEAD_W'(u_walk.s6_valid_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= 1'b0;
      left_r <= 1'b0;
    end else begin
      if (leave && pending_r && ahead_r == '0) begin
        pending_r <= 1'b0;
        left_r <= 1'b1;
      end
      if (accept && i_mark && !pending_r && !left_r) begin
        pending_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_mark && !pending_r && !left_r) begin
      tracked_r <= i_word;
      plain_r <= !in_correct;
      ahead_r <= occupancy - AHEAD_W'(leave);
      ready_cycles_r <= '0;
    end else if (pending_r) begin
      if (leave && ahead_r != '0) ahead_r <= ahead_r - 1'b1;
      if (i_word_ready && ready_cycles_r != '1) ready_cycles_r <= ready_cycles_r + 1'b1;
    end
  end

  // PROPERTIES
  hit_word_t tracked_hit;
  logic [6:1] stage_valid;
  logic [5:1][WORD_W-1:0] stage_word;
  logic [5:1] stage_correct;

  assign tracked_hit = tracked_r;
  assign stage_valid = {
    u_walk.s6_valid_r,
    u_walk.s5_valid_r,
    u_walk.s4_valid_r,
    u_walk.s3_valid_r,
    u_walk.s2_valid_r,
    u_walk.s1_valid_r
  };
  assign stage_word = {
    u_walk.s5_word_r, u_walk.s4_word_r, u_walk.s3_word_r, u_walk.s2_word_r, u_walk.s1_word_r
  };
  assign stage_correct = {
    u_walk.s5_correct_r,
    u_walk.s4_correct_r,
    u_walk.s3_correct_r,
    u_walk.s2_correct_r,
    u_walk.s1_correct_r
  };

  // Where the tracked word stands: one stage on for every ready cycle since
  // it entered, with ahead_r valid stages past it. Stages 1 to 5 still hold
  // the word as it came in.
  function automatic logic [AHEAD_W-1:0] older_words(input logic [6:1] valid, input int stage);
    logic [AHEAD_W-1:0] count = '0;
    for (int older = stage + 1; older <= 6; older++) count += AHEAD_W'(valid[older]);
    return count;
  endfunction

  always_comb begin
    if (rst_n && pending_r) begin
      for (int stage = 1; stage <= 6; stage++) begin
        if (int'(ready_cycles_r) + 1 == stage) begin
          assert (stage_valid[stage] && older_words(stage_valid, stage) == ahead_r);
          if (stage <= 5) begin
            assert (stage_word[stage] == tracked_r && stage_correct[stage] == !plain_r);
          end else if (plain_r) begin
            assert (out_word == tracked_r);
          end else begin
            assert (out_hit.tag == tracked_hit.tag && out_hit.channel == tracked_hit.channel
                    && out_hit.edge_type == tracked_hit.edge_type
                    && out_hit.flags == tracked_hit.flags && out_hit.width == tracked_hit.width
                    && out_hit.walk);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // The pipeline holds at most its depth of words.
      assert (occupancy <= AHEAD_W'(WALK_LATENCY));
      if (pending_r) begin
        // Every word ahead of the tracked one is still inside.
        assert (ahead_r < occupancy);
        // It leaves within the unit's depth of ready cycles.
        assert (ready_cycles_r < AHEAD_W'(WALK_LATENCY));
        if (leave && ahead_r == '0) begin
          if (plain_r) begin
            assert (out_word == tracked_r);
          end else begin
            assert (out_hit.tag == tracked_hit.tag && out_hit.channel == tracked_hit.channel
                    && out_hit.edge_type == tracked_hit.edge_type
                    && out_hit.flags == tracked_hit.flags && out_hit.width == tracked_hit.width
                    && out_hit.walk);
          end
        end
      end
      // A word that leaves is never taken for the tracked one again.
      if (left_r) assert (!pending_r);
    end
  end

endmodule
