# Slack by corner and routing state

# Write the worst setup and hold slack of each corner, then whether every
# net is routed. The flow's own report gives only the worst over all corners.
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_file w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    if {abs($slack) >= 1e29} {
      puts $handle "$check $corner untimed"
    } else {
      puts $handle [format "%s %s %.2f" $check $corner $slack]
    }
  }
}
puts $handle "routed [expr {[design_is_routed] ? 1 : 0}]"
close $handle

# Append the worst path of each check at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded >> $report_file
  }
}
