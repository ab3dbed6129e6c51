rtl/sdw_pkg.sv
rtl/sdw_sched_ovf_level.sv
rtl/sva/sdw_sched_ovf_level_sva.sv
dv/unit/ovflevel/tb_ovf_level.sv
