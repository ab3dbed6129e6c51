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
    input  logic        move_overflow_valid,
    input  ovf_op_t     move_overflow_op,
    output logic        overflow_move_ready,
    input  logic        refill_overflow_valid,
    input  book_side_t  refill_overflow_side,
    input  key_t        refill_overflow_key,
    input  logic        refill_overflow_urgent,
    output logic        overflow_refill_grant,
    input  logic        snap_sched_ovf_valid,
    input  book_side_t  snap_sched_ovf_side,
    input  key_t        snap_sched_ovf_key,
    output logic        sched_snap_ovf_ready,
    output logic        sched_snap_ovf_valid,
    output ovf_result_t sched_snap_ovf_result,

    // Overflow store
    output logic        sched_ovf_op_valid,
    output ovf_op_t     sched_ovf_op,
    input  ovf_result_t ovf_sched_result,

    // Owners, levels and best key bound per side
    output ovf_owner_e                               overflow_sched_owner_s2,
    output logic       [NumBookSides-1:0][OvfIdxW:0] overflow_sched_levels,
    output logic       [NumBookSides-1:0]            overflow_sched_nonempty,
    output logic       [NumBookSides-1:0]            overflow_sched_best_valid,
    output key_t       [NumBookSides-1:0]            overflow_sched_best_bound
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

  // ---------------------------------------------------------------------------
  // Best overflow key bound
  // ---------------------------------------------------------------------------
  // The bound is lowered when an op that can create a level is issued, so it
  // is never above the side's best key. A refill search issued below the
  // bound returns the side's first levels and reloads it, unless a creating
  // op of the side was issued while the search was in flight.
  logic                          issue_create;
  logic                          issue_find;
  logic       [             1:0] find_flight_q;
  book_side_t [             1:0] find_side_q;
  logic       [NumBookSides-1:0] create_recent_q;
  logic       [NumBookSides-1:0] create_older_q;
  logic       [NumBookSides-1:0] best_valid_q;
  key_t       [NumBookSides-1:0] best_key_q;
  logic                          reload;
  book_side_t                    reload_side;

  assign issue_create = sched_ovf_op_valid &&
                        ((sched_ovf_op.kind == OvfInsert) ||
                         ((sched_ovf_op.kind == OvfUpdate) && (sched_ovf_op.dcount == 2'b01)));
  assign issue_find = (owner_s0 == OwnRefill) && (!best_valid_q[refill_overflow_side] || ($signed(
      refill_overflow_key
  ) < $signed(
      best_key_q[refill_overflow_side]
  )));
  assign reload_side = find_side_q[1];
  assign reload = find_flight_q[1] && ovf_sched_result.valid && (owner_s2 == OwnRefill) &&
                  !create_recent_q[reload_side] && !create_older_q[reload_side];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_flight_q   <= '0;
      create_recent_q <= '0;
      create_older_q  <= '0;
    end else begin
      find_flight_q   <= {find_flight_q[0], issue_find};
      create_older_q  <= create_recent_q;
      create_recent_q <= '0;
      if (issue_create) create_recent_q[sched_ovf_op.book_side] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_find) find_side_q[0] <= refill_overflow_side;
    if (find_flight_q[0]) find_side_q[1] <= find_side_q[0];
  end

  logic [NumBookSides-1:0] best_valid_d;
  key_t [NumBookSides-1:0] best_key_d;

  always_comb begin
    best_valid_d = best_valid_q;
    best_key_d   = best_key_q;
    if (reload) begin
      best_valid_d[reload_side] = ovf_sched_result.num_levels != '0;
      best_key_d[reload_side]   = ovf_sched_result.level0.key;
    end
    if (issue_create && (!best_valid_d[sched_ovf_op.book_side] || ($signed(
            sched_ovf_op.key
        ) < $signed(
            best_key_d[sched_ovf_op.book_side]
        )))) begin
      best_valid_d[sched_ovf_op.book_side] = 1'b1;
      best_key_d[sched_ovf_op.book_side]   = sched_ovf_op.key;
    end
    if (sched_ovf_op_valid && (sched_ovf_op.kind == OvfClear)) begin
      best_valid_d[{sched_ovf_op.book_side[BookSideW-1:1], SideBid}] = 1'b0;
      best_valid_d[{sched_ovf_op.book_side[BookSideW-1:1], SideAsk}] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= '0;
      best_key_q   <= '0;
    end else begin
      best_valid_q <= best_valid_d;
      best_key_q   <= best_key_d;
    end
  end

  assign overflow_sched_best_valid = best_valid_q;
  assign overflow_sched_best_bound = best_key_q;

endmodule
