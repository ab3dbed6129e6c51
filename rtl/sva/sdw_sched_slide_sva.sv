// =============================================================================
// sdw_sched_slide_sva.sv : slide trigger plans and slide count
// =============================================================================

module sdw_sched_slide_sva
  import sdw_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input ladder_result_t                         result_s4,
    input logic                                   cand_valid_s5,
    input book_side_t                             cand_side_s5,
    input side_top_t                              cand_top_s5,
    input logic                                   trigger_s6,
    input logic                                   slow_s6,
    input logic                                   merge_s6,
    input logic                                   replaced_uncounted,
    input logic                                   again_s6,
    input book_side_t                             side_s6,
    input key_t                                   target_s6,
    input logic           [NumBookSides-1:0]      again_valid_q,
    input key_t           [NumBookSides-1:0]      again_key_q,
    input logic           [NumBookSides-1:0]      again_void_q,
    input key_t           [NumBookSides-1:0]      plan_key_q,
    input logic           [NumBookSides-1:0]      plan_void_q,
    input logic           [NumBookSides-1:0]      unmoved,
    input logic           [NumBookSides-1:0][1:0] owed_q,
    input logic           [NumBookSides-1:0]      anchor_valid,
    input key_t           [NumBookSides-1:0]      anchor_key,
    input logic           [NumBookSides-1:0]      move_pending,
    input logic                                   switch_valid,
    input book_side_t                             switch_side,
    input key_t                                   switch_key,
    input logic                                   move_switch_valid,
    input book_side_t                             move_switch_side,
    input key_t                                   move_switch_key
);

  // ---------------------------------------------------------------------------
  // No decided slide is lost
  // ---------------------------------------------------------------------------
  // The checker keeps the top of every side from the passes that reach S+5
  // and checks it against the anchor the side will hold once every slide
  // decided so far has been made. A slide lost after its decision leaves
  // that anchor with a guard band that does not hold the top.
  localparam key_t GuardLowKey = key_t'(GuardLow);
  localparam key_t GuardHighKey = key_t'(GuardHigh);

  side_top_t [NumBookSides-1:0] top_q;
  logic      [NumBookSides-1:0] top_valid_q;
  key_t      [NumBookSides-1:0] reference;
  key_t      [NumBookSides-1:0] distance;
  logic      [NumBookSides-1:0] top_held;
  logic      [NumBookSides-1:0] cleared;

  // A clear empties its book, so neither side has a top until its next pass.
  // This matters for a side whose slide the clear cancelled. It still shows
  // its old anchor here until the engine lets it go, and the switch of that
  // slide is dropped, so the top from before the clear says nothing about it.
  always_comb begin
    cleared = '0;
    if (result_s4.valid && (result_s4.kind == LadClear)) begin
      cleared[book_side(result_s4.book, SideBid)] = 1'b1;
      cleared[book_side(result_s4.book, SideAsk)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (!anchor_valid[s] || cleared[s]) begin
          top_valid_q[s] <= 1'b0;
        end else if (cand_valid_s5 && (cand_side_s5 == book_side_t'(s))) begin
          top_valid_q[s] <= cand_top_s5.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_s5) top_q[cand_side_s5] <= cand_top_s5;
  end

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      reference[s] = anchor_key[s];
      if (move_pending[s] && !plan_void_q[s]) reference[s] = plan_key_q[s];
      if (switch_valid && (switch_side == book_side_t'(s))) reference[s] = switch_key;
      if (again_valid_q[s] && !again_void_q[s]) reference[s] = again_key_q[s];
      if (trigger_s6 && (side_s6 == book_side_t'(s))) reference[s] = target_s6;
      distance[s] = top_q[s].level.key - reference[s];
      top_held[s] = !top_valid_q[s] || !anchor_valid[s] ||
          (!($signed(distance[s]) < $signed(GuardLowKey)) &&
           !($signed(GuardHighKey) < $signed(distance[s])));
    end
  end

  slide_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) &top_held);

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  again_is_slow :
  assert property (@(posedge clk) disable iff (!rst_n) (merge_s6 || again_s6) |-> slow_s6);

  // ---------------------------------------------------------------------------
  // Engine follows the plan
  // ---------------------------------------------------------------------------
  // A later slide does not touch the plan the engine has taken
  switch_to_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
                   move_switch_valid |->
                   !plan_void_q[move_switch_side] &&
                   (move_switch_key == plan_key_q[move_switch_side]));

  // ---------------------------------------------------------------------------
  // Slide count
  // ---------------------------------------------------------------------------
  logic [NumBookSides-1:0] owed_wrap;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      owed_wrap[s] = (owed_q[s] == 2'b11) &&
                     (unmoved[s] ||
                      (merge_s6 && !replaced_uncounted && (side_s6 == book_side_t'(s))));
    end
  end

  owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) owed_wrap == '0);

endmodule

bind sdw_sched_slide sdw_sched_slide_sva u_sdw_sched_slide_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .result_s4         (ladder_slide_result_s4),
    .cand_valid_s5     (cand_valid_s5),
    .cand_side_s5      (cand_side_s5),
    .cand_top_s5       (cand_top_s5),
    .trigger_s6        (trigger_s6),
    .slow_s6           (slow_s6),
    .merge_s6          (merge_s6),
    .replaced_uncounted(replaced_uncounted),
    .again_s6          (again_s6),
    .side_s6           (side_s6),
    .target_s6         (target_s6),
    .again_valid_q     (again_valid_q),
    .again_key_q       (again_key_q),
    .again_void_q      (again_void_q),
    .plan_key_q        (plan_key_q),
    .plan_void_q       (plan_void_q),
    .unmoved           (unmoved),
    .owed_q            (owed_q),
    .anchor_valid      (sched_slide_anchor_valid),
    .anchor_key        (sched_slide_anchor_key),
    .move_pending      (move_slide_pending),
    .switch_valid      (slide_sched_switch_valid),
    .switch_side       (slide_sched_switch_side),
    .switch_key        (slide_sched_switch_key),
    .move_switch_valid (move_slide_switch_valid),
    .move_switch_side  (move_slide_switch_side),
    .move_switch_key   (move_slide_switch_key)
);
