// =============================================================================
// sdw_sched_locate.sv : store location of the event changes
// =============================================================================

module sdw_sched_locate
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic       sched_locate_anchor_valid_s3,
    input key_t       sched_locate_anchor_s3,
    input key_t [1:0] sched_locate_key_s3,

    output store_loc_e locate_sched_loc0_s3,
    output store_loc_e locate_sched_loc1_s3
);

  assign locate_sched_loc0_s3 = locate(
      sched_locate_anchor_valid_s3, sched_locate_key_s3[0], sched_locate_anchor_s3
  );
  assign locate_sched_loc1_s3 = locate(
      sched_locate_anchor_valid_s3, sched_locate_key_s3[1], sched_locate_anchor_s3
  );

endmodule
