// =============================================================================
// sdw_sched_slots.sv : level store slots A and B in S+4
// =============================================================================

module sdw_sched_slots
  import sdw_pkg::*;
(
    input logic sched_slots_phase_odd,

    // Event changes, S+4
    input logic                  sched_slots_valid_s4,
    input logic                  sched_slots_clear_s4,
    input book_side_t            sched_slots_side_s4,
    input level_change_t         sched_slots_change0_s4,
    input level_change_t         sched_slots_change1_s4,
    // Only the level after the change is read
    /* verilator lint_off UNUSEDSIGNAL */
    input ladder_change_result_t ladder_slots_change0_s4,
    input ladder_change_result_t ladder_slots_change1_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  sched_slots_swap_s4,
    input logic                  sched_slots_deep0_s4,
    input logic                  sched_slots_deep1_s4,
    input logic                  sched_slots_store0_s4,
    input logic                  sched_slots_store1_s4,
    input logic                  sched_slots_event_b_s4,

    // Slide engine writes in even cycles the events leave
    input  logic       move_slots_write_valid,
    input  book_side_t move_slots_write_side,
    input  key_t       move_slots_write_key,
    input  qty_t       move_slots_write_qty,
    input  count_t     move_slots_write_count,
    output logic       slots_move_write_take,

    // Level store, slot A
    output logic          sched_deep_a_valid_s4,
    output logic          sched_deep_a_clear_s4,
    output book_side_t    sched_deep_a_side_s4,
    output level_change_t sched_deep_a_change_s4,
    output logic          sched_deep_a_store_s4,
    output qty_t          sched_deep_a_qty_s4,
    output count_t        sched_deep_a_count_s4,

    // Level store, slot B
    output logic          sched_deep_b_valid_s4,
    output book_side_t    sched_deep_b_side_s4,
    output level_change_t sched_deep_b_change_s4,
    output logic          sched_deep_b_store_s4,
    output qty_t          sched_deep_b_qty_s4,
    output count_t        sched_deep_b_count_s4
);

  assign slots_move_write_take = move_slots_write_valid && !sched_slots_phase_odd &&
                                 !sched_slots_event_b_s4;

  // ---------------------------------------------------------------------------
  // Slot accesses
  // ---------------------------------------------------------------------------
  always_comb begin
    sched_deep_a_valid_s4 = sched_slots_valid_s4 &&
                            (sched_slots_clear_s4 ||
                             (sched_slots_swap_s4 ? sched_slots_deep1_s4 : sched_slots_deep0_s4));
    sched_deep_a_clear_s4 = sched_slots_clear_s4;
    sched_deep_a_side_s4 = sched_slots_side_s4;
    sched_deep_a_change_s4 = sched_slots_swap_s4 ? sched_slots_change1_s4 : sched_slots_change0_s4;
    sched_deep_a_store_s4 = sched_slots_swap_s4 ? sched_slots_store1_s4 : sched_slots_store0_s4;
    sched_deep_a_qty_s4 = sched_slots_swap_s4 ? ladder_slots_change1_s4.qty :
                                                ladder_slots_change0_s4.qty;
    sched_deep_a_count_s4 = sched_slots_swap_s4 ? ladder_slots_change1_s4.count :
                                                  ladder_slots_change0_s4.count;

    sched_deep_b_valid_s4 = sched_slots_event_b_s4 || slots_move_write_take;
    sched_deep_b_side_s4 = sched_slots_side_s4;
    sched_deep_b_change_s4 = sched_slots_swap_s4 ? sched_slots_change0_s4 : sched_slots_change1_s4;
    sched_deep_b_store_s4 = sched_slots_swap_s4 ? sched_slots_store0_s4 : sched_slots_store1_s4;
    sched_deep_b_qty_s4 = sched_slots_swap_s4 ? ladder_slots_change0_s4.qty :
                                                ladder_slots_change1_s4.qty;
    sched_deep_b_count_s4 = sched_slots_swap_s4 ? ladder_slots_change0_s4.count :
                                                  ladder_slots_change1_s4.count;

    // An engine write is an absolute level and needs no read
    if (!sched_slots_event_b_s4) begin
      sched_deep_b_side_s4 = move_slots_write_side;
      sched_deep_b_change_s4 = '{
          valid: 1'b1,
          key: move_slots_write_key,
          dqty: '0,
          dcount: 2'b00
      };
      sched_deep_b_store_s4 = 1'b0;
      sched_deep_b_qty_s4 = move_slots_write_qty;
      sched_deep_b_count_s4 = move_slots_write_count;
    end
  end

endmodule
