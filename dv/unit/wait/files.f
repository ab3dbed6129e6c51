rtl/sdw_pkg.sv
rtl/sdw_sched_wait.sv
rtl/sva/sdw_sched_wait_sva.sv
dv/unit/wait/tb_wait.sv
