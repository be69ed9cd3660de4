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

# Write the smallest and largest clock latency at each corner
# Each unit is laid out with a clock tree of its own, so the top level must
# balance these latencies across units. Every register takes the rising edge,
# so only the rise to rise latency counts. The line reads "unread" when the
# report has no such latency, and "none" when the unit has no register.
set registers [llength [all_registers -clock_pins]]
set latency_reports {}
foreach corner $::env(CORNERS) {
  if {$registers == 0} {
    puts $handle "latency $corner none"
    continue
  }
  sta::redirect_string_begin
  report_clock_latency -corner $corner -digits 2
  set text [sta::redirect_string_end]
  lappend latency_reports $corner $text
  set found {}
  set edge ""
  foreach line [split $text "\n"] {
    if {[regexp {^(rise|fall) -> (rise|fall)$} [string trim $line] -> from to]} {
      set edge "$from $to"
    } elseif {$edge eq "rise rise"
              && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> smallest largest]} {
      lappend found [list $smallest $largest]
    }
  }
  if {[llength $found] == 1} {
    puts $handle "latency $corner [join [lindex $found 0]]"
  } else {
    puts $handle "latency $corner unread"
  }
}

# Append the latency report of each corner
foreach {corner text} $latency_reports {
  puts $handle "\nClock latency at $corner"
  puts $handle $text
}
close $handle

# Append the worst path of each check at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded >> $report_file
  }
}
