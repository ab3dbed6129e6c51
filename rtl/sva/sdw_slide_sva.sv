// =============================================================================
// sdw_slide_sva.sv : overflow levels against the anchors
// =============================================================================

module sdw_slide_sva
  import sdw_pkg::*;
(
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [  OvfEntries-1:0]            ovf_valid,
    input book_side_t [  OvfEntries-1:0]            ovf_side,
    input key_t       [  OvfEntries-1:0]            ovf_key,
    input logic                                     ovf_op_valid,
    input logic       [NumBookSides-1:0]            anchor_valid,
    input key_t       [NumBookSides-1:0]            anchor_key,
    input logic       [NumBookSides-1:0]            side_busy,
    input logic       [             2:0]            start_history,
    input logic       [             3:0]            pass_history,
    input logic       [NumBookSides-1:0][OvfIdxW:0] ovf_levels
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Quiet sides
  // ---------------------------------------------------------------------------
  // A side is checked when no slide of it is pending or running and no event
  // or overflow op is in flight anywhere.
  logic [1:0] op_history_q;
  logic       quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_history_q <= '0;
    end else begin
      op_history_q <= {op_history_q[0], ovf_op_valid};
    end
  end

  assign quiet = (start_history == '0) && (pass_history == '0) && (op_history_q == '0) &&
                 !ovf_op_valid;

  // ---------------------------------------------------------------------------
  // Every overflow level lies deeper than its side's window
  // ---------------------------------------------------------------------------
  // A key less an anchor can pass the key range, but the first key past the
  // window cannot, so keys are compared with it directly
  logic [OvfEntries-1:0] entry_ok;
  logic [NumBookSides-1:0][OvfIdxW:0] side_count;
  logic [NumBookSides-1:0] count_ok;
  key_t [NumBookSides-1:0] window_past;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) window_past[s] = anchor_key[s] + key_t'(WindowKeys);
    side_count = '0;
    for (int e = 0; e < OvfEntries; e++) begin
      entry_ok[e] = !ovf_valid[e] || side_busy[ovf_side[e]] ||
                    (anchor_valid[ovf_side[e]] &&
                     ($signed(ovf_key[e]) >= $signed(window_past[ovf_side[e]])));
      if (ovf_valid[e]) side_count[ovf_side[e]] = side_count[ovf_side[e]] + 1'b1;
    end
    for (int s = 0; s < NumBookSides; s++) begin
      count_ok[s] = side_busy[s] || (side_count[s] == ovf_levels[s]);
    end
  end

  ovf_deeper_than_window :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> &entry_ok);

  ovf_level_count :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> &count_ok);

endmodule

bind sdw_top sdw_slide_sva u_sdw_slide_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ovf_valid    (u_ovf.entry_valid_q),
    .ovf_side     (u_ovf.entry_side),
    .ovf_key      (u_ovf.entry_key),
    .ovf_op_valid (sched_ovf_op_valid),
    .anchor_valid (u_sched.anchor_valid_q),
    .anchor_key   (u_sched.anchor_key_q),
    .side_busy    (sched_snap_side_busy),
    .start_history(u_sched.start_history_q),
    .pass_history (u_sched.pass_history),
    .ovf_levels   (u_sched.ovf_levels_packed)
);
