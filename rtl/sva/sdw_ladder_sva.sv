// =============================================================================
// sdw_ladder_sva.sv : ladder order, range and pass checks
// =============================================================================

module sdw_ladder_sva
  import sdw_pkg::*;
(
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               sched_ladder_sel_valid_s2,
    input book_t                                              sched_ladder_sel_book_s2,
    input logic                                               sched_ladder_op_valid_s3,
    input ladder_op_t                                         sched_ladder_op_s3,
    input logic                                               sched_ladder_commit_s3,
    input ladder_result_t                                     ladder_sched_result_s4,
    input ladder_status_t [NumBookSides-1:0]                  ladder_sched_status,
    input level_t         [NumBookSides-1:0][LadderDepth-1:0] ladder_entries_q,
    input logic                                               recent_valid_q,
    input book_t                                              recent_book_q,
    input logic                                               recent_side_q,
    input level_t         [ LadderDepth-1:0]                  recent_entries_q,
    input logic           [NumBookSides-1:0]                  writeback_entries_q,
    input logic           [NumBookSides-1:0]                  writeback_status_q
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Depth = LadderDepth;

  function automatic logic key_less(input key_t left, input key_t right);
    return $signed(left) < $signed(right);
  endfunction

  // ---------------------------------------------------------------------------
  // Ladder entries as every reader sees them
  // ---------------------------------------------------------------------------
  // A pass result reaches the ladder flops one cycle after the pass, so the
  // checks below read it from the result register until then.
  level_t [NumBookSides-1:0][LadderDepth-1:0] entries_now;

  always_comb begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      entries_now[bs] = writeback_entries_q[bs] ? recent_entries_q : ladder_entries_q[bs];
    end
  end

  // ---------------------------------------------------------------------------
  // Ladder shape per book-side
  // ---------------------------------------------------------------------------
  logic          [NumBookSides-1:0] sorted_ok;
  logic          [NumBookSides-1:0] range_ok;
  logic          [NumBookSides-1:0] horizon_ok;
  ladder_count_t                    held;

  always_comb begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      held          = ladder_sched_status[bs].count;
      sorted_ok[bs] = 1'b1;
      range_ok[bs]  = held <= ladder_count_t'(Depth);
      for (int i = 0; i < Depth; i++) begin
        if (ladder_count_t'(i) < held && entries_now[bs][i].count == '0) begin
          range_ok[bs] = 1'b0;
        end
        if (i + 1 < Depth && ladder_count_t'(i + 1) < held && !key_less(
                entries_now[bs][i].key, entries_now[bs][i+1].key
            )) begin
          sorted_ok[bs] = 1'b0;
        end
      end

      horizon_ok[bs] = 1'b1;
      if (!ladder_sched_status[bs].horizon_inf && held != '0 && held <= ladder_count_t'(Depth)) begin
        horizon_ok[bs] = !key_less(ladder_sched_status[bs].horizon, entries_now[bs][held-1'b1].key);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Duplicate keys in the book of the last pass
  // ---------------------------------------------------------------------------
  // Checked pairwise on one book only, because every pair of every ladder would
  // dominate simulation time. The sorted check covers the other books.
  book_t       last_book;
  logic  [1:0] distinct_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_book <= '0;
    end else if (sched_ladder_op_valid_s3) begin
      last_book <= sched_ladder_op_s3.book;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      distinct_ok[s] = 1'b1;
      for (int i = 0; i < Depth; i++) begin
        for (int j = i + 1; j < Depth; j++) begin
          if (ladder_count_t'(j) < ladder_sched_status[book_side(
                  last_book, s[0]
              )].count && entries_now[book_side(
                  last_book, s[0]
              )][i].key == entries_now[book_side(
                  last_book, s[0]
              )][j].key) begin
            distinct_ok[s] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ladder invariants
  // ---------------------------------------------------------------------------
  ladder_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) &sorted_ok);

  ladder_range :
  assert property (@(posedge clk) disable iff (!rst_n) &range_ok);

  ladder_horizon :
  assert property (@(posedge clk) disable iff (!rst_n) &horizon_ok);

  ladder_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &distinct_ok);

  // ---------------------------------------------------------------------------
  // Request rules
  // ---------------------------------------------------------------------------
  op_follows_select :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ladder_op_valid_s3 |-> $past(
      sched_ladder_sel_valid_s2
  ) && ($past(
      sched_ladder_sel_book_s2
  ) == sched_ladder_op_s3.book));

  modify_keys_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadEvent &&
    sched_ladder_op_s3.change0.valid && sched_ladder_op_s3.change1.valid |->
      sched_ladder_op_s3.change0.key != sched_ladder_op_s3.change1.key);

  change_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadEvent |->
      (!sched_ladder_op_s3.change0.valid || sched_ladder_op_s3.change0.dcount != 2'b10) &&
      (!sched_ladder_op_s3.change1.valid || sched_ladder_op_s3.change1.dcount != 2'b10));

  append_levels_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadAppend |->
      sched_ladder_op_s3.append.num_levels <= 2'd2);

  // ---------------------------------------------------------------------------
  // Pass outcome
  // ---------------------------------------------------------------------------
  result_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n) ladder_sched_result_s4.valid == $past(
      sched_ladder_op_valid_s3
  ));

  clear_empties_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 && sched_ladder_commit_s3 && sched_ladder_op_s3.kind == LadClear |=>
      ladder_sched_status[book_side(
      ladder_sched_result_s4.book, SideBid
  )].count == '0 && ladder_sched_status[book_side(
      ladder_sched_result_s4.book, SideBid
  )].horizon_inf && ladder_sched_status[book_side(
      ladder_sched_result_s4.book, SideAsk
  )].count == '0 && ladder_sched_status[book_side(
      ladder_sched_result_s4.book, SideAsk
  )].horizon_inf);

  result_status_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    ladder_sched_result_s4.valid |->
      ladder_sched_result_s4.status ==
      ladder_sched_status[book_side(
      ladder_sched_result_s4.book, ladder_sched_result_s4.side
  )]);

  result_tops_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    ladder_sched_result_s4.valid |->
      (!ladder_sched_result_s4.bid_top.valid || ladder_sched_result_s4.bid_top.level ==
       entries_now[book_side(
      ladder_sched_result_s4.book, SideBid
  )][0]) && (!ladder_sched_result_s4.ask_top.valid ||
             ladder_sched_result_s4.ask_top.level == entries_now[book_side(
      ladder_sched_result_s4.book, SideAsk
  )][0]));

  // ---------------------------------------------------------------------------
  // Ladders untouched by the pass
  // ---------------------------------------------------------------------------
  // The entry history is kept in flops here, because $stable on an element of
  // the entry array fails spuriously in Verilator 5.052.
  level_t [NumBookSides-1:0][LadderDepth-1:0] entries_past;
  logic [NumBookSides-1:0] frozen_now;
  logic [NumBookSides-1:0] frozen_past;
  logic [NumBookSides-1:0] entries_same;
  logic [NumBookSides-1:0] entries_kept;

  always_comb begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      frozen_now[bs]   = !(sched_ladder_op_valid_s3 && sched_ladder_commit_s3 &&
                           sched_ladder_op_s3.book == book_t'(bs / 2));
      entries_same[bs] = entries_now[bs] == entries_past[bs];
      entries_kept[bs] = !frozen_past[bs] || entries_same[bs];
    end
  end

  always_ff @(posedge clk) begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      if (!entries_same[bs]) begin
        entries_past[bs] <= entries_now[bs];
      end
      if (frozen_now[bs] != frozen_past[bs]) begin
        frozen_past[bs] <= frozen_now[bs];
      end
    end
  end

  entries_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) &entries_kept);

  for (genvar bs = 0; bs < NumBookSides; bs++) begin : g_side
    status_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(sched_ladder_op_valid_s3 && sched_ladder_commit_s3 &&
        sched_ladder_op_s3.book == book_t'(bs / 2)) |=>
        $stable(
        ladder_sched_status[bs]
    ));
  end

  // ---------------------------------------------------------------------------
  // Write back
  // ---------------------------------------------------------------------------
  writeback_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writeback_entries_q));

  writeback_from_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (writeback_entries_q | writeback_status_q) != '0 |-> recent_valid_q);

  writeback_recent_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_entries_q != '0 |->
      writeback_entries_q[book_side(
      recent_book_q, recent_side_q
  )]);

  writeback_recent_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    (writeback_status_q & ~(NumBookSides'(2'b11) << (2 * recent_book_q))) == '0);

endmodule

bind sdw_ladder sdw_ladder_sva u_sdw_ladder_sva (.*);
