# usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR LIB...
lassign $argv top filelist sdc outdir
set libs [lrange $argv 4 end]

proc list_files {flist} {
  set dir [file dirname $flist]
  set fh [open $flist r]
  set files {}
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-F *" $line]} {
      lappend files {*}[list_files [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $fh
  return $files
}

file mkdir $outdir
foreach lib $libs {
  read_liberty $lib
}
read_rtl -top $top {*}[list_files $filelist]
read_sdc $sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_thread_count 8
synthesize
report_results
report_cell_usage > $outdir/cells.rpt
report_checks -path_count 30 -format end > $outdir/paths_end.rpt
report_checks -path_count 5 > $outdir/paths.rpt
write_netlist $outdir/$top.v
