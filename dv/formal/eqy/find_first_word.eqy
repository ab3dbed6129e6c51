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

# Second-word read path, which the mutant changes in cycles whose result
# masks it, so it is proved as one sequential partition
[match *]
gold-nomatch u_find.next_below_f0
gold-nomatch u_find.next_inside_f0
gold-nomatch u_find.next_rel_f0
gold-nomatch u_find.next_rel_f1
gold-nomatch u_find.next_valid_f1
gold-nomatch u_find.read_rel_f1
gold-nomatch u_find.read_rel_f2
gold-nomatch u_find.read_rel_f3
gold-nomatch u_find.read_valid_f1
gold-nomatch u_find.read_word_f1
gold-nomatch u_find.read_beyond_f1
gold-nomatch u_find.find_leaf_addr1_f1
gold-nomatch u_find.leaf_find_data1_f2
gold-nomatch u_find.gate1_f2
gold-nomatch u_find.next_bits_f2
gold-nomatch u_find.next_hits_f2
gold-nomatch u_find.next_hits_f3
gold-nomatch u_find.next_num_f3
gold-nomatch leaf_addr1_f1
gold-nomatch leaf_data1_f2

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
