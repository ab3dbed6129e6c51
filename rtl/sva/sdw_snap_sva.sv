// =============================================================================
// sdw_snap_sva.sv : snapshot walk requests and ordering checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_snap_sva
  import sdw_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             snap_regs_busy,
    input logic             snap_regs_done,
    input book_t            book_q,
    input logic             side_q,
    input logic             walk_busy,
    input logic             ended_q,
    input logic             snap_sched_find_valid,
    input book_side_t       snap_sched_find_side,
    input logic             sched_snap_find_valid_f3,
    input logic       [2:0] sched_snap_find_num_f3,
    input logic             sched_snap_find_exhausted_f3,
    input logic             snap_sched_read_valid,
    input book_side_t       snap_sched_read_side,
    input logic             snap_sched_ovf_valid,
    input book_side_t       snap_sched_ovf_side,
    input logic             start_walk,
    input logic             read_issue,
    input logic             ovf_step,
    input logic             end_push,
    input key_t             snap_sched_read_key,
    input key_t             ovf_level_key,
    input logic             cursor_valid_q,
    input key_t             cursor_key_q,
    input logic             end_taken
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Store access
  // ---------------------------------------------------------------------------
  // No request goes out while a slide or held write of the walked side is
  // pending, or after a clear ended the walk
  logic request;

  assign request = snap_sched_find_valid || snap_sched_read_valid || snap_sched_ovf_valid;

  a_request_settled :
  assert property (request |-> snap_regs_busy && !walk_busy && !ended_q);

  a_find_side :
  assert property (snap_sched_find_valid |-> snap_sched_find_side == book_side(book_q, side_q));

  a_read_side :
  assert property (snap_sched_read_valid |-> snap_sched_read_side == book_side(book_q, side_q));

  a_ovf_side :
  assert property (snap_sched_ovf_valid |-> snap_sched_ovf_side == book_side(book_q, side_q));

  // A find that returns no key has reached the end of the window
  a_find_empty_exhausted :
  assert property (sched_snap_find_valid_f3 && sched_snap_find_num_f3 == '0 |->
                   sched_snap_find_exhausted_f3);

  // Keys of one side strictly increase over the whole walk
  a_read_key_order :
  assert property (read_issue && cursor_valid_q |-> $signed(
      snap_sched_read_key
  ) > $signed(
      cursor_key_q
  ));

  a_ovf_key_order :
  assert property (ovf_step && cursor_valid_q |-> $signed(ovf_level_key) > $signed(cursor_key_q));

  // ---------------------------------------------------------------------------
  // Record pushes
  // ---------------------------------------------------------------------------
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (start_walk || end_push) begin
      open_q <= start_walk;
    end
  end

  a_alloc_one :
  assert property ($onehot0({start_walk, read_issue, ovf_step, end_push}));

  a_one_walk :
  assert property (start_walk |-> !open_q && !snap_regs_busy);

  a_level_open :
  assert property (read_issue || ovf_step |-> open_q && !ended_q);

  a_end_open :
  assert property (end_push |-> open_q);

  a_done_after_end :
  assert property (snap_regs_done |=> !snap_regs_busy);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_snap sdw_snap_sva u_sdw_snap_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .snap_regs_busy              (snap_regs_busy),
    .snap_regs_done              (snap_regs_done),
    .book_q                      (book_q),
    .side_q                      (side_q),
    .walk_busy                   (walk_busy),
    .ended_q                     (ended_q),
    .snap_sched_find_valid       (snap_sched_find_valid),
    .snap_sched_find_side        (snap_sched_find_side),
    .sched_snap_find_valid_f3    (sched_snap_find_valid_f3),
    .sched_snap_find_num_f3      (sched_snap_find_num_f3),
    .sched_snap_find_exhausted_f3(sched_snap_find_exhausted_f3),
    .snap_sched_read_valid       (snap_sched_read_valid),
    .snap_sched_read_side        (snap_sched_read_side),
    .snap_sched_ovf_valid        (snap_sched_ovf_valid),
    .snap_sched_ovf_side         (snap_sched_ovf_side),
    .start_walk                  (start_walk),
    .read_issue                  (read_issue),
    .ovf_step                    (ovf_step),
    .end_push                    (end_push),
    .snap_sched_read_key         (snap_sched_read_key),
    .ovf_level_key               (ovf_level.key),
    .cursor_valid_q              (cursor_valid_q),
    .cursor_key_q                (cursor_key_q),
    .end_taken                   (end_taken)
);
