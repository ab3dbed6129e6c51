rtl/sdw_pkg.sv
rtl/sdw_deep_find.sv
dv/unit/deepfind/deepfind_model.sv
dv/unit/deepfind/tb_deepfind.sv
