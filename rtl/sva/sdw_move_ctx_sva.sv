// =============================================================================
// sdw_move_ctx_sva.sv : slide context order and queue bounds
// =============================================================================

module sdw_move_ctx_sva
  import sdw_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             busy_q,
    input logic             better_q,
    input logic             cleared_q,
    input logic             move_ctx_start,
    input logic             ctx_move_leaf_valid,
    input logic             ctx_move_read_valid,
    input logic             ctx_move_ovf_valid,
    input logic             ctx_move_write_valid,
    input logic             ctx_move_clear_valid,
    input logic             ctx_move_done_valid,
    input logic             move_ctx_leaf_grant,
    input logic             move_ctx_leaf_return,
    input logic             move_ctx_read_grant,
    input logic             move_ctx_read_return,
    input count_t           move_ctx_read_count,
    input logic             move_ctx_ovf_return,
    input logic             move_ctx_write_grant,
    input logic             move_ctx_clear_grant,
    input logic             move_ctx_done_grant,
    input logic             restore_write,
    input summary_t         word_mask_q,
    input logic       [1:0] leaf_open_q,
    input logic       [2:0] queue_count_q,
    input logic             read_open_q,
    input logic       [2:0] slot_count_q,
    input logic       [2:0] ops_open_q
);

  localparam logic [2:0] Depth = 3'd4;

  // ---------------------------------------------------------------------------
  // Requests only while the context holds a side
  // ---------------------------------------------------------------------------
  request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_move_leaf_valid || ctx_move_read_valid || ctx_move_ovf_valid || ctx_move_write_valid ||
     ctx_move_clear_valid || ctx_move_done_valid) |-> busy_q);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) move_ctx_start |-> !busy_q);

  // ---------------------------------------------------------------------------
  // Order against the trigger's own writes
  // ---------------------------------------------------------------------------
  // The trigger's last store write lands by S+7, so the clear of the moving
  // words comes in S+8 at the earliest
  logic [1:0] started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= {started_q[0], move_ctx_start};
    end
  end

  clear_after_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) (started_q != '0) |-> !move_ctx_clear_grant);

  // Every store write lands in words whose summary bit was cleared first
  write_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) move_ctx_write_grant |-> cleared_q);

  // The trigger's level shares its slot with a leaving level, so it waits
  // for the last level read of the spill
  trigger_write_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (move_ctx_write_grant && !restore_write) |->
      (word_mask_q == '0) && (leaf_open_q == '0) && (queue_count_q == '0));

  // A leaving level read through its leaf bit is never empty
  spilled_level_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (move_ctx_read_return && better_q) |-> (move_ctx_read_count != '0));

  // ---------------------------------------------------------------------------
  // Returns and bounds
  // ---------------------------------------------------------------------------
  leaf_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ctx_leaf_return |-> (leaf_open_q != '0));

  read_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) move_ctx_read_return |-> read_open_q);

  read_returns_next :
  assert property (@(posedge clk) disable iff (!rst_n) move_ctx_read_grant |=> move_ctx_read_return);

  ovf_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) move_ctx_ovf_return |-> (ops_open_q != '0));

  leaf_grant_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ctx_leaf_grant |-> ctx_move_leaf_valid && (queue_count_q <= 3'd2));

  queues_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_count_q <= Depth) && (slot_count_q <= Depth) && (ops_open_q <= Depth));

  // The anchor switches only once every level of the slide has moved
  switch_after_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ctx_done_grant |->
      cleared_q && (word_mask_q == '0) && (leaf_open_q == '0) && (queue_count_q == '0) &&
      !read_open_q && (slot_count_q == '0) && (ops_open_q == '0));

endmodule

bind sdw_sched_move_ctx sdw_move_ctx_sva u_sdw_move_ctx_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .busy_q              (busy_q),
    .better_q            (better_q),
    .cleared_q           (cleared_q),
    .move_ctx_start      (move_ctx_start),
    .ctx_move_leaf_valid (ctx_move_leaf_valid),
    .ctx_move_read_valid (ctx_move_read_valid),
    .ctx_move_ovf_valid  (ctx_move_ovf_valid),
    .ctx_move_write_valid(ctx_move_write_valid),
    .ctx_move_clear_valid(ctx_move_clear_valid),
    .ctx_move_done_valid (ctx_move_done_valid),
    .move_ctx_leaf_grant (move_ctx_leaf_grant),
    .move_ctx_leaf_return(move_ctx_leaf_return),
    .move_ctx_read_grant (move_ctx_read_grant),
    .move_ctx_read_return(move_ctx_read_return),
    .move_ctx_read_count (move_ctx_read_count),
    .move_ctx_ovf_return (move_ctx_ovf_return),
    .move_ctx_write_grant(move_ctx_write_grant),
    .move_ctx_clear_grant(move_ctx_clear_grant),
    .move_ctx_done_grant (move_ctx_done_grant),
    .restore_write       (restore_write),
    .word_mask_q         (word_mask_q),
    .leaf_open_q         (leaf_open_q),
    .queue_count_q       (queue_count_q),
    .read_open_q         (read_open_q),
    .slot_count_q        (slot_count_q),
    .ops_open_q          (ops_open_q)
);
