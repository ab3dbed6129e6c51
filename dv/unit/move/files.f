rtl/sdw_pkg.sv
rtl/sdw_sched_pkg.sv
rtl/sdw_ram_1r1w.sv
rtl/sdw_deep_find.sv
rtl/sdw_deep.sv
rtl/sdw_ovf.sv
rtl/sdw_sched_move_ctx.sv
rtl/sdw_sched_move.sv
rtl/sva/sdw_deep_sva.sv
rtl/sva/sdw_ovf_sva.sv
rtl/sva/sdw_move_ctx_sva.sv
rtl/sva/sdw_move_sva.sv
dv/unit/move/tb_move.sv
