// =============================================================================
// sdw_sva.f : bound checkers, read after sdw.f
// =============================================================================
rtl/sva/sdw_fifo_sva.sv
rtl/sva/sdw_ingress_sva.sv
rtl/sva/sdw_ordtab_sva.sv
rtl/sva/sdw_ladder_sva.sv
rtl/sva/sdw_ladder_status_sva.sv
rtl/sva/sdw_deep_sva.sv
rtl/sva/sdw_sched_sva.sv
rtl/sva/sdw_sched_refill_sva.sv
rtl/sva/sdw_sched_refill_ctx_sva.sv
rtl/sva/sdw_ovf_sva.sv
rtl/sva/sdw_snap_sva.sv
rtl/sva/sdw_snap_queue_sva.sv
rtl/sva/sdw_egress_sva.sv
rtl/sva/sdw_regs_sva.sv
rtl/sva/sdw_slide_sva.sv
rtl/sva/sdw_sched_slide_sva.sv
rtl/sva/sdw_move_ctx_sva.sv
rtl/sva/sdw_move_sva.sv
rtl/sva/sdw_sched_wait_sva.sv
rtl/sva/sdw_sched_ovf_level_sva.sv
