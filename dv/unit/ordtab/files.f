rtl/sdw_pkg.sv
rtl/sdw_ram_1rw.sv
rtl/sdw_ordtab_stash.sv
rtl/sdw_ordtab_scrub.sv
rtl/sdw_ordtab.sv
rtl/sva/sdw_ordtab_sva.sv
dv/unit/ordtab/tb_ordtab.sv
dv/unit/ordtab/ordtab_model.cpp
