// =============================================================================
// sdw_sched_slide_sva.sv : slide trigger plans and slide count
// =============================================================================

module sdw_sched_slide_sva
  import sdw_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               slow_s6,
    input logic                               merge_s6,
    input logic                               again_s6,
    input book_side_t                         side_s6,
    input logic                               again_valid_q,
    input book_side_t                         again_side_q,
    input key_t       [NumBookSides-1:0]      plan_key_q,
    input logic       [NumBookSides-1:0]      plan_void_q,
    input logic       [NumBookSides-1:0]      unmoved,
    input logic       [NumBookSides-1:0][1:0] owed_q,
    input logic                               move_switch_valid,
    input book_side_t                         move_switch_side,
    input key_t                               move_switch_key
);

  // ---------------------------------------------------------------------------
  // Held-back slot
  // ---------------------------------------------------------------------------
  // The slot holds one side, so a second side must never need it
  again_one_side :
  assert property (@(posedge clk) disable iff (!rst_n)
                   again_s6 && again_valid_q |-> again_side_q == side_s6);

  again_is_slow :
  assert property (@(posedge clk) disable iff (!rst_n) (merge_s6 || again_s6) |-> slow_s6);

  // ---------------------------------------------------------------------------
  // Engine follows the plan
  // ---------------------------------------------------------------------------
  // A held-back slide does not touch the plan the engine has taken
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
                     (unmoved[s] || (merge_s6 && (side_s6 == book_side_t'(s))));
    end
  end

  owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) owed_wrap == '0);

endmodule

bind sdw_sched_slide sdw_sched_slide_sva u_sdw_sched_slide_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .slow_s6          (slow_s6),
    .merge_s6         (merge_s6),
    .again_s6         (again_s6),
    .side_s6          (side_s6),
    .again_valid_q    (again_valid_q),
    .again_side_q     (again_side_q),
    .plan_key_q       (plan_key_q),
    .plan_void_q      (plan_void_q),
    .unmoved          (unmoved),
    .owed_q           (owed_q),
    .move_switch_valid(move_slide_switch_valid),
    .move_switch_side (move_slide_switch_side),
    .move_switch_key  (move_slide_switch_key)
);
