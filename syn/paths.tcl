# =============================================================================
# paths.tcl : worst setup slack per path group after synthesis
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# -----------------------------------------------------------------------------
# Endpoint sets
# -----------------------------------------------------------------------------
set macro_cells {}
set flop_cells  {}
foreach cell [get_cells -hierarchical *] {
  if {[string match "fake*" [get_property [get_lib_cells -of_objects $cell] name]]} {
    lappend macro_cells $cell
    set is_macro([get_full_name $cell]) 1
  }
}
foreach cell [all_registers -cells] {
  if {![info exists is_macro([get_full_name $cell])]} {
    lappend flop_cells $cell
  }
}

set flop_data_pins {}
foreach pin [all_registers -data_pins] {
  if {![info exists is_macro([get_full_name [get_cells -of_objects $pin]])]} {
    lappend flop_data_pins $pin
  }
}
set macro_input_pins {}
foreach cell $macro_cells {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend macro_input_pins $pin
  }
}

# -----------------------------------------------------------------------------
# Worst path of each group
# -----------------------------------------------------------------------------
# Macro pins are not buffered by synthesis, so those groups read far worse
# than they will after placement and are reported apart.
proc report_group {name from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts "group $name none"
    return
  }
  set ends [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
  if {[llength $ends] == 0} {
    puts "group $name none"
    return
  }
  # One path comes back per path group, and the recovery checks of the reset
  # form a group of their own, so the worst of them is taken.
  set worst [lindex $ends 0]
  foreach path $ends {
    if {[get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end   [get_full_name [get_property $worst endpoint]]
  puts [format "group %s %.1f %s %s" $name $slack $start $end]
}

# Flop-to-flop endpoints under the margin kept for wires, worst first
set margin     250.0
set list_limit 40

proc report_margin {from to margin limit} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts "margin flop_to_flop 0 limit $limit"
    return
  }
  set found [find_timing_paths -from $from -to $to -path_delay max -sort_by_slack \
    -slack_max $margin -group_path_count $limit -endpoint_path_count 1]
  set rows {}
  foreach path $found {
    lappend rows [list [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  set rows [lsort -real -index 0 $rows]
  puts "margin flop_to_flop [llength $rows] limit $limit"
  foreach row $rows {
    puts [format "under %.1f %s %s" {*}$row]
  }
}

set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

report_group flop_to_flop   $flop_cells  $flop_data_pins
report_group input_to_flop  $inputs      $flop_data_pins
report_group flop_to_output $flop_cells  $outputs
report_group into_macro     [concat $flop_cells $inputs] $macro_input_pins
report_group out_of_macro   $macro_cells [concat $flop_data_pins $outputs]
report_margin $flop_cells $flop_data_pins $margin $list_limit
puts "paths done"
