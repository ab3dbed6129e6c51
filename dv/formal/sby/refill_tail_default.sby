# =============================================================================
# refill_tail_default.sby : refill engine miter, chain tail default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Yosys runs two folders below it.

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang ../../gold/rtl/sdw_pkg.sv ../../gold/rtl/sdw_sched_refill_ctx.sv ../../gold/rtl/sdw_sched_refill.sv ../../gold/dv/formal/sby/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv
zinit -all
rename sdw_sched_refill_eqv gold
design -stash gold

read_slang ../../gate/rtl/sdw_pkg.sv ../../gate/rtl/sdw_sched_refill_ctx.sv ../../gate/rtl/sdw_sched_refill.sv ../../gold/dv/formal/sby/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv
zinit -all
rename sdw_sched_refill_eqv gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
