// =============================================================================
// sdw_sched_overflow.sv : overflow port owners and levels per side
// =============================================================================

module sdw_sched_overflow
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event changes, S+3 and S+4
    input logic          sched_overflow_event_s3,
    input logic          sched_overflow_commit_s3,
    input logic          sched_overflow_clear_s3,
    input book_side_t    sched_overflow_side_s3,
    // Only the key and the deltas go to the store
    /* verilator lint_off UNUSEDSIGNAL */
    input level_change_t sched_overflow_change_s3,
    input logic          sched_overflow_second_s4,
    input book_side_t    sched_overflow_side_s4,
    input level_change_t sched_overflow_change_s4,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests in free cycles
    input  logic                           move_overflow_valid,
    input  ovf_op_t                        move_overflow_op,
    output logic                           overflow_move_ready,
    input  logic        [NumBookSides-1:0] sched_overflow_orphan,
    input  logic                           defer_overflow_valid,
    input  ovf_op_t                        defer_overflow_op,
    output logic                           overflow_defer_take,
    input  logic                           held_overflow_valid,
    input  book_side_t                     held_overflow_side,
    input  key_t                           held_overflow_key,
    input  qty_t                           held_overflow_qty,
    input  count_t                         held_overflow_count,
    output logic                           overflow_held_take,
    input  logic                           refill_overflow_valid,
    input  book_side_t                     refill_overflow_side,
    input  key_t                           refill_overflow_key,
    input  logic                           refill_overflow_urgent,
    output logic                           overflow_refill_grant,
    input  logic                           snap_sched_ovf_valid,
    input  book_side_t                     snap_sched_ovf_side,
    input  key_t                           snap_sched_ovf_key,
    output logic                           sched_snap_ovf_ready,
    output logic                           sched_snap_ovf_valid,
    output ovf_result_t                    sched_snap_ovf_result,

    // Overflow store
    output logic        sched_ovf_op_valid,
    output ovf_op_t     sched_ovf_op,
    input  ovf_result_t ovf_sched_result,

    // Owners and levels per side
    output ovf_owner_e                               overflow_sched_owner_s2,
    output logic       [NumBookSides-1:0][OvfIdxW:0] overflow_sched_levels,
    output logic       [NumBookSides-1:0]            overflow_sched_nonempty
);

  ovf_owner_e             owner_s0;
  ovf_owner_e             owner_s1;
  ovf_owner_e             owner_s2;
  logic       [OvfIdxW:0] ovf_levels_q[NumBookSides];

  // ---------------------------------------------------------------------------
  // Port owner
  // ---------------------------------------------------------------------------
  always_comb begin
    sched_ovf_op_valid  = 1'b0;
    sched_ovf_op        = move_overflow_op;
    owner_s0            = OwnNone;
    overflow_move_ready = 1'b0;
    // The S+3 slot of a dropped event stays idle
    if (sched_overflow_event_s3 || sched_overflow_clear_s3) begin
      sched_ovf_op_valid     = sched_overflow_clear_s3 || sched_overflow_commit_s3;
      sched_ovf_op           = '0;
      sched_ovf_op.kind      = sched_overflow_clear_s3 ? OvfClear : OvfUpdate;
      sched_ovf_op.book_side = sched_overflow_side_s3;
      sched_ovf_op.key       = sched_overflow_change_s3.key;
      sched_ovf_op.dqty      = sched_overflow_change_s3.dqty;
      sched_ovf_op.dcount    = sched_overflow_change_s3.dcount;
      if (sched_overflow_clear_s3) begin
        owner_s0 = OwnClear;
      end else if (sched_overflow_commit_s3) begin
        owner_s0 = OwnEvent0;
      end
    end else if (sched_overflow_second_s4) begin
      sched_ovf_op_valid     = 1'b1;
      sched_ovf_op           = '0;
      sched_ovf_op.kind      = OvfUpdate;
      sched_ovf_op.book_side = sched_overflow_side_s4;
      sched_ovf_op.key       = sched_overflow_change_s4.key;
      sched_ovf_op.dqty      = sched_overflow_change_s4.dqty;
      sched_ovf_op.dcount    = sched_overflow_change_s4.dcount;
      owner_s0               = OwnEvent1;
    end else if (move_overflow_valid && !refill_overflow_urgent) begin
      sched_ovf_op_valid  = 1'b1;
      overflow_move_ready = 1'b1;
      owner_s0            = OwnSlide;
      // A slide cancelled by a clear takes from an empty range instead, so
      // the engine still gets its result and the store is left alone
      if (sched_overflow_orphan[move_overflow_op.book_side]) begin
        sched_ovf_op.kind  = OvfTake;
        sched_ovf_op.limit = move_overflow_op.key;
      end
    end else if (defer_overflow_valid && !refill_overflow_urgent) begin
      sched_ovf_op_valid = 1'b1;
      sched_ovf_op       = defer_overflow_op;
      owner_s0           = OwnDefer;
    end else if (held_overflow_valid && !refill_overflow_urgent) begin
      sched_ovf_op_valid     = 1'b1;
      sched_ovf_op           = '0;
      sched_ovf_op.kind      = OvfInsert;
      sched_ovf_op.book_side = held_overflow_side;
      sched_ovf_op.key       = held_overflow_key;
      sched_ovf_op.qty       = held_overflow_qty;
      sched_ovf_op.count     = held_overflow_count;
      owner_s0               = OwnHeld;
    end else if (refill_overflow_valid) begin
      sched_ovf_op_valid     = 1'b1;
      sched_ovf_op           = '0;
      sched_ovf_op.kind      = OvfFind;
      sched_ovf_op.book_side = refill_overflow_side;
      sched_ovf_op.key       = refill_overflow_key;
      sched_ovf_op.limit     = {1'b0, {(KeyW - 1) {1'b1}}};
      owner_s0               = OwnRefill;
    end else if (snap_sched_ovf_valid) begin
      sched_ovf_op_valid     = 1'b1;
      sched_ovf_op           = '0;
      sched_ovf_op.kind      = OvfFind;
      sched_ovf_op.book_side = snap_sched_ovf_side;
      sched_ovf_op.key       = snap_sched_ovf_key;
      sched_ovf_op.limit     = {1'b0, {(KeyW - 1) {1'b1}}};
      owner_s0               = OwnSnap;
    end
  end

  assign sched_snap_ovf_ready  = snap_sched_ovf_valid && (owner_s0 == OwnSnap);
  assign overflow_refill_grant = owner_s0 == OwnRefill;
  assign overflow_held_take    = owner_s0 == OwnHeld;
  assign overflow_defer_take   = owner_s0 == OwnDefer;
  assign sched_snap_ovf_valid  = ovf_sched_result.valid && (owner_s2 == OwnSnap);
  assign sched_snap_ovf_result = ovf_sched_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_s1 <= OwnNone;
      owner_s2 <= OwnNone;
    end else begin
      owner_s1 <= owner_s0;
      owner_s2 <= owner_s1;
    end
  end

  assign overflow_sched_owner_s2 = owner_s2;

  // ---------------------------------------------------------------------------
  // Overflow levels per side
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumBookSides; s++) ovf_levels_q[s] <= '0;
    end else if (ovf_sched_result.valid) begin
      case (ovf_sched_result.kind)
        OvfUpdate, OvfInsert: begin
          ovf_levels_q[ovf_sched_result.book_side] <= ovf_levels_q[ovf_sched_result.book_side] +
              (OvfIdxW + 1)'(ovf_sched_result.created) - (OvfIdxW + 1)'(ovf_sched_result.emptied);
        end
        OvfTake: begin
          ovf_levels_q[ovf_sched_result.book_side] <= ovf_levels_q[ovf_sched_result.book_side] -
              (OvfIdxW + 1)'(ovf_sched_result.num_levels != '0);
        end
        OvfClear: begin
          ovf_levels_q[{ovf_sched_result.book_side[BookSideW-1:1], SideBid}] <= '0;
          ovf_levels_q[{ovf_sched_result.book_side[BookSideW-1:1], SideAsk}] <= '0;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      overflow_sched_nonempty[s] = ovf_levels_q[s] != '0;
      overflow_sched_levels[s]   = ovf_levels_q[s];
    end
  end

endmodule
