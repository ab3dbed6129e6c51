// =============================================================================
// sdw_move_sva.sv : move engine contexts and shared ports
// =============================================================================

module sdw_move_sva
  import sdw_pkg::*;
#(
    parameter int unsigned NumMovers = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [   NumMovers-1:0] ctx_busy,
    input book_side_t [   NumMovers-1:0] ctx_side,
    input logic       [NumBookSides-1:0] pending_q,
    input logic       [   NumMovers-1:0] ctx_found_valid,
    input logic       [   NumMovers-1:0] ctx_switch_ready,
    input logic                          slide_move_fast_s6
);

  // ---------------------------------------------------------------------------
  // One context per side, and only for a pending side
  // ---------------------------------------------------------------------------
  logic sides_unique;
  logic sides_pending;

  always_comb begin
    sides_unique  = 1'b1;
    sides_pending = 1'b1;
    for (int c = 0; c < NumMovers; c++) begin
      if (ctx_busy[c] && !pending_q[ctx_side[c]]) sides_pending = 1'b0;
      for (int d = c + 1; d < NumMovers; d++) begin
        if (ctx_busy[c] && ctx_busy[d] && (ctx_side[c] == ctx_side[d])) sides_unique = 1'b0;
      end
    end
  end

  one_context_per_side :
  assert property (@(posedge clk) disable iff (!rst_n) sides_unique);

  // A side handed over in the cycle of its decision is pending from the next
  context_side_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> sides_pending);

  // ---------------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------------
  one_search_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_found_valid));

  one_switch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ctx_switch_ready
  ) && !(slide_move_fast_s6 && (|ctx_switch_ready)));

endmodule

bind sdw_sched_move sdw_move_sva #(
    .NumMovers(NumMovers)
) u_sdw_move_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctx_busy          (ctx_busy),
    .ctx_side          (ctx_side),
    .pending_q         (pending_q),
    .ctx_found_valid   (ctx_found_valid),
    .ctx_switch_ready  (ctx_switch_ready),
    .slide_move_fast_s6(slide_move_fast_s6)
);
