# =============================================================================
# paths.tcl : worst setup path of each path class
# =============================================================================

foreach lib $::env(SDW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SDW_NETLIST)
link_design $::env(SDW_TOP)
read_sdc $::env(SDW_SDC)

# -----------------------------------------------------------------------------
# Path classes
# -----------------------------------------------------------------------------
set flop_clocks [all_registers -clock_pins]
set flop_data   [all_registers -data_pins]
set inputs      [all_inputs -no_clocks]

foreach {name from to} [list \
    flop_to_flop   $flop_clocks $flop_data \
    input_to_flop  $inputs      $flop_data \
    flop_to_output $flop_clocks [all_outputs]] {
  puts "class $name"
  report_checks -path_delay max -from $from -to $to -digits 1
}
