# =============================================================================
# refill_tail_default.eqy : refill engine equivalence, chain tail default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Every flop starts at zero in both designs.

[gold]
read_slang gold/rtl/sdw_pkg.sv gold/rtl/sdw_sched_refill_ctx.sv gold/rtl/sdw_sched_refill.sv gold/dv/formal/sby/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv
zinit -all

[gate]
read_slang gate/rtl/sdw_pkg.sv gate/rtl/sdw_sched_refill_ctx.sv gate/rtl/sdw_sched_refill.sv gold/dv/formal/sby/sdw_sched_refill_eqv.sv --top sdw_sched_refill_eqv
prep -flatten -top sdw_sched_refill_eqv
zinit -all

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
