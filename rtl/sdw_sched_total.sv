// =============================================================================
// sdw_sched_total.sv : live level count per book side
// =============================================================================

module sdw_sched_total
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ladder pass, S+4
    input logic                        sched_total_valid_s4,
    input logic                        sched_total_commit_s4,
    input logic                        sched_total_clear_s4,
    input book_side_t                  sched_total_side_s4,
    input logic                  [1:0] sched_total_change_valid_s4,
    // Only the level flags of the results are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ladder_change_result_t       ladder_total_change0_s4,
    input ladder_change_result_t       ladder_total_change1_s4,
    /* verilator lint_on UNUSEDSIGNAL */

    // Store results, S+5
    input logic             sched_total_valid_s5,
    input logic             sched_total_store_a_s5,
    input logic             sched_total_swap_s5,
    input logic       [1:0] sched_total_dcount0_s5,
    input logic       [1:0] sched_total_dcount1_s5,
    input count_t           deep_total_a_count_s5,
    input logic             sched_total_ovf_here_s5,
    input logic             sched_total_ovf_first1_s5,
    input logic             sched_total_in0_s5,
    input logic             sched_total_in1_s5,
    input book_side_t       sched_total_side_s5,
    input logic             sched_total_commit_s5,
    input logic             sched_total_clear_s5,
    input logic             sched_total_late_s5,

    // Store results, S+6
    input logic             sched_total_valid_s6,
    input logic             sched_total_store_b_s6,
    input logic             sched_total_swap_s6,
    input logic       [1:0] sched_total_dcount0_s6,
    input logic       [1:0] sched_total_dcount1_s6,
    input count_t           deep_total_b_count_s6,
    input logic             sched_total_ovf_here_s6,
    input logic             sched_total_in1_s6,
    input book_side_t       sched_total_side_s6,

    // Only the level flags of the result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ovf_result_t ovf_total_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Anchors
    input logic [NumBookSides-1:0] sched_total_anchor_valid,

    output level_total_t [NumBookSides-1:0] total_sched_levels,
    output logic                            total_sched_release_s5,
    output book_side_t                      total_sched_release_side_s5
);

  typedef logic signed [2:0] delta_t;

  function automatic delta_t store_delta(input logic [1:0] dcount, input count_t count);
    if ((dcount == 2'b01) && (count == count_t'(1))) return delta_t'(1);
    if ((dcount == 2'b11) && (count == '0)) return -delta_t'(1);
    return '0;
  endfunction

  function automatic level_total_t widen(input delta_t delta);
    return {{(TotalW - 3) {delta[2]}}, delta};
  endfunction

  // Only the level flags of the result are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic delta_t ovf_delta(input ovf_result_t result);
    return delta_t'(result.created) - delta_t'(result.emptied);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  level_total_t [NumBookSides-1:0] total_q;
  delta_t                          delta_s4;
  delta_t                          delta_s5;
  delta_t                          delta_s6;
  level_total_t                    total_after_s5;

  // ---------------------------------------------------------------------------
  // Deltas per stage
  // ---------------------------------------------------------------------------
  // Each side counts its live levels from the ladder results and from the
  // store results of changes below the ladder.
  always_comb begin
    delta_s4 = '0;
    if (sched_total_valid_s4 && sched_total_commit_s4 && !sched_total_clear_s4) begin
      if (sched_total_change_valid_s4[0] && ladder_total_change0_s4.in_ladder) begin
        delta_s4 = delta_s4 + delta_t'(ladder_total_change0_s4.created) -
                   delta_t'(ladder_total_change0_s4.emptied);
      end
      if (sched_total_change_valid_s4[1] && ladder_total_change1_s4.in_ladder) begin
        delta_s4 = delta_s4 + delta_t'(ladder_total_change1_s4.created) -
                   delta_t'(ladder_total_change1_s4.emptied);
      end
    end

    delta_s5 = '0;
    if (sched_total_valid_s5 && sched_total_store_a_s5) begin
      delta_s5 = store_delta(sched_total_swap_s5 ? sched_total_dcount1_s5 : sched_total_dcount0_s5,
                             deep_total_a_count_s5);
    end
    if (sched_total_ovf_here_s5 &&
        !(sched_total_ovf_first1_s5 ? sched_total_in1_s5 : sched_total_in0_s5)) begin
      delta_s5 = delta_s5 + ovf_delta(ovf_total_result);
    end

    delta_s6 = '0;
    if (sched_total_valid_s6 && sched_total_store_b_s6) begin
      delta_s6 = store_delta(sched_total_swap_s6 ? sched_total_dcount0_s6 : sched_total_dcount1_s6,
                             deep_total_b_count_s6);
    end
    if (sched_total_ovf_here_s6 && !sched_total_in1_s6) begin
      delta_s6 = delta_s6 + ovf_delta(ovf_total_result);
    end
  end

  assign total_after_s5 = total_q[sched_total_side_s5] + widen(delta_s5);

  // ---------------------------------------------------------------------------
  // Release of an emptied side
  // ---------------------------------------------------------------------------
  // The side becomes empty with this event, so its anchor goes now. A late
  // event is a modify, which leaves a level behind.
  assign total_sched_release_s5 = sched_total_valid_s5 && sched_total_commit_s5 &&
                                !sched_total_clear_s5 && !sched_total_late_s5 &&
                                sched_total_anchor_valid[sched_total_side_s5] &&
                                (total_after_s5 == '0);
  assign total_sched_release_side_s5 = sched_total_side_s5;

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if ((sched_total_valid_s4 && (sched_total_side_s4 == book_side_t'(s))) ||
            (sched_total_valid_s5 && (sched_total_side_s5 == book_side_t'(s))) ||
            (sched_total_valid_s6 && (sched_total_side_s6 == book_side_t'(s)))) begin
          // verilog_format: off
          total_q[s] <= total_q[s] +
              widen((sched_total_valid_s4 && (sched_total_side_s4 == book_side_t'(s))) ?
                    delta_s4 : delta_t'(0)) +
              widen((sched_total_valid_s5 && (sched_total_side_s5 == book_side_t'(s))) ?
                    delta_s5 : delta_t'(0)) +
              widen((sched_total_valid_s6 && (sched_total_side_s6 == book_side_t'(s))) ?
                    delta_s6 : delta_t'(0));
          // verilog_format: on
        end
        if (sched_total_valid_s4 && sched_total_clear_s4 &&
            (sched_total_side_s4[BookSideW-1:1] == book_t'(s >> 1))) begin
          total_q[s] <= '0;
        end
      end
    end
  end

  assign total_sched_levels = total_q;

endmodule
