# =============================================================================
# find_first_word.sby : find-next miter, first-word default
# =============================================================================
# Run from a folder holding the unmutated tree as gold/ and the mutated tree
# as gate/. Yosys runs two folders below it.

[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang ../../gold/rtl/sdw_pkg.sv ../../gold/rtl/sdw_deep_find.sv ../../gold/dv/formal/sby/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
setattr -set init 1'b0 w:u_find.valid_f1 w:u_find.valid_f2 w:u_find.valid_f3
zinit -all
rename sdw_deep_find_eqv gold
design -stash gold

read_slang ../../gate/rtl/sdw_pkg.sv ../../gate/rtl/sdw_deep_find.sv ../../gold/dv/formal/sby/sdw_deep_find_eqv.sv --top sdw_deep_find_eqv
prep -flatten -top sdw_deep_find_eqv
setattr -set init 1'b0 w:u_find.valid_f1 w:u_find.valid_f2 w:u_find.valid_f3
zinit -all
rename sdw_deep_find_eqv gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
