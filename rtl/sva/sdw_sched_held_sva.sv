// =============================================================================
// sdw_sched_held_sva.sv : held write placement and wait bound
// =============================================================================

module sdw_sched_held_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Entries = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sched_held_enable,
    input logic [Entries-1:0] entry_valid_q,
    input logic [Entries-1:0] load,
    input logic [Entries-1:0] drainable_q,
    input logic [Entries-1:0] spillable_q,
    input logic [Entries-1:0] droppable_q,
    input logic               held_sched_drain_valid,
    input logic               held_sched_spill_valid,
    input logic               sched_held_drain_take,
    input logic               sched_held_spill_take
);

  // ---------------------------------------------------------------------------
  // Wait bound
  // ---------------------------------------------------------------------------
  // An entry whose key has a store under its side's anchor leaves the buffer
  // within HeldWaitMax cycles in which held writes are enabled. Cycles in
  // which the move engine runs, or in which the key is still better than the
  // window, do not count.
  localparam int unsigned HeldWaitMax = 64;
  localparam int unsigned AgeW = $clog2(HeldWaitMax + 2);

  logic [Entries-1:0][AgeW-1:0] age_q;
  logic [Entries-1:0]           age_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (!entry_valid_q[e] || load[e]) begin
          age_q[e] <= '0;
        end else if (sched_held_enable &&
                     (drainable_q[e] || spillable_q[e] || droppable_q[e]) &&
                     (age_q[e] != AgeW'(HeldWaitMax + 1))) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      age_ok[e] = !entry_valid_q[e] || (age_q[e] <= AgeW'(HeldWaitMax));
    end
  end

  held_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &age_ok);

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
    .sched_held_enable     (sched_held_enable),
    .entry_valid_q         (entry_valid_q),
    .load                  (load),
    .drainable_q           (drainable_q),
    .spillable_q           (spillable_q),
    .droppable_q           (droppable_q),
    .held_sched_drain_valid(held_sched_drain_valid),
    .held_sched_spill_valid(held_sched_spill_valid),
    .sched_held_drain_take (sched_held_drain_take),
    .sched_held_spill_take (sched_held_spill_take)
);
