// =============================================================================
// sdw_snap_queue_sva.sv : walk record queue and events in flight checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_snap_queue_sva
  import sdw_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             walk_queue_start,
    input logic         [         2:0]      count_q,
    input logic                             slots_empty,
    input logic                             head_ready,
    input logic                             head_dropped,
    input record_kind_e                     head_kind,
    input logic                             book_record,
    input logic                             clear_seen,
    input logic                             egress_queue_start_valid,
    input book_t                            egress_queue_start_book,
    input logic                             egress_queue_record_valid,
    input book_t                            egress_queue_record_book,
    input logic         [NumBooks-1:0][4:0] flight_q,
    input logic                             queue_egress_valid,
    input logic                             egress_queue_take
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  a_start_empty :
  assert property (walk_queue_start |-> count_q == '0);

  a_queue_bound :
  assert property (count_q <= 3'd4);

  a_slots_queued :
  assert property (!slots_empty |-> count_q != '0);

  // A walk record never leaves in the cycle an event record of its book is
  // queued, so a snoop hit and a take never meet on the head
  a_take_alone :
  assert property (egress_queue_take |-> !book_record && !clear_seen);

  a_take_valid :
  assert property (egress_queue_take |-> queue_egress_valid);

  a_no_dropped_out :
  assert property (queue_egress_valid |-> head_ready &&
                   !(head_kind == RecSnapLevel && head_dropped));

  // ---------------------------------------------------------------------------
  // Events in flight
  // ---------------------------------------------------------------------------
  // Every record follows the start of its event
  a_flight_record :
  assert property (egress_queue_record_valid |->
                   flight_q[egress_queue_record_book] != '0 ||
                   (egress_queue_start_valid &&
                    egress_queue_start_book == egress_queue_record_book));

  a_flight_start :
  assert property (egress_queue_start_valid |-> flight_q[egress_queue_start_book] != '1);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_snap_queue sdw_snap_queue_sva u_sdw_snap_queue_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .walk_queue_start         (walk_queue_start),
    .count_q                  (count_q),
    .slots_empty              (slots_empty),
    .head_ready               (head_ready),
    .head_dropped             (head_ctrl.dropped),
    .head_kind                (head_ctrl.kind),
    .book_record              (book_record),
    .clear_seen               (clear_seen),
    .egress_queue_start_valid (egress_queue_start_valid),
    .egress_queue_start_book  (egress_queue_start_book),
    .egress_queue_record_valid(egress_queue_record_valid),
    .egress_queue_record_book (egress_queue_record_book),
    .flight_q                 (flight_q),
    .queue_egress_valid       (queue_egress_valid),
    .egress_queue_take        (egress_queue_take)
);
