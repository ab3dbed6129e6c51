// =============================================================================
// sdw_sched_refill_sva.sv : refill chains and overflow search handshake
// =============================================================================

module sdw_sched_refill_sva
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned CtxW        = $clog2(NumContexts),
    parameter int unsigned WaitBound   = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // Chains
    input logic                                    issue,
    input logic                                    issue_pred_valid,
    input logic       [        CtxW-1:0]           issue_pred,
    input key_t                                    issue_search,
    input logic                                    issue_ovf,
    input logic       [ NumContexts-1:0]           ctx_narrow,
    input logic       [ NumContexts-1:0]           ctx_active,
    input logic       [ NumContexts-1:0]           ctx_formed,
    input logic       [ NumContexts-1:0]           ctx_pred_valid,
    input logic       [ NumContexts-1:0][CtxW-1:0] ctx_pred,
    input key_t       [ NumContexts-1:0]           ctx_search,
    input key_t       [ NumContexts-1:0]           ctx_last_key,
    input logic       [ NumContexts-1:0][     2:0] ctx_entries,
    input book_side_t [ NumContexts-1:0]           ctx_side,
    input logic       [ NumContexts-1:0]           ctx_bound_valid,
    input logic       [NumBookSides-1:0]           side_moving,
    // Overflow searches
    input logic                                    refill_ovf_find_valid,
    input logic                                    refill_ovf_find_urgent,
    input logic       [        CtxW-1:0]           ovf_ctx,
    input logic                                    sched_refill_ovf_grant,
    input logic                                    sched_refill_ovf_valid,
    input logic       [             1:0]           ovf_flight_valid_q,
    input logic       [             1:0][CtxW-1:0] ovf_flight_ctx_q,
    input ovf_owner_e                              owner_s0,
    // Bounded waits
    input logic                                    phase_odd,
    input logic                                    refill_deep_read_valid,
    input logic                                    deep_refill_read_grant,
    input logic                                    ovf_found,
    input logic                                    refill_sched_hold_start
);

  logic [NumContexts-1:0] ctx_entries_valid;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) ctx_entries_valid[i] = ctx_entries[i] != '0;
  end

  function automatic logic key_gt(input key_t a, input key_t b);
    return $signed(a) > $signed(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  // A search that follows a context starts strictly after that context's
  // search key, so a side searches no key twice.
  chain_moves_forward :
  assert property (@(posedge clk) disable iff (!rst_n) (issue && issue_pred_valid) |-> key_gt(
      issue_search, ctx_search[issue_pred]
  ));

  capped_chain_from_last_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue && (ctx_narrow != '0)) |->
      (ctx_narrow[issue_pred] && issue_pred_valid && !issue_ovf &&
       (issue_search == ctx_last_key[issue_pred]) && ctx_entries_valid[issue_pred]));

  narrow_only_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_narrow != '0) |-> issue);

  // The levels of a formed context never reach past its successor's search key
  logic [NumContexts-1:0] region_ok;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      region_ok[i] = 1'b1;
      if (ctx_active[i] && ctx_pred_valid[i] && ctx_active[ctx_pred[i]] &&
          ctx_formed[ctx_pred[i]] && ctx_entries_valid[ctx_pred[i]] &&
          key_gt(
              ctx_last_key[ctx_pred[i]], ctx_search[i]
          )) begin
        region_ok[i] = 1'b0;
      end
    end
  end

  chain_regions_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) &region_ok);

  // Once the engine plans a side, every refill of that side searched only
  // the keys that the slide leaves in place
  logic [NumContexts-1:0] moving_bounded;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      moving_bounded[i] = !ctx_active[i] || !side_moving[ctx_side[i]] || ctx_bound_valid[i];
    end
  end

  moving_side_refills_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &moving_bounded);

  // ---------------------------------------------------------------------------
  // Overflow searches
  // ---------------------------------------------------------------------------
  ovf_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_refill_ovf_grant |-> refill_ovf_find_valid);

  ovf_result_two_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) sched_refill_ovf_valid |-> $past(
      sched_refill_ovf_grant, 2
  ));

  ovf_grant_returns :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sched_refill_ovf_grant, 2
  ) |-> sched_refill_ovf_valid);

  ovf_one_search_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_refill_ovf_grant |->
      !(ovf_flight_valid_q[0] && (ovf_flight_ctx_q[0] == ovf_ctx)) &&
      !(ovf_flight_valid_q[1] && (ovf_flight_ctx_q[1] == ovf_ctx)));

  // Past its patience an overflow search gives way only to events and clears.
  // It asks in even cycles only, and the S+3 slot of a dropped event stays
  // idle, so neither the slide engine nor the walk may take a cycle it asks.
  ovf_urgent_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    refill_ovf_find_urgent && refill_ovf_find_valid |->
      !(owner_s0 inside {OwnSlide, OwnSnap}));

  ovf_search_in_even_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_refill_ovf_grant |-> !phase_odd);

  // ---------------------------------------------------------------------------
  // Bounded waits
  // ---------------------------------------------------------------------------
  // Consecutive cycles in which a refill read or an overflow search was
  // refused. Each streak must end within the bound that the hold of one
  // event start guarantees.
  localparam int unsigned StreakW = $clog2(WaitBound + 2);

  logic [StreakW-1:0] read_streak_q;
  logic [StreakW-1:0] ovf_streak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_streak_q <= '0;
      ovf_streak_q  <= '0;
    end else begin
      if (!refill_deep_read_valid || deep_refill_read_grant) begin
        read_streak_q <= '0;
      end else if (read_streak_q != StreakW'(WaitBound + 1)) begin
        read_streak_q <= read_streak_q + 1'b1;
      end
      if (!ovf_found || sched_refill_ovf_grant) begin
        ovf_streak_q <= '0;
      end else if (ovf_streak_q != StreakW'(WaitBound + 1)) begin
        ovf_streak_q <= ovf_streak_q + 1'b1;
      end
    end
  end

  refill_read_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) read_streak_q < StreakW'(WaitBound));

  refill_ovf_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_streak_q < StreakW'(WaitBound));

  // The hold covers one even start cycle and no more
  hold_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) refill_sched_hold_start && $past(
      refill_sched_hold_start
  ) |=> !refill_sched_hold_start);

