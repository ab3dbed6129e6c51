// =============================================================================
// sdw_move_ctx_sva.sv : slide context ports and queues
// =============================================================================

module sdw_move_ctx_sva
  import sdw_pkg::*;
(
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic              clk,
    input logic              rst_n,
    input logic              ctx_move_moving,
    input logic              move_ctx_book_storing,
    input logic              ctx_move_read_valid,
    input logic              ctx_move_ovf_valid,
    input logic              ctx_move_write_valid,
    input logic              ctx_move_clear_valid,
    input logic              ctx_move_switch_valid,
    input logic              move_ctx_switch_ready,
    input logic              spill_result,
    input ovf_result_t       move_ctx_ovf_result,
    input logic              move_ctx_read_valid_r1,
    input logic              move_ctx_ovf_result_valid,
    input logic        [2:0] read_index_q,
    input logic        [2:0] return_index_q,
    input logic        [2:0] insert_index_q,
    input logic        [2:0] batch_num_q,
    input logic        [2:0] inserts_open_q,
    input logic        [2:0] takes_open_q,
    input logic        [2:0] restore_count_q,
    input logic        [3:0] state_q
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [2:0] Batch = 3'd4;
  localparam logic [3:0] StateInsertWait = 4'd6;
  localparam logic [3:0] StateEvictWait = 4'd8;

  // ---------------------------------------------------------------------------
  // The sliding book is still
  // ---------------------------------------------------------------------------
  // Every store and overflow access of a slide comes after the last write of
  // its book's events and before the book's next event starts
  book_still_while_moving :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_move_moving |-> !move_ctx_book_storing);

  access_only_while_moving :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_move_read_valid || ctx_move_ovf_valid || ctx_move_write_valid || ctx_move_clear_valid)
      |-> ctx_move_moving);

  // ---------------------------------------------------------------------------
  // Batch and queue bounds
  // ---------------------------------------------------------------------------
  batch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (batch_num_q <= Batch) && (insert_index_q <= return_index_q) &&
    (return_index_q <= read_index_q) && (read_index_q <= batch_num_q));

  read_returns_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ctx_read_valid_r1 |-> return_index_q < read_index_q);

  // A result comes only for an op the context has open
  result_has_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ctx_ovf_result_valid |->
      (inserts_open_q != '0) || (takes_open_q != '0) ||
      (state_q == StateInsertWait) || (state_q == StateEvictWait));

  queues_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inserts_open_q <= Batch) && ((takes_open_q + restore_count_q) <= Batch));

  // Overlapped inserts run only while the store has room, so none finds it full
  spill_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) spill_result |-> !move_ctx_ovf_result.full);

  // The anchor switches only once every level of the slide has moved
  switch_after_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_move_switch_valid && move_ctx_switch_ready) |->
      (inserts_open_q == '0) && (takes_open_q == '0) && (restore_count_q == '0));

endmodule

bind sdw_sched_move_ctx sdw_move_ctx_sva u_sdw_move_ctx_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctx_move_moving          (ctx_move_moving),
    .move_ctx_book_storing    (move_ctx_book_storing),
    .ctx_move_read_valid      (ctx_move_read_valid),
    .ctx_move_ovf_valid       (ctx_move_ovf_valid),
    .ctx_move_write_valid     (ctx_move_write_valid),
    .ctx_move_clear_valid     (ctx_move_clear_valid),
    .ctx_move_switch_valid    (ctx_move_switch_valid),
    .move_ctx_switch_ready    (move_ctx_switch_ready),
    .spill_result             (spill_result),
    .move_ctx_ovf_result      (move_ctx_ovf_result),
    .move_ctx_read_valid_r1   (move_ctx_read_valid_r1),
    .move_ctx_ovf_result_valid(move_ctx_ovf_result_valid),
    .read_index_q             (read_index_q),
    .return_index_q           (return_index_q),
    .insert_index_q           (insert_index_q),
    .batch_num_q              (batch_num_q),
    .inserts_open_q           (inserts_open_q),
    .takes_open_q             (takes_open_q),
    .restore_count_q          (restore_count_q),
    .state_q                  (state_q)
);
