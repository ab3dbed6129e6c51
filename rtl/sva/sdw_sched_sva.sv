// =============================================================================
// sdw_sched_sva.sv : level pipeline passes, stops and slide progress
// =============================================================================

module sdw_sched_sva
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned MaxPerSide  = 4,
    parameter int unsigned WaitFreeW   = 6,
    parameter int unsigned TotalW      = 14
) (
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      phase_odd_q,
    input logic                                      event_pass_s3,
    input event_t                                    ev_s3,
    input logic                                      ordtab_sched_valid_s3,
    input logic                                      replay_valid_q,
    input logic                                      new_stop_s3,
    input logic                                      replay_stop_s3,
    input logic                                      wait_push_valid,
    input logic                                      wait_pop,
    input logic       [   WaitFreeW-1:0]             wait_free,
    input logic                                      sched_ladder_op_valid_s3,
    input ladder_op_t                                sched_ladder_op_s3,
    input logic                                      refill_sel_valid,
    input logic                                      refill_op_valid,
    input logic                                      valid_s5,
    input logic                                      late_s5,
    input logic                                      ovf_b_s5,
    input logic                                      ovf_sched_early_error,
    input logic                                      ovf_err_s6,
    input logic                                      valid_s6,
    input logic                                      sched_egress_valid_s6,
    input logic                                      ingress_sched_start_s0,
    input logic       [    NumBooks-1:0]             sched_ingress_block,
    input book_t                                     ingress_sched_book_s0,
    input logic       [    NumBooks-1:0]             book_stop,
    input logic       [NumBookSides-1:0]             side_running,
    input logic                                      move_ovf_issue,
    input book_side_t                                move_ovf_side,
    input logic                                      move_start_valid,
    input book_side_t                                move_start_side,
    input logic       [NumBookSides-1:0][TotalW-1:0] side_total,
    input logic                                      sched_deep_find_valid_f0,
    input logic       [ NumContexts-1:0]             refill_active,
    input logic       [ NumContexts-1:0]             refill_head,
    input book_side_t [ NumContexts-1:0]             refill_side
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Ladder passes
  // ---------------------------------------------------------------------------
  event_pass_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ordtab_sched_valid_s3 || replay_valid_q) |-> phase_odd_q);

  append_pass_even :
  assert property (@(posedge clk) disable iff (!rst_n) refill_op_valid |-> !phase_odd_q);

  pass_kind_matches_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 |->
      (phase_odd_q ? (sched_ladder_op_s3.kind inside {LadEvent, LadClear}) :
                     (sched_ladder_op_s3.kind == LadAppend)));

  append_follows_select :
  assert property (@(posedge clk) disable iff (!rst_n) refill_op_valid |-> $past(
      refill_sel_valid && phase_odd_q
  ));

  search_even :
  assert property (@(posedge clk) disable iff (!rst_n) sched_deep_find_valid_f0 |-> !phase_odd_q);

  // ---------------------------------------------------------------------------
  // Refills in flight per book-side
  // ---------------------------------------------------------------------------
  logic        [NumBookSides-1:0] side_count_ok;
  logic        [NumBookSides-1:0] side_head_ok;
  int unsigned                    side_count    [NumBookSides];
  int unsigned                    side_heads    [NumBookSides];

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_count[s] = 0;
      side_heads[s] = 0;
      for (int i = 0; i < NumContexts; i++) begin
        if (refill_active[i] && (refill_side[i] == book_side_t'(s))) begin
          side_count[s] = side_count[s] + 1;
          if (refill_head[i]) side_heads[s] = side_heads[s] + 1;
        end
      end
      side_count_ok[s] = side_count[s] <= MaxPerSide;
      side_head_ok[s]  = side_heads[s] <= 1;
    end
  end

  refill_chain_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &side_count_ok);

  one_refill_head_per_side :
  assert property (@(posedge clk) disable iff (!rst_n) &side_head_ok);

  // ---------------------------------------------------------------------------
  // One record per pass
  // ---------------------------------------------------------------------------
  logic [2:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 3'(event_pass_s3) - 3'(sched_egress_valid_s6);
    end
  end

  record_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_egress_valid_s6 |-> (outstanding_q != '0));

  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 3'd3);

  record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) event_pass_s3 |-> ##2 valid_s5);

  late_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s5 && late_s5) |=> valid_s6);

  // ---------------------------------------------------------------------------
  // Stops and the wait buffer
  // ---------------------------------------------------------------------------
  // An event of a stopped book never passes S+3, so it changes no ladder,
  // store or counter while its book's slide is pending or running
  no_pass_of_stopped_book :
  assert property (@(posedge clk) disable iff (!rst_n) event_pass_s3 |-> !book_stop[ev_s3.book]);

  every_event_passes_or_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ordtab_sched_valid_s3 || replay_valid_q) |-> (event_pass_s3 || wait_push_valid));

  // The next event of a modify's book is dropped in S+3 on the store's early
  // flag, so the flag must be the error that the second change returns
  second_error_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 && ovf_b_s5 |=> ovf_err_s6 == $past(ovf_sched_early_error));

  one_push_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(new_stop_s3 && replay_stop_s3));

  wait_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) wait_push_valid |-> (wait_free != '0));

  pop_in_even_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) wait_pop |-> !phase_odd_q);

  no_start_of_blocked_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_sched_start_s0 |-> !sched_ingress_block[ingress_sched_book_s0]);

  // The OVF_LEVEL high water samples a book's counts in S+7 of each record,
  // which holds only while no engine op of its slide is issued before S+5
  engine_op_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_ovf_issue |-> side_running[move_ovf_side] ||
                       (move_start_valid && (move_start_side == move_ovf_side)));

  // ---------------------------------------------------------------------------
  // Slide progress
  // ---------------------------------------------------------------------------
  // A running slide ends within a bound of its side's live level count at
  // the start, which covers every level it can move, so a stalled engine
  // fails here
  localparam int unsigned RunBase = 64;
  localparam int unsigned RunPerLevel = 16;
  localparam int unsigned RunW = TotalW + 6;

  logic [NumBookSides-1:0][RunW-1:0] run_age_q;
  logic [NumBookSides-1:0][RunW-1:0] run_limit_q;
  logic [NumBookSides-1:0]           run_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age_q   <= '0;
      run_limit_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (!side_running[s]) begin
          run_age_q[s]   <= '0;
          run_limit_q[s] <= RunW'(RunBase) + RunW'(RunPerLevel) * RunW'(side_total[s]);
        end else begin
          run_age_q[s] <= run_age_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      run_ok[s] = !side_running[s] || (run_age_q[s] <= run_limit_q[s]);
    end
  end

  slide_ends_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &run_ok);

