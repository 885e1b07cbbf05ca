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

# crossings between TCK and the engine clock, under their maximum delay
if {[llength [get_clocks -quiet tck_i]] == 0} {
  puts $report "crossing none"
} else {
  set engine [get_clocks {clk_i clk_v}]
  set crossings [list tck_to_clk [get_clocks tck_i] $engine clk_to_tck $engine [get_clocks tck_i]]
  set details $::env(REPORTS_DIR)/6_crossings.rpt
  file delete -force $details
  foreach corner $::env(CORNERS) {
    foreach {name from to} $crossings {
      set paths [find_timing_paths -from $from -to $to -corner $corner -path_delay max \
        -group_path_count 100000 -endpoint_path_count 1]
      set worst none
      set worst_path {}
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
          set worst_path $path
        }
      }
      if {$worst eq "none"} {
        puts $report [format "crossing %s %s slack none endpoints 0" $corner $name]
        continue
      }
      puts $report [format "crossing %s %s slack %.1f endpoints %d from %s to %s" $corner $name \
        $worst [llength $paths] [get_full_name [get_property $worst_path startpoint]] \
        [get_full_name [get_property $worst_path endpoint]]]
      report_checks -from $from -to $to -corner $corner -path_delay max >> $details
    }
  }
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
