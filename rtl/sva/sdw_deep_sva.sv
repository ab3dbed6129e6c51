// =============================================================================
// sdw_deep_sva.sv : level store port checks
// =============================================================================

module sdw_deep_sva (
    input logic clk,
    input logic rst_n,
    input logic a_level_read_s4,
    input logic b_level_read_s5,
    input logic refill_read,
    input logic [1:0] event_bank,
    input logic refill_bank,
    input logic a_write_s5,
    input logic b_valid_s6,
    input logic find_leaf_read_f1,
    input logic sched_deep_a_valid_s4,
    input logic sched_deep_a_clear_s4,
    input logic sched_deep_b_valid_s4,
    input logic sched_deep_find_valid_f0,
    input logic sched_deep_leaf_valid,
    input logic deep_sched_read_grant,
    input logic sched_deep_read_valid
);

  // ---------------------------------------------------------------------------
  // Level store ports
  // ---------------------------------------------------------------------------
  event_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_level_read_s4 && b_level_read_s5));

  event_bank_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(event_bank));

  bank_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(refill_read && event_bank[refill_bank]));

  level_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_write_s5 && b_valid_s6));

  refill_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    refill_read |-> (sched_deep_read_valid && deep_sched_read_grant));

  // ---------------------------------------------------------------------------
  // Leaf replicas
  // ---------------------------------------------------------------------------
  leaf_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    find_leaf_read_f1 |-> !((sched_deep_a_valid_s4 && !sched_deep_a_clear_s4) ||
                            sched_deep_b_valid_s4));

  // The engine reads both replicas in an odd cycle, after holding find-next
  // off in the even cycle before
  engine_leaf_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_deep_leaf_valid |-> !find_leaf_read_f1 &&
                              !((sched_deep_a_valid_s4 && !sched_deep_a_clear_s4) ||
                                sched_deep_b_valid_s4));

  search_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_deep_find_valid_f0 |=> !sched_deep_find_valid_f0);

endmodule

bind sdw_deep sdw_deep_sva u_sdw_deep_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .a_level_read_s4         (a_level_read_s4),
    .b_level_read_s5         (b_level_read_s5),
    .refill_read             (refill_read),
    .event_bank              (event_bank),
    .refill_bank             (sched_deep_read_key[0]),
    .a_write_s5              (a_write_s5),
    .b_valid_s6              (b_valid_s6),
    .find_leaf_read_f1       (find_leaf_read_f1),
    .sched_deep_a_valid_s4   (sched_deep_a_valid_s4),
    .sched_deep_a_clear_s4   (sched_deep_a_clear_s4),
    .sched_deep_b_valid_s4   (sched_deep_b_valid_s4),
    .sched_deep_find_valid_f0(sched_deep_find_valid_f0),
    .sched_deep_leaf_valid   (sched_deep_leaf_valid),
    .deep_sched_read_grant   (deep_sched_read_grant),
    .sched_deep_read_valid   (sched_deep_read_valid)
);
