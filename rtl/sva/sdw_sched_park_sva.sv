// =============================================================================
// sdw_sched_park_sva.sv : parked records and lost levels
// =============================================================================

module sdw_sched_park_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Depth = 16,

    localparam int unsigned PtrW = $clog2(Depth)
) (
    input logic                          clk,
    input logic                          rst_n,
    input event_done_t [   Depth-1:0]    entry_q,
    input logic        [    PtrW-1:0]    head_q,
    input logic        [      PtrW:0]    fill_q,
    input logic        [   Depth-1:0][1:0] wait_q,
    input logic                          push,
    input book_t                         in_book,
    input logic        [         1:0]    sched_park_wait,
    input logic                          sched_park_release_valid,
    input book_t                         sched_park_release_book,
    input logic                          sched_park_patch_valid,
    input logic        [    PtrW-1:0]    sched_park_patch_index,
    input logic                          sched_park_patch_wrap,
    input logic                          sched_park_patch_full,
    input logic        [NumBooks-1:0]    sched_park_lost_books,
    input logic        [NumBooks-1:0]    lost_q,
    input logic                          patch,
    input logic                          forget,
    input book_t                         forget_book,
    input logic                          park_egress_valid,
    input event_done_t                   park_egress_done
);

  // ---------------------------------------------------------------------------
  // Records released by a clear
  // ---------------------------------------------------------------------------
  // A clear must find no earlier record of its book still waiting for a
  // deferred change, or that record leaves without the level it reports.
  logic [Depth-1:0] occupied;
  logic [Depth-1:0] released_unfinished;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      occupied[e] = {1'b0, PtrW'(e) - head_q} < fill_q;
      released_unfinished[e] = occupied[e] && sched_park_release_valid &&
                               (entry_q[e].ev.book == sched_park_release_book) &&
                               (wait_q[e] != '0);
    end
  end

  record_released_with_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
    (released_unfinished == '0) &&
    !(push && sched_park_release_valid && (in_book == sched_park_release_book) &&
      (sched_park_wait != '0)));

  // ---------------------------------------------------------------------------
  // Errors of deferred changes
  // ---------------------------------------------------------------------------
  // An error found when a deferred change is applied makes its book stale
  // from that event on, so no later event of the book in the same epoch may
  // have been applied.
  logic [Depth-1:0] applied_behind_error;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      applied_behind_error[e] =
          occupied[e] && sched_park_patch_valid &&
          (sched_park_patch_wrap || sched_park_patch_full) &&
          ((PtrW'(e) - head_q) > (sched_park_patch_index - head_q)) &&
          (entry_q[e].ev.book == entry_q[sched_park_patch_index].ev.book) &&
          (entry_q[e].ev.epoch == entry_q[sched_park_patch_index].ev.epoch) &&
          (entry_q[e].ev.event_type != EvClear) && !entry_q[e].ev.drop;
    end
  end

  no_event_applied_behind_deferred_error :
  assert property (@(posedge clk) disable iff (!rst_n) applied_behind_error == '0);

  // ---------------------------------------------------------------------------
  // Lost levels
  // ---------------------------------------------------------------------------
  // Every book that loses a level in a cycle is marked, whatever else is
  // lost in that cycle, and the mark stays until a record of the book
  // carries it or a clear of the book forgets it.
  for (genvar b = 0; b < NumBooks; b++) begin : g_book
    lost_level_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_park_lost_books[b] |=> lost_q[b]);

    lost_mark_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lost_q[b] && !(patch && (entry_q[head_q].ev.book == book_t'(b))) &&
       !(forget && (forget_book == book_t'(b)))) |=> lost_q[b]);
  end

  // A clear's record shows the book valid and carries no error
  clear_record_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (park_egress_valid && (park_egress_done.ev.event_type == EvClear)) |->
    (!park_egress_done.ev.stale && (park_egress_done.ev.error == ErrNone)));

endmodule

bind sdw_sched_park sdw_sched_park_sva #(
    .Depth(Depth)
) u_sdw_sched_park_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .entry_q                 (entry_q),
    .head_q                  (head_q),
    .fill_q                  (fill_q),
    .wait_q                  (wait_q),
    .push                    (push),
    .in_book                 (in_book),
    .sched_park_wait         (sched_park_wait),
    .sched_park_release_valid(sched_park_release_valid),
    .sched_park_release_book (sched_park_release_book),
    .sched_park_patch_valid  (sched_park_patch_valid),
    .sched_park_patch_index  (sched_park_patch_index),
    .sched_park_patch_wrap   (sched_park_patch_wrap),
    .sched_park_patch_full   (sched_park_patch_full),
    .sched_park_lost_books   (sched_park_lost_books),
    .lost_q                  (lost_q),
    .patch                   (patch),
    .forget                  (forget),
    .forget_book             (forget_book),
    .park_egress_valid       (park_egress_valid),
    .park_egress_done        (park_egress_done)
);
