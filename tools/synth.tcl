# usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS LIB...
lassign $argv top filelist sdc outdir threads
set libs [lrange $argv 5 end]

# register name prefixes of each unit, for the grouped path report
set units {
  collar      {g_hist* g_hash* g_huff*}
  march       {u_march.*}
  transparent {u_transparent.*}
  analyzer    {u_bira.*}
  repair      {u_repair.*}
  sched       {u_sched.*}
  fault       {u_fault.*}
  access_regs {u_access.* u_regs.*}
  lbist_prpg  {u_prpg.*}
  lbist_misr  {u_misr.*}
  lbist_seq   {u_seq.* u_dump.*}
  lbist_ctrl  {u_ctrl.*}
  hub_regs    {u_regs.*}
  hub_bus     {u_apb.* u_collect.*}
  hub_store   {u_store.*}
  hub_fuse    {u_fuse.* u_serve.*}
  hub_access  {u_access.* u_link.*}
}

# functional paths through the collars, engine and macro ports
set collar_paths {
  hist_read_enable  eng_hist_re_i*    mem_hist_*_o*
  hist_write_enable eng_hist_we_i*    mem_hist_*_o*
  hist_read_addr    eng_hist_raddr_i* mem_hist_raddr_o*
  hist_write_addr   eng_hist_waddr_i* mem_hist_waddr_o*
  hist_write_data   eng_hist_wdata_i* mem_hist_wdata_o*
  hist_read_data    mem_hist_rdata_i* eng_hist_rdata_o*
  hash_select       eng_hash_cs_i*    mem_hash_*_o*
  hash_write_enable eng_hash_we_i*    mem_hash_*_o*
  hash_addr         eng_hash_addr_i*  mem_hash_addr_o*
  hash_write_data   eng_hash_wdata_i* mem_hash_wdata_o*
  hash_read_data    mem_hash_rdata_i* eng_hash_rdata_o*
  huff_select       eng_huff_cs_i*    mem_huff_*_o*
  huff_write_enable eng_huff_we_i*    mem_huff_*_o*
  huff_addr         eng_huff_addr_i*  mem_huff_addr_o*
  huff_write_data   eng_huff_wdata_i* mem_huff_wdata_o*
  huff_read_data    mem_huff_rdata_i* eng_huff_rdata_o*
}

# source files and include folders of a file list
proc list_files {flist} {
  set dir [file dirname $flist]
  set fh [open $flist r]
  set files {}
  set includes {}
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-F *" $line] || [string match "-f *" $line]} {
      lassign [list_files [file join $dir [string trim [string range $line 3 end]]]] more more_includes
      lappend files {*}$more
      lappend includes {*}$more_includes
    } elseif {[string match "+incdir+*" $line]} {
      foreach folder [lrange [split $line +] 2 end] {
        lappend includes [file join $dir $folder]
      }
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      puts "synth: option '$line' of $flist is not passed on"
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $fh
  return [list $files $includes]
}

# worst slack in a report file, none where it finds no path, else unparsed
proc report_slack {path} {
  set fh [open $path r]
  set text [read $fh]
  close $fh
  if {[regexp -line {^\s*(-?[0-9.]+)\s+slack} $text -> slack]} {
    return $slack
  }
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return $slack
  }
  if {[regexp -line {^no path is found$} $text]} {
    return none
  }
  return unparsed
}

# endpoints in a report of one line each, or none
proc count_endpoints {path} {
  set fh [open $path r]
  set count [regexp -all -line {^Endpoint .*, slack -?[0-9.]+} [read $fh]]
  close $fh
  return $count
}

# input delay, arrival and slack of the first full path in a report file
proc path_figures {path} {
  set fh [open $path r]
  set text [read $fh]
  close $fh
  set delay 0
  set arrival none
  regexp -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+input delay} $text -> delay
  regexp -line {^\s*(-?[0-9.]+)\s+arrival at} $text -> arrival
  return [list $delay $arrival [report_slack $path]]
}

# register data inputs and register cells of a unit, reset pins left out
proc unit_objects {patterns} {
  set resets {}
  foreach pin [all_registers -async_pins] {
    dict set resets [get_full_name $pin] 1
  }
  set pins {}
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if {[dict exists $resets $name]} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend pins $pin
        break
      }
    }
  }
  set cells {}
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend cells $cell
        break
      }
    }
  }
  return [list $pins $cells]
}

