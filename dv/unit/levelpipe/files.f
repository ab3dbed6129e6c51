rtl/sdw_pkg.sv
rtl/sdw_ram_1r1w.sv
rtl/sdw_deep_find.sv
rtl/sdw_deep.sv
rtl/sdw_ovf.sv
rtl/sdw_sched_pkg.sv
rtl/sdw_sched_refill_ctx.sv
rtl/sdw_sched_refill.sv
rtl/sdw_sched_slide.sv
rtl/sdw_sched_wait.sv
rtl/sdw_sched_ovf_level.sv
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
rtl/sdw_sched.sv
rtl/sdw_ladder_pass.sv
rtl/sdw_ladder.sv
rtl/sva/sdw_ladder_sva.sv
rtl/sva/sdw_ladder_status_sva.sv
rtl/sva/sdw_sched_sva.sv
rtl/sva/sdw_sched_refill_sva.sv
rtl/sva/sdw_sched_refill_ctx_sva.sv
rtl/sva/sdw_sched_slide_sva.sv
rtl/sva/sdw_sched_wait_sva.sv
rtl/sva/sdw_move_ctx_sva.sv
rtl/sva/sdw_move_sva.sv
rtl/sva/sdw_deep_sva.sv
dv/unit/levelpipe/levelpipe_model.sv
dv/unit/levelpipe/tb_levelpipe.sv
