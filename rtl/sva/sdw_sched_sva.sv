// =============================================================================
// sdw_sched_sva.sv : level pipeline pass and record checks
// =============================================================================

module sdw_sched_sva
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned MaxPerSide  = 4,
    parameter int unsigned HeldEntries = 16
) (
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic                         clk,
    input logic                         rst_n,
    input logic                         phase_odd_q,
    input logic                         ordtab_sched_valid_s3,
    input logic                         sched_ladder_sel_valid_s2,
    input logic                         sched_ladder_op_valid_s3,
    input ladder_op_t                   sched_ladder_op_s3,
    input logic                         refill_sel_valid,
    input logic                         refill_op_valid,
    input logic                         valid_s5,
    input logic                         late_s5,
    input logic                         valid_s6,
    input logic                         park_valid,
    input logic                         sched_egress_valid_s6,
    input logic                         ingress_sched_start_s0,
    input logic       [   NumBooks-1:0] sched_ingress_block,
    input book_t                        ingress_sched_book_s0,
    input logic       [            1:0] held_write,
    input logic       [            1:0] held_in_ladder,
    input logic       [            1:0] held_needed,
    input logic       [            1:0] held_found,
    input logic       [HeldEntries-1:0] held_valid,
    input logic       [HeldEntries-1:0] held_load,
    input logic       [HeldEntries-1:0] held_enabled,
    input logic       [HeldEntries-1:0] held_ready,
    input logic                         engine_idle,
    input logic                         park_push,
    input logic       [            4:0] park_fill,
    input logic                         sched_deep_find_valid_f0,
    input logic       [NumContexts-1:0] refill_active,
    input logic       [NumContexts-1:0] refill_head,
    input book_side_t [NumContexts-1:0] refill_side
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Ladder passes
  // ---------------------------------------------------------------------------
  event_pass_odd :
  assert property (@(posedge clk) disable iff (!rst_n) ordtab_sched_valid_s3 |-> phase_odd_q);

  append_pass_even :
  assert property (@(posedge clk) disable iff (!rst_n) refill_op_valid |-> !phase_odd_q);

  one_pass_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(ordtab_sched_valid_s3 && refill_op_valid));

  pass_kind_matches_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ladder_op_valid_s3 |->
      (phase_odd_q ? (sched_ladder_op_s3.kind inside {LadEvent, LadClear}) :
                     (sched_ladder_op_s3.kind == LadAppend)));

  append_follows_select :
  assert property (@(posedge clk) disable iff (!rst_n) refill_op_valid |-> $past(
      refill_sel_valid && phase_odd_q
  ));

  search_even :
  assert property (@(posedge clk) disable iff (!rst_n) sched_deep_find_valid_f0 |-> !phase_odd_q);

  // ---------------------------------------------------------------------------
  // Refills in flight per book-side
  // ---------------------------------------------------------------------------
  logic        [NumBookSides-1:0] side_count_ok;
  logic        [NumBookSides-1:0] side_head_ok;
  int unsigned                    side_count    [NumBookSides];
  int unsigned                    side_heads    [NumBookSides];

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_count[s] = 0;
      side_heads[s] = 0;
      for (int i = 0; i < NumContexts; i++) begin
        if (refill_active[i] && (refill_side[i] == book_side_t'(s))) begin
          side_count[s] = side_count[s] + 1;
          if (refill_head[i]) side_heads[s] = side_heads[s] + 1;
        end
      end
      side_count_ok[s] = side_count[s] <= MaxPerSide;
      side_head_ok[s]  = side_heads[s] <= 1;
    end
  end

  refill_chain_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &side_count_ok);

  one_refill_head_per_side :
  assert property (@(posedge clk) disable iff (!rst_n) &side_head_ok);

  // ---------------------------------------------------------------------------
  // One done bundle per event
  // ---------------------------------------------------------------------------
  logic [4:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 5'(ordtab_sched_valid_s3) - 5'(sched_egress_valid_s6);
    end
  end

  done_after_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_egress_valid_s6 |-> (outstanding_q != '0));

  // Parked records add to the three in the pipeline
  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 5'd19);

  record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) ordtab_sched_valid_s3 |-> ##2 valid_s5);

  late_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s5 && late_s5) |=> valid_s6);

  late_record_next :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 |-> park_valid);

  // ---------------------------------------------------------------------------
  // Slides
  // ---------------------------------------------------------------------------
  no_start_of_blocked_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_sched_start_s0 |-> !sched_ingress_block[ingress_sched_book_s0]);

  held_write_in_ladder :
  assert property (@(posedge clk) disable iff (!rst_n) &(~held_write | held_in_ladder));

  held_buffer_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) &(~held_needed | held_found));

  // ---------------------------------------------------------------------------
  // Held-write wait bound
  // ---------------------------------------------------------------------------
  // An entry whose key has a store under its side's anchor leaves the buffer
  // within HeldWaitMax cycles in which its side may drain and no slide
  // context moves levels. The engine keeps priority on slot B and on the
  // overflow port, so cycles of a move do not count.
  localparam int unsigned HeldWaitMax = 64;
  localparam int unsigned AgeW = $clog2(HeldWaitMax + 2);

  logic [HeldEntries-1:0][AgeW-1:0] held_age_q;
  logic [HeldEntries-1:0]           held_age_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_age_q <= '0;
    end else begin
      for (int e = 0; e < HeldEntries; e++) begin
        if (!held_valid[e] || held_load[e]) begin
          held_age_q[e] <= '0;
        end else if (held_enabled[e] && engine_idle && held_ready[e] &&
                     (held_age_q[e] != AgeW'(HeldWaitMax + 1))) begin
          held_age_q[e] <= held_age_q[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < HeldEntries; e++) begin
      held_age_ok[e] = !held_valid[e] || (held_age_q[e] <= AgeW'(HeldWaitMax));
    end
  end

  held_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &held_age_ok);

  park_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> (park_fill < 5'd16));


endmodule

bind sdw_sched sdw_sched_sva #(
    .NumContexts(NumContexts),
    .HeldEntries(HeldEntries)
) u_sdw_sched_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .phase_odd_q              (phase_odd_q),
    .ordtab_sched_valid_s3    (ordtab_sched_valid_s3),
    .sched_ladder_sel_valid_s2(sched_ladder_sel_valid_s2),
    .sched_ladder_op_valid_s3 (sched_ladder_op_valid_s3),
    .sched_ladder_op_s3       (sched_ladder_op_s3),
    .refill_sel_valid         (refill_sel_valid),
    .refill_op_valid          (refill_op_valid),
    .valid_s5                 (valid_s5),
    .late_s5                  (late_s5),
    .valid_s6                 (valid_s6),
    .park_valid               (park_valid),
    .sched_egress_valid_s6    (sched_egress_valid_s6),
    .ingress_sched_start_s0   (ingress_sched_start_s0),
    .sched_ingress_block      (sched_ingress_block),
    .ingress_sched_book_s0    (ingress_sched_book_s0),
    .held_write               ({valid_s4 && held1_s4, valid_s4 && held0_s4}),
    .held_in_ladder           ({result_s4.change1.in_ladder, result_s4.change0.in_ladder}),
    .held_needed              (u_held.new_needed),
    .held_found               (u_held.new_found),
    .held_valid               (u_held.entry_valid_q),
    .held_load                (u_held.load),
    .held_enabled             (u_held.entry_enabled),
    .held_ready               (u_held.drainable_q | u_held.spillable_q | u_held.droppable_q),
    .engine_idle              (!(|side_moving)),
    .park_push                (u_park.push),
    .park_fill                (u_park.fill_q),
    .sched_deep_find_valid_f0 (sched_deep_find_valid_f0),
    .refill_active            (u_refill.ctx_active),
    .refill_head              (u_refill.head_flags),
    .refill_side              (u_refill.side_flags)
);