# setup
file mkdir $outdir
set_thread_count $threads
set_design_rules -same_polarity
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
lassign [list_files $filelist] files includes
set include_options {}
foreach folder $includes {
  lappend include_options -include $folder
}
# macro defines of the top, from the make include
set define_options {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach name $::env(SYNTH_DEFINES) {
    lappend define_options -define $name
  }
}
read_rtl -top $top {*}$include_options {*}$define_options {*}$files
read_sdc $sdc

synthesize
write_netlist $outdir/$top.v

# totals
report_results
report_results > $outdir/results.rpt
report_cell_usage > $outdir/cells.rpt
report_estimate -path_count 10 > $outdir/estimate.rpt

# worst setup slack of each clock, of the port-to-port paths and of the crossings,
# which synth.mk checks line by line
set fh [open $outdir/clocks.rpt w]
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
puts $fh "clocks $clock_names"
foreach name $clock_names {
  report_checks -to [get_clocks $name] -path_count 1 > $outdir/clock_$name.rpt
  set line [format "clock %-8s period %8.1f ps  worst setup slack %s ps" \
    $name [get_property [get_clocks $name] period] [report_slack $outdir/clock_$name.rpt]]
  puts $line
  puts $fh $line
}

report_checks -from [all_inputs] -to [all_outputs] -path_count 1 > $outdir/ports.rpt
set port_slack [report_slack $outdir/ports.rpt]
if {$port_slack eq "none"} {
  set line "ports no path from an input to an output"
} else {
  set line "ports worst setup slack $port_slack ps"
}
puts $line
puts $fh $line

# paths between TCK and the engine clock, timed by their maximum delay
if {"tck_i" in $clock_names} {
  set engine [lsearch -all -inline -regexp $clock_names {^clk_(i|v)$}]
  foreach {name from to} [list tck_to_clk tck_i $engine clk_to_tck $engine tck_i] {
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 100000 -format end \
      > $outdir/crossing_${name}_end.rpt
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 1 > $outdir/crossing_$name.rpt
    set line [format "crossing %s worst setup slack %s ps, %d endpoints" \
      $name [report_slack $outdir/crossing_$name.rpt] [count_endpoints $outdir/crossing_${name}_end.rpt]]
    puts $line
    puts $fh $line
  }
}
close $fh

# worst endpoints
report_checks -path_count 30 -format end > $outdir/paths_end.rpt
report_checks -path_count 30 > $outdir/paths.rpt
report_checks -slack_max 100 -path_count 100000 -format end > $outdir/paths_under_100ps.rpt

# worst paths by unit, once by the register that captures and once by the one that launches
file delete $outdir/units.rpt
foreach {unit patterns} $units {
  lassign [unit_objects $patterns] pins cells
  set fh [open $outdir/units.rpt a]
  puts $fh "\nunit $unit, [llength $pins] register inputs, paths that end in it"
  close $fh
  if {[llength $pins] > 0} {
    report_checks -to $pins -path_count 10 -format end >> $outdir/units.rpt
    report_checks -to $pins -path_count 3 > $outdir/unit_${unit}_to.rpt
  }
  set fh [open $outdir/units.rpt a]
  puts $fh "\nunit $unit, [llength $cells] registers, paths that start in it"
  close $fh
  if {[llength $cells] > 0} {
    report_checks -from $cells -path_count 10 -format end >> $outdir/units.rpt
    report_checks -from $cells -path_count 3 > $outdir/unit_${unit}_from.rpt
  }
}

# functional paths through the collars
set fh [open $outdir/collar.rpt w]
foreach {name from to} $collar_paths {
  set starts [get_ports -quiet $from]
  set ends [get_ports -quiet $to]
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    puts $fh [format "%-17s %-18s %-18s no such ports" $name $from $to]
    continue
  }
  report_checks -from $starts -to $ends -path_count 1 > $outdir/collar_$name.rpt
  lassign [path_figures $outdir/collar_$name.rpt] delay arrival slack
  if {$arrival eq "none"} {
    set logic none
  } else {
    set logic [format %.1f [expr {$arrival - $delay}]]
  }
  puts $fh [format "%-17s %-18s %-18s collar delay %8s ps  slack %s ps" $name $from $to $logic $slack]
}
close $fh