endmodule

bind sdw_sched sdw_sched_refill_sva #(
    .NumContexts(NumContexts)
) u_sdw_sched_refill_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue                  (u_refill.issue),
    .issue_pred_valid       (u_refill.issue_pred_valid),
    .issue_pred             (u_refill.issue_pred),
    .issue_search           (u_refill.issue_search),
    .issue_ovf              (u_refill.issue_ovf),
    .ctx_narrow             (u_refill.ctx_narrow),
    .ctx_active             (u_refill.ctx_active),
    .ctx_formed             (u_refill.ctx_formed),
    .ctx_pred_valid         (u_refill.ctx_pred_valid),
    .ctx_pred               (u_refill.ctx_pred),
    .ctx_search             (u_refill.ctx_search),
    .ctx_last_key           (u_refill.ctx_last_key),
    .ctx_entries            (u_refill.ctx_entries),
    .ctx_side               (u_refill.ctx_side),
    .ctx_bound_valid        (u_refill.ctx_bound_valid),
    .side_moving            (side_moving),
    .refill_ovf_find_valid  (u_refill.refill_ovf_find_valid),
    .refill_ovf_find_urgent (u_refill.refill_ovf_find_urgent),
    .ovf_ctx                (u_refill.ovf_pick),
    .sched_refill_ovf_grant (u_refill.sched_refill_ovf_grant),
    .sched_refill_ovf_valid (u_refill.sched_refill_ovf_valid),
    .ovf_flight_valid_q     (u_refill.ovf_flight_valid_q),
    .ovf_flight_ctx_q       (u_refill.ovf_flight_ctx_q),
    .owner_s0               (u_overflow.owner_s0),
    .phase_odd              (u_refill.sched_refill_phase_odd),
    .refill_deep_read_valid (u_refill.refill_deep_read_valid),
    .deep_refill_read_grant (u_refill.deep_refill_read_grant),
    .ovf_found              (u_refill.ovf_found),
    .refill_sched_hold_start(u_refill.refill_sched_hold_start)
);
