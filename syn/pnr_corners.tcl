# Worst setup and hold paths of every corner, after extraction.
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]
set path_limit 1000000

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$worst eq ""} {
      error "no $check path at corner $corner"
    }
    set failing [llength [find_timing_paths -path_delay $delay -scenes $corner \
      -slack_max -1e-15 -group_path_count $path_limit -endpoint_path_count 1]]
    puts $report [format "corner %s %s worst_slack %.1f failing_endpoints %d" \
      $corner $check [expr {[$worst slack] * 1e12}] $failing]
  }
}
close $report

# worst path of each corner and check in full, for a failing path
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {fanout} -digits 1 >> $report_file
  }
}
