// =============================================================================
// sdw_ovf_sva.sv : overflow store order, occupancy and timing checks
// =============================================================================

// The checker samples rst_n synchronously for disable iff, which the design
// also uses as its asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_ovf_sva
  import sdw_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  sched_ovf_op_valid,
    // Only the kind, book-side and flags are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input ovf_op_t                                               sched_ovf_op,
    input ovf_result_t                                           ovf_sched_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  ovf_sched_early_error,
    input logic        [     OvfIdxW:0]                          ovf_regs_occupancy,
    input logic        [     OvfIdxW:0]                          ovf_regs_high_water,
    input logic        [OvfEntries-1:0]                          entry_valid_q,
    input logic        [OvfEntries-1:0][BookSideW+LevelBits-1:0] entry_q
);

  localparam int unsigned Entries = OvfEntries;
  localparam int unsigned OrderW = BookSideW + KeyW;
  localparam int unsigned DataW = QtyW + CountW;

  // ---------------------------------------------------------------------------
  // Array shape
  // ---------------------------------------------------------------------------
  logic              sorted_ok;
  logic              counts_ok;
  logic              seen;
  logic [OrderW-1:0] last_order;
  logic [OrderW-1:0] order;
  logic [ OvfIdxW:0] valid_count;

  always_comb begin
    sorted_ok  = 1'b1;
    counts_ok  = 1'b1;
    seen       = 1'b0;
    last_order = '0;
    for (int i = 0; i < Entries; i++) begin
      order         = entry_q[i][DataW+:OrderW];
      order[KeyW-1] = ~order[KeyW-1];
      if (entry_valid_q[i]) begin
        if (seen && !(last_order < order)) begin
          sorted_ok = 1'b0;
        end
        if (entry_q[i][CountW-1:0] == '0) begin
          counts_ok = 1'b0;
        end
        seen       = 1'b1;
        last_order = order;
      end
    end
    valid_count = (OvfIdxW + 1)'($countones(entry_valid_q));
  end

  store_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted_ok);

  store_counts_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

  // ---------------------------------------------------------------------------
  // Occupancy and high water
  // ---------------------------------------------------------------------------
  occupancy_follows_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ovf_regs_occupancy == $past(
      valid_count
  ));

  high_water_holds :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ovf_regs_high_water >= $past(
      ovf_regs_high_water
  ));

  high_water_covers :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_regs_high_water >= ovf_regs_occupancy);

  // ---------------------------------------------------------------------------
  // Result timing and fields
  // ---------------------------------------------------------------------------
  result_after_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ovf_op_valid |-> ##2 (ovf_sched_result.valid &&
                                ovf_sched_result.kind == $past(
      sched_ovf_op.kind, 2
  ) && ovf_sched_result.book_side == $past(
      sched_ovf_op.book_side, 2
  )));

  result_only_after_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_ovf_op_valid |-> ##2 !ovf_sched_result.valid);

  result_levels_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovf_sched_result.valid |->
      (ovf_sched_result.kind == OvfFind && ovf_sched_result.num_levels <= 2'd2) ||
      (ovf_sched_result.kind == OvfTake && ovf_sched_result.num_levels <= 2'd1) ||
      ovf_sched_result.num_levels == '0);

  // A full result is given only when no hole was left, and then nothing moves
  result_full_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovf_sched_result.valid && ovf_sched_result.full |->
      $past(
      &entry_valid_q
  ) && entry_valid_q == $past(
      entry_valid_q
  ));

  find_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovf_sched_result.valid && ovf_sched_result.kind == OvfFind |->
      entry_valid_q == $past(
      entry_valid_q
  ));

  // ---------------------------------------------------------------------------
  // Early error
  // ---------------------------------------------------------------------------
  // Checked for an update whose op ahead was none, a search, or an update of
  // another key that creates no level
  logic    [1:0] op_valid_q;
  ovf_op_t [1:0] op_q;
  logic          ahead_plain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= '0;
    end else begin
      op_valid_q <= {op_valid_q[0], sched_ovf_op_valid};
    end
  end

  always_ff @(posedge clk) begin
    op_q <= {op_q[0], sched_ovf_op};
  end

  assign ahead_plain = !op_valid_q[1] || (op_q[1].kind == OvfFind) ||
                       ((op_q[1].kind == OvfUpdate) && (op_q[1].dcount != 2'b01) &&
                        ((op_q[1].book_side != op_q[0].book_side) || (op_q[1].key != op_q[0].key)));

  early_error_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_q[0] && (op_q[0].kind == OvfUpdate) && ahead_plain |=>
      ovf_sched_result.valid &&
      ((ovf_sched_result.full || ovf_sched_result.qty_wrap) == $past(
      ovf_sched_early_error
  )));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_ovf sdw_ovf_sva u_sdw_ovf_sva (.*);
