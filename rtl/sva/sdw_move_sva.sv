// =============================================================================
// sdw_move_sva.sv : slide engine contexts, ports and progress
// =============================================================================

module sdw_move_sva
  import sdw_pkg::*;
#(
    parameter int unsigned NumMovers = 4,
    parameter int unsigned MoverW    = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sched_move_phase_odd,
    input logic                       sched_move_start_valid,
    input logic                       move_sched_start_ready,
    input logic       [NumMovers-1:0] ctx_busy,
    input book_side_t [NumMovers-1:0] ctx_side,
    input logic       [NumMovers-1:0] ctx_leaf_valid,
    input logic       [NumMovers-1:0] ctx_read_valid,
    input logic       [NumMovers-1:0] ctx_ovf_valid,
    input logic       [NumMovers-1:0] ctx_write_valid,
    input logic       [NumMovers-1:0] ctx_leaf_grant,
    input logic       [NumMovers-1:0] ctx_leaf_return,
    input logic       [NumMovers-1:0] ctx_read_grant,
    input logic       [NumMovers-1:0] ctx_read_return,
    input logic       [NumMovers-1:0] ctx_ovf_grant,
    input logic       [NumMovers-1:0] ctx_ovf_return,
    input logic       [NumMovers-1:0] ctx_write_grant,
    input logic       [NumMovers-1:0] ctx_clear_grant,
    input logic       [NumMovers-1:0] ctx_done_grant,
    input logic                       move_sched_find_hold,
    input logic                       move_deep_leaf_valid,
    input logic                       move_sched_read_valid,
    input logic                       sched_move_read_ready,
    input logic                       sched_move_read_yield,
    input logic                       sched_move_read_valid_r1,
    input logic                       move_sched_ovf_valid,
    input logic                       sched_move_ovf_ready,
    input logic                       sched_move_ovf_result_valid,
    input logic                       ovf_result_due,
    input logic       [   MoverW-1:0] ovf_mover_q,
    input logic                       move_sched_write_valid,
    input logic                       sched_move_write_ready,
    input logic                       move_sched_done_valid,
    input logic                       move_sched_lost_valid
);

  // A context that is not held up by a port outside the engine gets a grant,
  // a return or its switch within this many cycles
  localparam int unsigned ProgressLimit = 4 * NumMovers + 8;
  localparam int unsigned ProgressW = $clog2(ProgressLimit + 2);

  // ---------------------------------------------------------------------------
  // Contexts and sides
  // ---------------------------------------------------------------------------
  logic sides_unique;

  always_comb begin
    sides_unique = 1'b1;
    for (int c = 0; c < NumMovers; c++) begin
      for (int d = c + 1; d < NumMovers; d++) begin
        if (ctx_busy[c] && ctx_busy[d] && (ctx_side[c] == ctx_side[d])) sides_unique = 1'b0;
      end
    end
  end

  one_context_per_side :
  assert property (@(posedge clk) disable iff (!rst_n) sides_unique);

  start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_move_start_valid |-> move_sched_start_ready);

  // ---------------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------------
  one_grant_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ctx_leaf_grant
  ) && $onehot0(
      ctx_read_grant
  ) && $onehot0(
      ctx_ovf_grant
  ) && $onehot0(
      ctx_write_grant
  ) && $onehot0(
      ctx_clear_grant
  ) && $onehot0(
      ctx_done_grant
  ));

  grants_follow_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ctx_leaf_grant & ~ctx_leaf_valid) == '0) && ((ctx_read_grant & ~ctx_read_valid) == '0) &&
    ((ctx_ovf_grant & ~ctx_ovf_valid) == '0) && ((ctx_write_grant & ~ctx_write_valid) == '0));

  // Find-next is held off in the even cycle before every leaf read
  hold_in_even_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_sched_find_hold |-> !sched_move_phase_odd);

  leaf_read_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_sched_find_hold |=> move_deep_leaf_valid);

  leaf_read_only_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) move_deep_leaf_valid |-> $past(
      move_sched_find_hold
  ));

  read_data_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (move_sched_read_valid && sched_move_read_ready) |=> sched_move_read_valid_r1);

  read_data_only_when_read :
  assert property (@(posedge clk) disable iff (!rst_n) sched_move_read_valid_r1 |-> $past(
      move_sched_read_valid && sched_move_read_ready
  ));

  ovf_result_after_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovf_result_due == sched_move_ovf_result_valid);

  // An engine overflow op is issued at the earliest in S+7 of the trigger,
  // so it lands after the trigger's record has read the level counts in S+6
  logic [NumMovers-1:0] busy_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_before_q <= '0;
    end else begin
      busy_before_q <= ctx_busy;
    end
  end

  ovf_after_trigger_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_sched_ovf_valid |-> busy_before_q[ovf_mover_q]);

  // A slide's first lost level is reported in the cycle after its insert
  // result, which is no later than the switch of its slide
  lost_from_result :
  assert property (@(posedge clk) disable iff (!rst_n) move_sched_lost_valid |-> $past(
      ovf_result_due && sched_move_ovf_result_valid
  ));

  // ---------------------------------------------------------------------------
  // Progress per context
  // ---------------------------------------------------------------------------
  logic [NumMovers-1:0] held_outside;
  logic [NumMovers-1:0] progress;

  always_comb begin
    for (int c = 0; c < NumMovers; c++) begin
      held_outside[c] = (ctx_read_valid[c] && (!sched_move_read_ready || sched_move_read_yield)) ||
                        (ctx_ovf_valid[c] && move_sched_ovf_valid && !sched_move_ovf_ready) ||
                        (ctx_write_valid[c] && !sched_move_write_ready);
      progress[c] = ctx_leaf_grant[c] || ctx_leaf_return[c] || ctx_read_grant[c] ||
                    ctx_read_return[c] || ctx_ovf_grant[c] || ctx_ovf_return[c] ||
                    ctx_write_grant[c] || ctx_clear_grant[c] || ctx_done_grant[c];
    end
  end

  for (genvar c = 0; c < NumMovers; c++) begin : g_progress
    logic [ProgressW-1:0] stuck_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stuck_q <= '0;
      end else if (!ctx_busy[c] || progress[c] || held_outside[c]) begin
        stuck_q <= '0;
      end else if (stuck_q <= ProgressW'(ProgressLimit)) begin
        stuck_q <= stuck_q + 1'b1;
      end
    end

    context_progress :
    assert property (@(posedge clk) disable iff (!rst_n) stuck_q <= ProgressW'(ProgressLimit));
  end

  // ---------------------------------------------------------------------------
  // Switch and write outputs
  // ---------------------------------------------------------------------------
  done_has_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_sched_done_valid |-> (ctx_done_grant != '0));

  write_request_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_write_grant != '0) |-> move_sched_write_valid && sched_move_write_ready);

endmodule

bind sdw_sched_move sdw_move_sva #(
    .NumMovers(NumMovers),
    .MoverW   (MoverW)
) u_sdw_move_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_move_phase_odd       (sched_move_phase_odd),
    .sched_move_start_valid     (sched_move_start_valid),
    .move_sched_start_ready     (move_sched_start_ready),
    .ctx_busy                   (ctx_busy),
    .ctx_side                   (ctx_side),
    .ctx_leaf_valid             (ctx_leaf_valid),
    .ctx_read_valid             (ctx_read_valid),
    .ctx_ovf_valid              (ctx_ovf_valid),
    .ctx_write_valid            (ctx_write_valid),
    .ctx_leaf_grant             (ctx_leaf_grant),
    .ctx_leaf_return            (ctx_leaf_return),
    .ctx_read_grant             (ctx_read_grant),
    .ctx_read_return            (ctx_read_return),
    .ctx_ovf_grant              (ctx_ovf_grant),
    .ctx_ovf_return             (ctx_ovf_return),
    .ctx_write_grant            (ctx_write_grant),
    .ctx_clear_grant            (ctx_clear_grant),
    .ctx_done_grant             (ctx_done_grant),
    .move_sched_find_hold       (move_sched_find_hold),
    .move_deep_leaf_valid       (move_deep_leaf_valid),
    .move_sched_read_valid      (move_sched_read_valid),
    .sched_move_read_ready      (sched_move_read_ready),
    .sched_move_read_yield      (sched_move_read_yield),
    .sched_move_read_valid_r1   (sched_move_read_valid_r1),
    .move_sched_ovf_valid       (move_sched_ovf_valid),
    .sched_move_ovf_ready       (sched_move_ovf_ready),
    .sched_move_ovf_result_valid(sched_move_ovf_result_valid),
    .ovf_result_due             (ovf_open_q[1]),
    .ovf_mover_q                (ovf_mover_q),
    .move_sched_write_valid     (move_sched_write_valid),
    .sched_move_write_ready     (sched_move_write_ready),
    .move_sched_done_valid      (move_sched_done_valid),
    .move_sched_lost_valid      (move_sched_lost_valid)
);
