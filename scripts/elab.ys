# =============================================================================
# elab.ys : whole-design elaboration and structural checks
# =============================================================================

# Read and flatten
read_slang -f rtl/sdw.f --top sdw_top
hierarchy -check -top sdw_top
proc
flatten
opt_clean

# The RAM arrays hold millions of bits, so they stay as $mem cells. Mapping
# them to flops would take hours and check nothing the wrapper ports do not.
memory -nomap
stat

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets
check -assert

# read_slang ties an unassigned variable to x instead of leaving it
# undriven, which check does not see. The Makefile looks for those ties here.
write_rtlil build/elab/sdw_top.il
