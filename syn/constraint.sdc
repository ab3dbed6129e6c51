# =============================================================================
# constraint.sdc : 400 MHz clock and port delays
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 2500

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The decoder and the signal logic run on this clock, so each neighbour keeps
# 40% of the period for its own logic at the port. The 5% minimum stands for
# the shortest neighbour path and keeps hold checked at every port.
set io_max_delay   [expr {$clk_period * 0.40}]
set io_min_delay   [expr {$clk_period * 0.05}]

# The reset is asserted asynchronously but must be released by a synchronizer
# flop on clk outside the block. The release is timed as recovery and removal
# with only that flop's budget (10%), because the tree inside the block needs
# the rest of the period.
set reset_max_delay [expr {$clk_period * 0.10}]
set reset_min_delay [expr {$clk_period * 0.05}]

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $io_max_delay    -clock clk $data_inputs
set_input_delay  -min $io_min_delay    -clock clk $data_inputs
set_input_delay  -max $reset_max_delay -clock clk [get_ports rst_n]
set_input_delay  -min $reset_min_delay -clock clk [get_ports rst_n]
set_output_delay -max $io_max_delay    -clock clk [all_outputs]
set_output_delay -min $io_min_delay    -clock clk [all_outputs]
