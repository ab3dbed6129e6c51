+incdir+dv/tb
dv/tb/sdw_tb_pkg.sv
dv/tb/tb_top.sv
