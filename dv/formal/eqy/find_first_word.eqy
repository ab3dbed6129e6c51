# =============================================================================
# find_first_word.eqy : find-next equivalence, first-word default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Every flop starts at zero in both designs.

[gold]
read_slang gold/rtl/sdw_pkg.sv gold/rtl/sdw_deep_find.sv gold/dv/formal/sby/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
zinit -all

[gate]
read_slang gate/rtl/sdw_pkg.sv gate/rtl/sdw_deep_find.sv gold/dv/formal/sby/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
zinit -all

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
