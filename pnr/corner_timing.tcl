# Worst slack of each corner's mode by path group, setup and hold, for the report check
set report $::env(REPORTS_DIR)/6_corner_timing.rpt
close [open $report w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $report a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}

# Worst paths of each corner with their clocks, to show which tree the port delays follow
set paths $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -format full_clock_expanded >> $paths
  }
}
