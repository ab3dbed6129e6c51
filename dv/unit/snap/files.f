rtl/sdw_pkg.sv
rtl/sdw_fifo.sv
rtl/sdw_snap_queue.sv
rtl/sdw_snap.sv
rtl/sdw_egress.sv
rtl/sva/sdw_fifo_sva.sv
rtl/sva/sdw_snap_sva.sv
rtl/sva/sdw_snap_queue_sva.sv
rtl/sva/sdw_egress_sva.sv
dv/unit/snap/tb_snap.sv
