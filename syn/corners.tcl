set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# worst slack by corner, and of the paths from port to port alone
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -from [all_inputs] -to [all_outputs] -corner $corner -path_delay max]
  if {[llength $paths] == 0} {
    set ports none
  } else {
    set ports [format %.1f [get_property [lindex $paths 0] slack]]
  }
  puts $report [format "corner %s setup %.1f hold %.1f ports %s" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner] $ports]
}

# signal nets with two pins or more and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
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
close $report
