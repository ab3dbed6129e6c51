// =============================================================================
// sdw_ladder_status_sva.sv : ladder status checks at the ladder ports
// =============================================================================

module sdw_ladder_status_sva
  import sdw_pkg::*;
(
    // The checker reads only some fields of the pass result
    // verilator lint_off UNUSEDSIGNAL
    input logic                              clk,
    input logic                              rst_n,
    input ladder_result_t                    ladder_sched_result_s4,
    input ladder_status_t [NumBookSides-1:0] ladder_sched_status
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Per book side
  // ---------------------------------------------------------------------------
  // The status of a book side is sampled in the same cycle as the result of
  // the pass that changed it, so the previous sample holds the old value. The
  // first cycle after reset has no previous sample. A pass that is not
  // committed writes nothing back, so the count rules apply to committed
  // passes only.
  logic history_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_valid <= 1'b0;
    else history_valid <= 1'b1;
  end

  for (genvar bs = 0; bs < NumBookSides; bs++) begin : g_side
    localparam book_t BookIndex = book_t'(bs / 2);
    localparam logic SideIndex = logic'(bs % 2);

    logic pass_here;
    logic commit_here;
    logic event_here;
    logic append_here;
    logic clear_here;
    ladder_status_t status_q;
    logic status_changed;
    int count_step;

    assign pass_here = ladder_sched_result_s4.valid && ladder_sched_result_s4.book == BookIndex &&
        (ladder_sched_result_s4.side == SideIndex || ladder_sched_result_s4.kind == LadClear);
    assign commit_here = pass_here && ladder_sched_result_s4.committed;
    assign event_here = commit_here && ladder_sched_result_s4.kind == LadEvent;
    assign append_here = commit_here && ladder_sched_result_s4.kind == LadAppend;
    assign clear_here = commit_here && ladder_sched_result_s4.kind == LadClear;
    assign status_changed = history_valid && ladder_sched_status[bs] != status_q;
    assign count_step = int'(ladder_sched_status[bs].count) - int'(status_q.count);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) status_q <= '0;
      else status_q <= ladder_sched_status[bs];
    end

    // Range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) ladder_sched_status[bs].count <= LadderDepth)
    else $error("book side %0d holds %0d levels", bs, ladder_sched_status[bs].count);

    // Only a pass of this book side, or a clear of its book, changes it
    a_status_owner :
    assert property (@(posedge clk) disable iff (!rst_n) status_changed |-> pass_here)
    else $error("book side %0d status changed without a pass of its own", bs);

    // An event pass applies at most two changes
    a_event_step :
    assert property (@(posedge clk) disable iff (!rst_n) history_valid && event_here |-> count_step >= -2 && count_step <= 2)
    else $error("book side %0d count moved by %0d in one event pass", bs, count_step);

    // A refill appends up to two levels and removes none
    a_append_step :
    assert property (@(posedge clk) disable iff (!rst_n) history_valid && append_here |-> count_step >= 0 && count_step <= 2)
    else $error("book side %0d count moved by %0d in one append pass", bs, count_step);

    // A clear empties both sides of its book
    a_clear_empty :
    assert property (@(posedge clk) disable iff (!rst_n) clear_here |-> ladder_sched_status[bs].count == 0)
    else $error("book side %0d holds %0d levels after a clear", bs, ladder_sched_status[bs].count);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [NumBookSides-1:0] below_visible;
  logic [NumBookSides-1:0] reserve_full;

  always_comb begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      below_visible[bs] = ladder_sched_status[bs].count < LadderVisible && !ladder_sched_status[bs].horizon_inf;
      reserve_full[bs] = ladder_sched_status[bs].count == LadderDepth;
    end
  end

  c_below_visible :
  cover property (@(posedge clk) disable iff (!rst_n) |below_visible);

  c_reserve_full :
  cover property (@(posedge clk) disable iff (!rst_n) |reserve_full);

  c_append_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      ladder_sched_result_s4.valid && ladder_sched_result_s4.kind == LadAppend &&
      ladder_sched_result_s4.append_accepted);

endmodule

bind sdw_ladder sdw_ladder_status_sva u_sdw_ladder_status_sva (.*);
