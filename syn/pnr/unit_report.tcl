# WORST SLACK PER CORNER
foreach corner {WC BC} {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -format slack_only \
      > $::env(REPORTS_DIR)/unit_${check}_${corner}.rpt
  }
}

# CELLS, AREA AND ROUTING
# Fill, tap and other physical-only cells are left out of the count. A signal
# net with two or more pins and no wire counts as unrouted.
set block [ord::get_db_block]
set cells 0
set area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set area [expr {$area / double($dbu) / $dbu}]

set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set handle [open $::env(REPORTS_DIR)/unit_design.rpt w]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "area %.1f" $area]
puts $handle "nets $nets"
puts $handle "unrouted $unrouted"
close $handle
