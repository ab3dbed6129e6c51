// =============================================================================
// sdw_sched_held_sva.sv : held write placement and allocation
// =============================================================================

module sdw_sched_held_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] new_needed,
    input logic [        1:0] new_found,
    input logic [Entries-1:0] entry_valid_q,
    input logic [        1:0][Entries-1:0] direct_hit,
    input logic [Entries-1:0] drainable_q,
    input logic [Entries-1:0] spillable_q,
    input logic               held_sched_drain_valid,
    input logic               held_sched_spill_valid,
    input logic               sched_held_drain_take,
    input logic               sched_held_spill_take
);

  // ---------------------------------------------------------------------------
  // No held write lost
  // ---------------------------------------------------------------------------
  // The ingress credit keeps enough entries free for every event already
  // started, so a write with no entry of its key always finds a free one.
  held_write_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (new_needed & ~new_found) == '0);

  // ---------------------------------------------------------------------------
  // Held level never read stale
  // ---------------------------------------------------------------------------
  // Every change of a key whose held write waits finds the entry in its S+3
  // probe and is routed to it, so no level store write of the key meets the
  // entry. A write that did would have read the store copy.
  held_level_never_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n) direct_hit == '0);

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  no_entry_in_two_stores :
  assert property (@(posedge clk) disable iff (!rst_n) (drainable_q & spillable_q) == '0);

  drain_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_held_drain_take |-> held_sched_drain_valid);

  spill_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_held_spill_take |-> held_sched_spill_valid);

endmodule

bind sdw_sched_held sdw_sched_held_sva #(
    .Entries(Entries)
) u_sdw_sched_held_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .new_needed            (new_needed),
    .new_found             (new_found),
    .entry_valid_q         (entry_valid_q),
    .direct_hit            (direct_hit),
    .drainable_q           (drainable_q),
    .spillable_q           (spillable_q),
    .held_sched_drain_valid(held_sched_drain_valid),
    .held_sched_spill_valid(held_sched_spill_valid),
    .sched_held_drain_take (sched_held_drain_take),
    .sched_held_spill_take (sched_held_spill_take)
);
