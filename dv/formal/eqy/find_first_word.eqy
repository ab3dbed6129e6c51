# =============================================================================
# find_first_word.eqy : find-next, first-word default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Every signal inside the unit is left unmatched, so the designs
# are compared at the wrapper outputs alone.
#
# The valid flops start at zero, as a reset leaves them. A result leaves the
# pipeline 3 cycles after its request and depends on nothing older, so the
# proof is an induction over 4 cycles.

[gold]
read_slang gold/rtl/sdw_pkg.sv gold/rtl/sdw_deep_find.sv gold/dv/formal/eqy/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
setattr -set init 1'b0 w:u_find.valid_f1 w:u_find.valid_f2 w:u_find.valid_f3

[gate]
read_slang gate/rtl/sdw_pkg.sv gate/rtl/sdw_deep_find.sv gold/dv/formal/eqy/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
setattr -set init 1'b0 w:u_find.valid_f1 w:u_find.valid_f2 w:u_find.valid_f3

[match *]
gold-nomatch u_find.*
gate-nomatch u_find.*
gold-nomatch leaf_*
gate-nomatch leaf_*
gold-nomatch found_*
gate-nomatch found_*

[partition *]
merge *

[strategy induction]
use sby
xprop off
engine smtbmc yices
depth 4
