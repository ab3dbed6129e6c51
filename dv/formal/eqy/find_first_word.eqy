# =============================================================================
# find_first_word.eqy : find-next, first-word default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Every signal inside the unit is left unmatched, so the designs
# are compared at the wrapper outputs alone, from reset on.

[gold]
read_slang gold/rtl/sdw_pkg.sv gold/rtl/sdw_deep_find.sv gold/dv/formal/eqy/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv

[gate]
read_slang gate/rtl/sdw_pkg.sv gate/rtl/sdw_deep_find.sv gold/dv/formal/eqy/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv

[match *]
gold-nomatch u_find.*
gate-nomatch u_find.*
gold-nomatch leaf_*
gate-nomatch leaf_*
gold-nomatch found_*
gate-nomatch found_*
gold-nomatch reset_seen
gate-nomatch reset_seen

[partition *]
merge *

[strategy pdr]
use sby
xprop off
engine abc pdr
