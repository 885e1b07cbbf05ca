set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# worst slack by corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# signal nets with two pins or more and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

# cells and their area, fillers and taps left out
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
close $report
