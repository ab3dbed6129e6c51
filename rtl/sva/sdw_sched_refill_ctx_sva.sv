// =============================================================================
// sdw_sched_refill_ctx_sva.sv : refill context slot keys
// =============================================================================

module sdw_sched_refill_ctx_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Entries = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     active_q,
    input key_t                     search_q,
    input logic       [Entries-1:0] slot_valid_q,
    input key_t       [Entries-1:0] slot_key_q
);

  // A pass change is matched to a slot by its key alone, which holds because
  // every slot of an active context lies after the context's search key
  for (genvar s = 0; s < Entries; s++) begin : g_slot
    a_slot_after_search :
    assert property (@(posedge clk) disable iff (!rst_n)
      active_q && slot_valid_q[s] |-> $signed(search_q) < $signed(slot_key_q[s]));
  end

endmodule

bind sdw_sched_refill_ctx sdw_sched_refill_ctx_sva #(
    .Entries(Entries)
) u_sdw_sched_refill_ctx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .active_q    (active_q),
    .search_q    (search_q),
    .slot_valid_q(slot_valid_q),
    .slot_key_q  (slot_key_q)
);
