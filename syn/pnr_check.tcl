# =============================================================================
# pnr_check.tcl : sign-off checks of one finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
set failures {}
set figures  {}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE"} {
    incr cells
  } elseif {$type eq "BLOCK"} {
    incr macros
  }
}
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
lappend figures [format "cells %d" $cells]
lappend figures [format "macros %d" $macros]
lappend figures [format "die %.1f x %.1f um" \
  [expr {([$die xMax] - [$die xMin]) / double($dbu)}] \
  [expr {([$die yMax] - [$die yMin]) / double($dbu)}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins must carry a routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend figures "unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  lappend figures "router drc missing"
  lappend failures "no router DRC report"
} else {
  set channel [open $drc_report]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  lappend figures "router drc $violations"
  if {$violations > 0} {
    lappend failures "router DRC violations"
  }
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
if {![file exists $spef]} {
  lappend figures "parasitics missing"
  lappend failures "no extracted parasitics"
} else {
  read_spef $spef
}

foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -corner $corner]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      lappend figures "$check $corner missing"
      lappend failures "no $check slack at $corner"
      continue
    }
    lappend figures [format "%s %s %.1f ps" $check $corner [expr {$slack * [sta::unit_scale time] * 1e12}]]
    if {$slack < 0} {
      lappend failures "negative $check slack at $corner"
    }
  }
}

# Worst setup path at the slow corner
report_checks -path_delay max -corner WC -group_path_count 1 -format full_clock_expanded \
  -fields {fanout capacitance slew} -digits 1

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {[llength $failures] == 0} {
  lappend figures "verdict pass"
} else {
  lappend figures "verdict fail: [join $failures {, }]"
}

puts "summary"
puts [join $figures \n]
