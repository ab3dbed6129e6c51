// =============================================================================
// sdw_ladder.sv : per book-side sorted level ladders
// =============================================================================

module sdw_ladder
  import sdw_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in its disable iff clauses
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic  sched_ladder_sel_valid_s2,
    input book_t sched_ladder_sel_book_s2,

    input logic       sched_ladder_op_valid_s3,
    input ladder_op_t sched_ladder_op_s3,
    input logic       sched_ladder_commit_s3,

    output ladder_result_t                    ladder_sched_result_s4,
    output ladder_status_t [NumBookSides-1:0] ladder_sched_status
);

  // ---------------------------------------------------------------------------
  // Ladder storage
  // ---------------------------------------------------------------------------
  // Packed so that synthesis keeps them as flops rather than inferring memories
  level_t         [NumBookSides-1:0][LadderDepth-1:0] ladder_entries_q;
  ladder_count_t  [NumBookSides-1:0]                  ladder_count_q;
  logic           [NumBookSides-1:0]                  ladder_horizon_inf_q;
  key_t           [NumBookSides-1:0]                  ladder_horizon_q;
  ladder_status_t [NumBookSides-1:0]                  ladder_status_q;

  assign ladder_sched_status = ladder_status_q;

  // ---------------------------------------------------------------------------
  // Book select and working register
  // ---------------------------------------------------------------------------
  level_t         [1:0][LadderDepth-1:0] work_entries_q;
  ladder_status_t [1:0]                  work_status_q;
  level_t         [1:0][LadderDepth-1:0] post_entries_s3;
  ladder_status_t [1:0]                  post_status_s3;
  logic                                  select_bypass_s2;

  // A pass on the book being selected is taken from this cycle's pass, because
  // the ladder flops only show it from the next cycle.
  assign select_bypass_s2 = sched_ladder_op_valid_s3 &&
                            (sched_ladder_op_s3.book == sched_ladder_sel_book_s2);

  always_ff @(posedge clk) begin
    if (sched_ladder_sel_valid_s2) begin
      for (int s = 0; s < 2; s++) begin
        if (select_bypass_s2) begin
          work_entries_q[s] <= post_entries_s3[s];
          work_status_q[s]  <= post_status_s3[s];
        end else begin
          work_entries_q[s] <= ladder_entries_q[book_side(sched_ladder_sel_book_s2, s[0])];
          work_status_q[s]  <= ladder_status_q[book_side(sched_ladder_sel_book_s2, s[0])];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass datapath
  // ---------------------------------------------------------------------------
  logic                                    op_side_s3;
  logic                                    op_event_s3;
  logic                                    op_append_s3;
  logic                                    op_clear_s3;
  level_t                [LadderDepth-1:0] pass_entries_s3;
  ladder_status_t                          pass_status_s3;
  ladder_change_result_t                   pass_change0_s3;
  ladder_change_result_t                   pass_change1_s3;
  logic                                    pass_append_accepted_s3;

  assign op_side_s3   = sched_ladder_op_s3.side;
  assign op_event_s3  = sched_ladder_op_s3.kind == LadEvent;
  assign op_append_s3 = sched_ladder_op_s3.kind == LadAppend;
  assign op_clear_s3  = sched_ladder_op_s3.kind == LadClear;

  sdw_ladder_pass u_pass (
      .sched_pass_kind_s3            (sched_ladder_op_s3.kind),
      .sched_pass_change0_s3         (sched_ladder_op_s3.change0),
      .sched_pass_change1_s3         (sched_ladder_op_s3.change1),
      .sched_pass_append_s3          (sched_ladder_op_s3.append),
      .work_pass_entries_s3          (work_entries_q[op_side_s3]),
      .work_pass_status_s3           (work_status_q[op_side_s3]),
      .pass_ladder_entries_s3        (pass_entries_s3),
      .pass_ladder_status_s3         (pass_status_s3),
      .pass_ladder_change0_s3        (pass_change0_s3),
      .pass_ladder_change1_s3        (pass_change1_s3),
      .pass_ladder_append_accepted_s3(pass_append_accepted_s3)
  );

  // ---------------------------------------------------------------------------
  // Book after the pass
  // ---------------------------------------------------------------------------
  logic [1:0] write_entries_s3;
  logic [1:0] write_status_s3;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      write_entries_s3[s] = sched_ladder_op_valid_s3 && sched_ladder_commit_s3 &&
                            (op_event_s3 || op_append_s3) && (op_side_s3 == s[0]);
      write_status_s3[s]  = write_entries_s3[s] ||
                            (sched_ladder_op_valid_s3 && sched_ladder_commit_s3 && op_clear_s3);

      post_entries_s3[s] = write_entries_s3[s] ? pass_entries_s3 : work_entries_q[s];
      post_status_s3[s] = work_status_q[s];
      if (write_status_s3[s]) begin
        if (op_clear_s3) begin
          post_status_s3[s].count       = '0;
          post_status_s3[s].horizon_inf = 1'b1;
        end else begin
          post_status_s3[s] = pass_status_s3;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write back
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      if (sched_ladder_op_s3.book == bs[BookSideW-1:1] && write_entries_s3[bs%2]) begin
        ladder_entries_q[bs] <= pass_entries_s3;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bs = 0; bs < NumBookSides; bs++) begin
        ladder_count_q[bs]       <= '0;
        ladder_horizon_inf_q[bs] <= 1'b1;
      end
    end else begin
      for (int bs = 0; bs < NumBookSides; bs++) begin
        if (sched_ladder_op_s3.book == bs[BookSideW-1:1] && write_status_s3[bs%2]) begin
          ladder_count_q[bs]       <= post_status_s3[bs%2].count;
          ladder_horizon_inf_q[bs] <= post_status_s3[bs%2].horizon_inf;
        end
      end
    end
  end

  // The horizon is meaningless while horizon_inf is set, so it has no reset
  always_ff @(posedge clk) begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      if (sched_ladder_op_s3.book == bs[BookSideW-1:1] && write_status_s3[bs%2]) begin
        ladder_horizon_q[bs] <= post_status_s3[bs%2].horizon;
      end
    end
  end

  always_comb begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      ladder_status_q[bs].count       = ladder_count_q[bs];
      ladder_status_q[bs].horizon_inf = ladder_horizon_inf_q[bs];
      ladder_status_q[bs].horizon     = ladder_horizon_q[bs];
    end
  end

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ladder_sched_result_s4 <= '0;
    end else begin
      ladder_sched_result_s4.valid <= sched_ladder_op_valid_s3;
      if (sched_ladder_op_valid_s3) begin
        ladder_sched_result_s4.kind <= sched_ladder_op_s3.kind;
        ladder_sched_result_s4.book <= sched_ladder_op_s3.book;
        ladder_sched_result_s4.side <= op_side_s3;
        ladder_sched_result_s4.committed <= sched_ladder_commit_s3;
        ladder_sched_result_s4.append_accepted <= pass_append_accepted_s3 && sched_ladder_commit_s3;
        ladder_sched_result_s4.change0 <= sched_ladder_commit_s3 ? pass_change0_s3 : '0;
        ladder_sched_result_s4.change1 <= sched_ladder_commit_s3 ? pass_change1_s3 : '0;
        ladder_sched_result_s4.bid_top.valid <= post_status_s3[SideBid].count != '0;
        ladder_sched_result_s4.bid_top.level <= post_entries_s3[SideBid][0];
        ladder_sched_result_s4.ask_top.valid <= post_status_s3[SideAsk].count != '0;
        ladder_sched_result_s4.ask_top.level <= post_entries_s3[SideAsk][0];
        ladder_sched_result_s4.status <= post_status_s3[op_side_s3];
      end
    end
  end

endmodule