endmodule

bind sdw_sched sdw_sched_sva #(
    .NumContexts(NumContexts),
    .WaitFreeW  (WaitFreeW),
    .TotalW     (sdw_sched_pkg::TotalW)
) u_sdw_sched_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .phase_odd_q             (phase_odd_q),
    .event_pass_s3           (event_pass_s3),
    .ev_s3                   (ev_s3),
    .ordtab_sched_valid_s3   (ordtab_sched_valid_s3),
    .replay_valid_q          (replay_valid_q),
    .new_stop_s3             (new_stop_s3),
    .replay_stop_s3          (replay_stop_s3),
    .wait_push_valid         (wait_push_valid),
    .wait_pop                (wait_pop),
    .wait_free               (wait_free),
    .sched_ladder_op_valid_s3(sched_ladder_op_valid_s3),
    .sched_ladder_op_s3      (sched_ladder_op_s3),
    .refill_sel_valid        (refill_sel_valid),
    .refill_op_valid         (refill_op_valid),
    .valid_s5                (valid_s5),
    .late_s5                 (late_s5),
    .ovf_b_s5                (ovf_b_s5),
    .ovf_sched_early_error   (ovf_sched_early_error),
    .ovf_err_s6              (ovf_err_s6),
    .valid_s6                (valid_s6),
    .sched_egress_valid_s6   (sched_egress_valid_s6),
    .ingress_sched_start_s0  (ingress_sched_start_s0),
    .sched_ingress_block     (sched_ingress_block),
    .ingress_sched_book_s0   (ingress_sched_book_s0),
    .book_stop               (book_stop),
    .side_running            (side_moving),
    .move_ovf_issue          (move_ovf_valid && move_ovf_ready),
    .move_ovf_side           (move_ovf_op.book_side),
    .move_start_valid        (move_start_valid),
    .move_start_side         (move_start_side),
    .side_total              (total_q),
    .sched_deep_find_valid_f0(sched_deep_find_valid_f0),
    .refill_active           (u_refill.ctx_active),
    .refill_head             (u_refill.head_flags),
    .refill_side             (u_refill.side_flags)
);
