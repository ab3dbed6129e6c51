rtl/sdw_pkg.sv
rtl/sdw_ingress_hold.sv
rtl/sdw_ingress.sv
rtl/sva/sdw_ingress_sva.sv
dv/unit/ingress/tb_ingress.sv
