// =============================================================================
// sdw.f : shipped RTL, package first
// =============================================================================
rtl/sdw_pkg.sv
rtl/sdw_ram_1rw.sv
rtl/sdw_ram_1r1w.sv
rtl/sdw_fifo.sv
rtl/sdw_ingress_hold.sv
rtl/sdw_ingress.sv
rtl/sdw_ordtab_stash.sv
rtl/sdw_ordtab_scrub.sv
rtl/sdw_ordtab.sv
rtl/sdw_ladder_pass.sv
rtl/sdw_ladder.sv
rtl/sdw_deep_find.sv
rtl/sdw_deep.sv
rtl/sdw_ovf.sv
rtl/sdw_sched_pkg.sv
rtl/sdw_sched_refill_ctx.sv
rtl/sdw_sched_refill.sv
rtl/sdw_sched_slide.sv
rtl/sdw_sched_wait.sv
rtl/sdw_sched_move_ctx.sv
rtl/sdw_sched_move.sv
rtl/sdw_sched_overflow.sv
rtl/sdw_sched_total.sv
rtl/sdw_sched_anchor.sv
rtl/sdw_sched_stale.sv
rtl/sdw_sched_search.sv
rtl/sdw_sched_result.sv
rtl/sdw_sched_locate.sv
rtl/sdw_sched_slots.sv
rtl/sdw_sched_ovf_level.sv
rtl/sdw_sched.sv
rtl/sdw_snap_queue.sv
rtl/sdw_snap.sv
rtl/sdw_egress.sv
rtl/sdw_regs.sv
rtl/sdw_top.sv
