# =============================================================================
# refill_tail_default.eqy : refill engine, chain tail default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Every signal inside the unit is left unmatched, so the designs
# are compared at the wrapper outputs alone, from reset on.

[gold]
read_slang gold/rtl/sdw_pkg.sv gold/rtl/sdw_sched_refill_ctx.sv gold/rtl/sdw_sched_refill.sv gold/dv/formal/eqy/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv

[gate]
read_slang gate/rtl/sdw_pkg.sv gate/rtl/sdw_sched_refill_ctx.sv gate/rtl/sdw_sched_refill.sv gold/dv/formal/eqy/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv

[match *]
gold-nomatch u_refill.*
gate-nomatch u_refill.*
gold-nomatch refill_*
gate-nomatch refill_*
gold-nomatch reset_seen
gate-nomatch reset_seen

[partition *]
merge *

[strategy pdr]
use sby
xprop off
engine abc pdr
