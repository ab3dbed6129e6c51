rtl/sdw_pkg.sv
rtl/sdw_ladder_pass.sv
rtl/sdw_ladder.sv
rtl/sva/sdw_ladder_sva.sv
rtl/sva/sdw_ladder_status_sva.sv
dv/unit/ladder/tb_ladder.sv
dv/unit/ladder/ladder_model.cpp
