// =============================================================================
// sdw_ladder.sv : per book-side sorted level ladders
// =============================================================================

module sdw_ladder
  import sdw_pkg::*;
#(
    // Lowered only by reduced-size synthesis runs
    parameter int unsigned Books = NumBooks
) (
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

    output ladder_result_t               ladder_sched_result_s4,
    output ladder_status_t [2*Books-1:0] ladder_sched_status
);

  localparam int unsigned BookSides = 2 * Books;

  // ---------------------------------------------------------------------------
  // Ladder storage
  // ---------------------------------------------------------------------------
  // Packed so that synthesis keeps them as flops rather than inferring memories
  level_t         [  BookSides-1:0][LadderDepth-1:0] ladder_entries_q;
  ladder_count_t  [  BookSides-1:0]                  ladder_count_q;
  logic           [  BookSides-1:0]                  ladder_horizon_inf_q;
  key_t           [  BookSides-1:0]                  ladder_horizon_q;
  ladder_status_t [  BookSides-1:0]                  ladder_status_q;

  // ---------------------------------------------------------------------------
  // Pass result register
  // ---------------------------------------------------------------------------
  // The pass result is written back one cycle after the pass, so until then
  // the result register holds the latest state of the passed side and both
  // statuses of its book. Selections and the status outputs read it from here
  // until the write lands.
  logic                                              recent_valid_q;
  book_t                                             recent_book_q;
  logic                                              recent_side_q;
  level_t         [LadderDepth-1:0]                  recent_entries_q;
  ladder_status_t [            1:0]                  recent_status_q;
  logic           [  BookSides-1:0]                  writeback_entries_q;
  logic           [  BookSides-1:0]                  writeback_status_q;

  always_comb begin
    for (int bs = 0; bs < BookSides; bs++) begin
      ladder_sched_status[bs] = writeback_status_q[bs] ? recent_status_q[bs%2] : ladder_status_q[bs];
    end
  end

  // ---------------------------------------------------------------------------
  // Book select and working register
  // ---------------------------------------------------------------------------
  level_t         [1:0][LadderDepth-1:0] work_entries_q;
  ladder_status_t [1:0]                  work_status_q;
  logic                                  chain_q;
  logic           [1:0]                  select_recent_s2;
  logic                                  chain_s2;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      select_recent_s2[s] = recent_valid_q && (recent_book_q == sched_ladder_sel_book_s2) &&
                            (recent_side_q == s[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (sched_ladder_sel_valid_s2) begin
      for (int s = 0; s < 2; s++) begin
        if (select_recent_s2[s]) begin
          work_entries_q[s] <= recent_entries_q;
        end else begin
          work_entries_q[s] <= ladder_entries_q[book_side(sched_ladder_sel_book_s2, s[0])];
        end
        work_status_q[s] <= ladder_sched_status[book_side(sched_ladder_sel_book_s2, s[0])];
      end
    end
  end

  // A pass on the book being selected is only in the result register from the
  // next cycle, so the next pass is told to read it there.
  assign chain_s2 = sched_ladder_op_valid_s3 &&
                    (sched_ladder_op_s3.book == sched_ladder_sel_book_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= 1'b0;
    end else if (sched_ladder_sel_valid_s2) begin
      chain_q <= chain_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass operands
  // ---------------------------------------------------------------------------
  logic                                              op_side_s3;
  logic                                              op_event_s3;
  logic                                              op_append_s3;
  logic                                              op_clear_s3;
  level_t         [            1:0][LadderDepth-1:0] in_entries_s3;
  ladder_status_t [            1:0]                  in_status_s3;

  level_t         [LadderDepth-1:0]                  pass_in_entries_s3;

  assign op_side_s3   = sched_ladder_op_s3.side;
  assign op_event_s3  = sched_ladder_op_s3.kind == LadEvent;
  assign op_append_s3 = sched_ladder_op_s3.kind == LadAppend;
  assign op_clear_s3  = sched_ladder_op_s3.kind == LadClear;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      in_entries_s3[s] = (chain_q && recent_side_q == s[0]) ? recent_entries_q : work_entries_q[s];
      in_status_s3[s]  = chain_q ? recent_status_q[s] : work_status_q[s];
    end
    pass_in_entries_s3 = in_entries_s3[op_side_s3];
  end

  // ---------------------------------------------------------------------------
  // Pass datapath
  // ---------------------------------------------------------------------------
  level_t                [LadderDepth-1:0] pass_entries_s3;
  ladder_status_t                          pass_status_s3;
  ladder_change_result_t                   pass_change0_s3;
  ladder_change_result_t                   pass_change1_s3;
  logic                                    pass_append_accepted_s3;

  sdw_ladder_pass u_pass (
      .sched_pass_kind_s3            (sched_ladder_op_s3.kind),
      .sched_pass_change0_s3         (sched_ladder_op_s3.change0),
      .sched_pass_change1_s3         (sched_ladder_op_s3.change1),
      .sched_pass_append_s3          (sched_ladder_op_s3.append),
      .work_pass_entries_s3          (pass_in_entries_s3),
      .work_pass_status_s3           (in_status_s3[op_side_s3]),
      .pass_ladder_entries_s3        (pass_entries_s3),
      .pass_ladder_status_s3         (pass_status_s3),
      .pass_ladder_change0_s3        (pass_change0_s3),
      .pass_ladder_change1_s3        (pass_change1_s3),
      .pass_ladder_append_accepted_s3(pass_append_accepted_s3)
  );

  // ---------------------------------------------------------------------------
  // Book after the pass
  // ---------------------------------------------------------------------------
  logic                                  write_entries_s3;
  logic           [1:0]                  write_status_s3;
  level_t         [1:0][LadderDepth-1:0] post_entries_s3;
  ladder_status_t [1:0]                  post_status_s3;

  assign write_entries_s3 = sched_ladder_op_valid_s3 && sched_ladder_commit_s3 &&
                            (op_event_s3 || op_append_s3);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      write_status_s3[s] = (write_entries_s3 && (op_side_s3 == s[0])) ||
                           (sched_ladder_op_valid_s3 && sched_ladder_commit_s3 && op_clear_s3);

      post_entries_s3[s] = (write_entries_s3 && (op_side_s3 == s[0])) ? pass_entries_s3 :
                                                                         in_entries_s3[s];
      post_status_s3[s] = in_status_s3[s];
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
  // Result register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q      <= 1'b0;
      writeback_entries_q <= '0;
      writeback_status_q  <= '0;
    end else if (sched_ladder_op_valid_s3 || recent_valid_q) begin
      recent_valid_q <= sched_ladder_op_valid_s3;
      for (int bs = 0; bs < BookSides; bs++) begin
        writeback_entries_q[bs] <= write_entries_s3 && (op_side_s3 == bs[0]) &&
                                   (sched_ladder_op_s3.book == book_t'(bs / 2));
        writeback_status_q[bs]  <= write_status_s3[bs%2] &&
                                   (sched_ladder_op_s3.book == book_t'(bs / 2));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_ladder_op_valid_s3) begin
      recent_book_q    <= sched_ladder_op_s3.book;
      recent_side_q    <= op_side_s3;
      recent_entries_q <= write_entries_s3 ? pass_entries_s3 : pass_in_entries_s3;
      recent_status_q  <= post_status_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Write back
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int bs = 0; bs < BookSides; bs++) begin
      if (writeback_entries_q[bs]) begin
        ladder_entries_q[bs] <= recent_entries_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bs = 0; bs < BookSides; bs++) begin
        ladder_count_q[bs]       <= '0;
        ladder_horizon_inf_q[bs] <= 1'b1;
      end
    end else begin
      for (int bs = 0; bs < BookSides; bs++) begin
        if (writeback_status_q[bs]) begin
          ladder_count_q[bs]       <= recent_status_q[bs%2].count;
          ladder_horizon_inf_q[bs] <= recent_status_q[bs%2].horizon_inf;
        end
      end
    end
  end

  // The horizon is meaningless while horizon_inf is set, so it has no reset
  always_ff @(posedge clk) begin
    for (int bs = 0; bs < BookSides; bs++) begin
      if (writeback_status_q[bs]) begin
        ladder_horizon_q[bs] <= recent_status_q[bs%2].horizon;
      end
    end
  end

  always_comb begin
    for (int bs = 0; bs < BookSides; bs++) begin
      ladder_status_q[bs].count       = ladder_count_q[bs];
      ladder_status_q[bs].horizon_inf = ladder_horizon_inf_q[bs];
      ladder_status_q[bs].horizon     = ladder_horizon_q[bs];
    end
  end

  // ---------------------------------------------------------------------------
  // Pass result to the scheduler
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ladder_sched_result_s4 <= '0;
    end else begin
      if (sched_ladder_op_valid_s3 || ladder_sched_result_s4.valid) begin
        ladder_sched_result_s4.valid <= sched_ladder_op_valid_s3;
      end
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
