// =============================================================================
// sdw_sched_defer_sva.sv : deferred changes dropped outside the window
// =============================================================================

module sdw_sched_defer_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Entries  = 16,
    parameter int unsigned ParkIdxW = 4,

    localparam int unsigned IndexW = $clog2(Entries)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic   [Entries-1:0][ParkIdxW+BookSideW+$bits(level_change_t)+1:0] entry_q,
    input logic   [Entries-1:0] live_q,
    input logic   [Entries-1:0] occupied,
    input logic   [ IndexW-1:0] head_q,
    input logic                 head_none,
    input logic                 result_live
);

  // Same layout as the queue entry
  typedef struct packed {
    logic                patch;
    logic                change;
    logic [ParkIdxW-1:0] park_index;
    book_side_t          side;
    level_change_t       delta;
  } entry_t;

  typedef logic signed [IndexW+1:0] count_sum_t;

  entry_t [Entries-1:0] entry;

  assign entry = entry_q;

  // ---------------------------------------------------------------------------
  // Count change of the head's key
  // ---------------------------------------------------------------------------
  count_sum_t key_count;

  always_comb begin
    key_count = '0;
    for (int e = 0; e < Entries; e++) begin
      if (occupied[e] && live_q[e] && (entry[e].side == entry[head_q].side) &&
          (entry[e].delta.key == entry[head_q].delta.key)) begin
        if (entry[e].delta.dcount == 2'b01) key_count = key_count + count_sum_t'(1);
        if (entry[e].delta.dcount == 2'b11) key_count = key_count - count_sum_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head dropped as better than the window
  // ---------------------------------------------------------------------------
  // A key better than the window must end empty after every change of it
  // still queued. A net created level would be held by no store, and a
  // change whose record waits would leave with no value.
  dropped_head_leaves_no_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_none && result_live) |-> (key_count <= count_sum_t'(0)));

  dropped_head_has_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_none && result_live) |-> !entry[head_q].patch);

endmodule

bind sdw_sched_defer sdw_sched_defer_sva #(
    .Entries (Entries),
    .ParkIdxW(ParkIdxW)
) u_sdw_sched_defer_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .entry_q    (entry_q),
    .live_q     (live_q),
    .occupied   (occupied),
    .head_q     (head_q),
    .head_none  (head_none),
    .result_live(result_live)
);
