// =============================================================================
// sdw_sched_locate.sv : store location of the event changes
// =============================================================================

module sdw_sched_locate
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    // Event in S+3
    input logic             sched_locate_anchor_valid_s3,
    input key_t             sched_locate_anchor_s3,
    input book_side_t       sched_locate_side_s3,
    input key_t       [1:0] sched_locate_key_s3,
    input logic       [1:0] defer_locate_hit_s3,
    input logic       [1:0] held_locate_hit_s3,

    // Slides
    input logic [NumBookSides-1:0] move_locate_busy,
    input logic [NumBookSides-1:0] slide_locate_plan_void,
    input key_t [NumBookSides-1:0] slide_locate_plan_key,
    input logic [NumBookSides-1:0] sched_locate_orphan,

    output store_loc_e       locate_sched_loc0_s3,
    output store_loc_e       locate_sched_loc1_s3,
    output logic       [1:0] locate_sched_moving_s3,
    output logic       [1:0] locate_sched_ovf_copy_s3
);

  // ---------------------------------------------------------------------------
  // Location under the anchor
  // ---------------------------------------------------------------------------
  // A change deeper than the window whose level still waits as a held write
  // updates that held write, because the overflow store has no entry for it
  // yet.
  store_loc_e place0_s3;
  store_loc_e place1_s3;

  assign place0_s3 = locate(
      sched_locate_anchor_valid_s3, sched_locate_key_s3[0], sched_locate_anchor_s3
  );
  assign place1_s3 = locate(
      sched_locate_anchor_valid_s3, sched_locate_key_s3[1], sched_locate_anchor_s3
  );

  // ---------------------------------------------------------------------------
  // Location under the plan
  // ---------------------------------------------------------------------------
  // A side handed to the move engine is placed against its plan as well. A
  // change whose store differs under the two is moving, and so is a change of
  // a key already deferred. Neither takes a store slot or the overflow port.
  logic       sliding_s3;
  key_t       plan_s3;
  store_loc_e planned0_s3;
  store_loc_e planned1_s3;

  assign sliding_s3 = move_locate_busy[sched_locate_side_s3] &&
                      !slide_locate_plan_void[sched_locate_side_s3] &&
                      sched_locate_anchor_valid_s3 && !sched_locate_orphan[sched_locate_side_s3];
  assign plan_s3 = slide_locate_plan_key[sched_locate_side_s3];
  assign planned0_s3 = locate(1'b1, sched_locate_key_s3[0], plan_s3);
  assign planned1_s3 = locate(1'b1, sched_locate_key_s3[1], plan_s3);
  assign locate_sched_moving_s3[0] = sliding_s3 && (planned0_s3 != place0_s3);
  assign locate_sched_moving_s3[1] = sliding_s3 && (planned1_s3 != place1_s3);
  // A key better than the window under either anchor has no stored copy
  assign locate_sched_ovf_copy_s3 = {
    ((planned1_s3 == LocOvf) && (place1_s3 != LocHeld)) ||
    ((place1_s3 == LocOvf) && (planned1_s3 != LocHeld)),
    ((planned0_s3 == LocOvf) && (place0_s3 != LocHeld)) ||
    ((place0_s3 == LocOvf) && (planned0_s3 != LocHeld))
  };

  // ---------------------------------------------------------------------------
  // Final location
  // ---------------------------------------------------------------------------
  // A change of a key whose held write still waits goes to that held write,
  // or is deferred behind it when the ladder cannot give its level
  always_comb begin
    locate_sched_loc0_s3 = place0_s3;
    locate_sched_loc1_s3 = place1_s3;
    if (locate_sched_moving_s3[0] || defer_locate_hit_s3[0] || held_locate_hit_s3[0]) begin
      locate_sched_loc0_s3 = LocHeld;
    end
    if (locate_sched_moving_s3[1] || defer_locate_hit_s3[1] || held_locate_hit_s3[1]) begin
      locate_sched_loc1_s3 = LocHeld;
    end
  end

endmodule
