// =============================================================================
// sdw_sched_result.sv : store results into the event record
// =============================================================================

module sdw_sched_result
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record, S+5
    input logic              sched_result_valid_s5,
    input event_done_t       sched_result_done_s5,
    input logic              sched_result_swap_s5,
    input logic              sched_result_store_a_s5,
    input logic              sched_result_store_b_s5,
    input logic              sched_result_ovf_a_s5,
    input logic              sched_result_ovf_b_s5,
    input logic              sched_result_ovf_first1_s5,
    input logic              sched_result_in0_s5,
    input logic              sched_result_in1_s5,
    input logic        [1:0] sched_result_dcount0_s5,
    input logic        [1:0] sched_result_dcount1_s5,
    input book_side_t        sched_result_side_s5,

    // Store results
    input ovf_owner_e  overflow_result_owner_s2,
    // Only the level after the change and the error flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ovf_result_t ovf_sched_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input qty_t        deep_sched_a_qty_s5,
    input count_t      deep_sched_a_count_s5,
    input logic        deep_sched_a_wrap_s5,
    input qty_t        deep_sched_b_qty_s6,
    input count_t      deep_sched_b_count_s6,
    input logic        deep_sched_b_wrap_s6,

    // Record filled in S+5
    output logic        result_sched_wrap_a_s5,
    output logic        result_sched_ovf_here_s5,
    output logic        result_sched_ovf_err_s5,
    output logic        result_sched_late_s5,
    output event_done_t result_sched_fill_s5,

    // Late record, S+6
    output logic              result_sched_valid_s6,
    output logic              result_sched_swap_s6,
    output logic              result_sched_store_b_s6,
    output logic              result_sched_in1_s6,
    output logic        [1:0] result_sched_dcount0_s6,
    output logic        [1:0] result_sched_dcount1_s6,
    output book_side_t        result_sched_side_s6,
    output logic              result_sched_wrap_b_s6,
    output logic              result_sched_ovf_here_s6,
    output logic              result_sched_ovf_err_s6,
    output event_done_t       result_sched_fill_s6,
    output book_t             result_sched_book_s6,
    output epoch_t            result_sched_epoch_s6
);

  event_done_t done_s6;
  logic        ovf_b_s6;

  // ---------------------------------------------------------------------------
  // Slot A and first overflow change, S+5
  // ---------------------------------------------------------------------------
  assign result_sched_wrap_a_s5 = sched_result_store_a_s5 && deep_sched_a_wrap_s5;
  assign result_sched_ovf_here_s5 = sched_result_valid_s5 && sched_result_ovf_a_s5 &&
                                    (overflow_result_owner_s2 == OwnEvent0);
  assign result_sched_ovf_err_s5 = result_sched_ovf_here_s5 &&
                                   (ovf_sched_result.full || ovf_sched_result.qty_wrap);
  assign result_sched_late_s5 = (sched_result_store_a_s5 && sched_result_store_b_s5) ||
                                sched_result_ovf_b_s5;

  always_comb begin
    result_sched_fill_s5 = sched_result_done_s5;
    if (sched_result_store_a_s5) begin
      if (sched_result_swap_s5) begin
        result_sched_fill_s5.change1.qty   = deep_sched_a_qty_s5;
        result_sched_fill_s5.change1.count = deep_sched_a_count_s5;
      end else begin
        result_sched_fill_s5.change0.qty   = deep_sched_a_qty_s5;
        result_sched_fill_s5.change0.count = deep_sched_a_count_s5;
      end
    end
    if (result_sched_wrap_a_s5) begin
      result_sched_fill_s5.ev.stale = 1'b1;
      result_sched_fill_s5.ev.error = ErrQtyOvf;
    end

    // A level the event creates and loses to a full store is reported gone
    if (result_sched_ovf_here_s5) begin
      if (sched_result_ovf_first1_s5) begin
        if (!sched_result_in1_s5 || ovf_sched_result.full) begin
          result_sched_fill_s5.change1.qty   = ovf_sched_result.level0.qty;
          result_sched_fill_s5.change1.count = ovf_sched_result.level0.count;
        end
      end else begin
        if (!sched_result_in0_s5 || ovf_sched_result.full) begin
          result_sched_fill_s5.change0.qty   = ovf_sched_result.level0.qty;
          result_sched_fill_s5.change0.count = ovf_sched_result.level0.count;
        end
      end
      if (ovf_sched_result.qty_wrap) begin
        result_sched_fill_s5.ev.stale = 1'b1;
        result_sched_fill_s5.ev.error = ErrQtyOvf;
      end else if (ovf_sched_result.full) begin
        result_sched_fill_s5.ev.stale = 1'b1;
        if (sched_result_done_s5.ev.error == ErrNone) begin
          result_sched_fill_s5.ev.error = ErrOvfFull;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot B and second overflow change, S+6
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_sched_valid_s6 <= 1'b0;
    end else begin
      result_sched_valid_s6 <= sched_result_valid_s5 && result_sched_late_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_result_valid_s5 && result_sched_late_s5) begin
      done_s6                 <= result_sched_fill_s5;
      result_sched_swap_s6    <= sched_result_swap_s5;
      result_sched_store_b_s6 <= sched_result_store_b_s5;
      ovf_b_s6                <= sched_result_ovf_b_s5;
      result_sched_in1_s6     <= sched_result_in1_s5;
      result_sched_dcount0_s6 <= sched_result_dcount0_s5;
      result_sched_dcount1_s6 <= sched_result_dcount1_s5;
      result_sched_side_s6    <= sched_result_side_s5;
    end
  end

  assign result_sched_wrap_b_s6 = result_sched_valid_s6 && result_sched_store_b_s6 &&
                                  deep_sched_b_wrap_s6;
  assign result_sched_ovf_here_s6 = result_sched_valid_s6 && ovf_b_s6 &&
                                    (overflow_result_owner_s2 == OwnEvent1);
  assign result_sched_ovf_err_s6 = result_sched_ovf_here_s6 &&
                                   (ovf_sched_result.full || ovf_sched_result.qty_wrap);

  always_comb begin
    result_sched_fill_s6 = done_s6;
    if (result_sched_store_b_s6) begin
      if (result_sched_swap_s6) begin
        result_sched_fill_s6.change0.qty   = deep_sched_b_qty_s6;
        result_sched_fill_s6.change0.count = deep_sched_b_count_s6;
      end else begin
        result_sched_fill_s6.change1.qty   = deep_sched_b_qty_s6;
        result_sched_fill_s6.change1.count = deep_sched_b_count_s6;
      end
    end
    if (result_sched_wrap_b_s6) begin
      result_sched_fill_s6.ev.stale = 1'b1;
      result_sched_fill_s6.ev.error = ErrQtyOvf;
    end
    if (result_sched_ovf_here_s6) begin
      if (!result_sched_in1_s6 || ovf_sched_result.full) begin
        result_sched_fill_s6.change1.qty   = ovf_sched_result.level0.qty;
        result_sched_fill_s6.change1.count = ovf_sched_result.level0.count;
      end
      if (ovf_sched_result.qty_wrap) begin
        result_sched_fill_s6.ev.stale = 1'b1;
        result_sched_fill_s6.ev.error = ErrQtyOvf;
      end else if (ovf_sched_result.full) begin
        result_sched_fill_s6.ev.stale = 1'b1;
        if (done_s6.ev.error == ErrNone) result_sched_fill_s6.ev.error = ErrOvfFull;
      end
    end
  end

  assign result_sched_book_s6  = done_s6.ev.book;
  assign result_sched_epoch_s6 = done_s6.ev.epoch;

endmodule
