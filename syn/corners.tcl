set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# worst of several path ends, or none
proc worst_path {paths} {
  set worst {}
  foreach path $paths {
    if {$worst eq {} || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}

# slack, delay past the start's own delay, start and end of a path
proc path_line {path} {
  set points [get_property $path points]
  set delay [expr {[get_property [lindex $points end] arrival] - [get_property [lindex $points 0] arrival]}]
  return [format "slack %.1f delay %.1f from %s to %s" [get_property $path slack] $delay \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# worst slack by corner, and of the paths from port to port alone
# Each path group gives its own worst path, so the worst of them is taken.
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -from [all_inputs] -to [all_outputs] -corner $corner -path_delay max \
    -group_path_count 1]
  set worst [worst_path $paths]
  if {$worst eq {}} {
    set ports none
  } else {
    set ports [format %.1f [get_property $worst slack]]
  }
  puts $report [format "corner %s setup %.1f hold %.1f ports %s" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner] $ports]
  if {$worst ne {}} {
    puts $report "port path $corner [path_line $worst]"
  }
}

# scan legs of the hub: TDO return through the bypass chain, TMS forward from
# tms_i, and the link outputs that its TCK registers move
set port_tdo [get_ports -quiet port_tdo_i*]
if {[llength $port_tdo]} {
  set legs [list \
    "tdo return" [list -from $port_tdo] \
    "tms forward" [list -from [get_ports tms_i] -to [get_ports port_tms_o*]] \
    "link launch" [list -from [all_registers] -to [get_ports {port_tms_o* port_trst_no*}]]]
  foreach {leg ends} $legs {
    foreach corner $::env(CORNERS) {
      set worst [worst_path [find_timing_paths {*}$ends -corner $corner -path_delay max \
        -group_path_count 1]]
      if {$worst eq {}} {
        puts $report "$leg $corner none"
      } else {
        puts $report "$leg $corner [path_line $worst]"
      }
    }
  }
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
      set worst [worst_path $paths]
      if {$worst eq {}} {
        puts $report [format "crossing %s %s slack none endpoints 0" $corner $name]
        continue
      }
      puts $report [format "crossing %s %s slack %.1f endpoints %d from %s to %s" $corner $name \
        [get_property $worst slack] [llength $paths] [get_full_name [get_property $worst startpoint]] \
        [get_full_name [get_property $worst endpoint]]]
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
