# Worst slack by corner

# Name the flow stage after the metrics file on the command line, because
# the stage scripts do not pass their name to the hooks they source
proc ibs_flow_stage {} {
  set file [open /proc/[pid]/cmdline r]
  set arguments [split [string trimright [read $file] "\0"] "\0"]
  close $file
  set index [lsearch -exact $arguments -metrics]
  if {$index < 0} {
    return unknown
  }
  return [file rootname [file tail [lindex $arguments [expr {$index + 1}]]]]
}

# Append one line per corner. The flow reports only the worst slack over all
# corners, which hides the setup slack at BC and the hold slack at WC.
set stage [ibs_flow_stage]
set report [open $::env(REPORTS_DIR)/corner_slack.rpt a]
foreach corner $::env(CORNERS) {
  set row [list stage $stage corner $corner]
  foreach {kind delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner] 0]
    if {$path eq ""} {
      lappend row $kind none
    } else {
      lappend row $kind [format "%.1f" [get_property $path slack]]
    }
  }
  puts $report [join $row " "]
}
close $report
puts "corner slack of $stage written to $::env(REPORTS_DIR)/corner_slack.rpt"
