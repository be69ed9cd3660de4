# Synthesis and timing reports

# The words are: top, file list, SDC, output folder, whole or unit, thread
# count, cell patterns not to use, module count, and the Liberty files in
# reading order.
if {[llength $argv] < 9} {
  puts "synth: usage: gatesyn synth.tcl TOP LIST SDC OUT whole|unit THREADS DONT_USE MODULES LIB.."
  exit 2
}
lassign $argv top list sdc out scope threads dont_use modules
set libs [lrange $argv 8 end]
set path_count 10
set endpoint_count 5000

proc say {text} {
  puts "synth: $text"
  flush stdout
}

proc fail {text} {
  say "error: $text"
  exit 1
}

# Read the file list
set sources {}
set includes {}
set handle [open $list r]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  foreach word [regexp -all -inline {\S+} $line] {
    if {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {\.s?v$} $word]} {
      lappend sources $word
    } else {
      fail "$list: cannot read '$word'"
    }
  }
}
close $handle

# Pick the sources of the run
# A unit is read from its own file, and the modules below it from the
# folders of the list, by module name. Other units of the list may be
# missing or half written without stopping the run.
set read_options {}
foreach dir $includes {
  lappend read_options -include $dir
}
if {$scope eq "whole"} {
  set missing {}
  foreach file $sources {
    if {![file isfile $file]} {
      lappend missing $file
    }
  }
  if {[llength $missing] > 0} {
    fail "sources of $top missing: [join $missing {, }]"
  }
  set files $sources
} elseif {$scope eq "unit"} {
  set files [lsearch -all -inline $sources */$top.v]
  if {[llength $files] != 1} {
    fail "$top.v is not in $list"
  }
  if {![file isfile [lindex $files 0]]} {
    fail "[lindex $files 0] missing"
  }
  set dirs {}
  foreach file $sources {
    set dir [file dirname $file]
    if {[lsearch -exact $dirs $dir] < 0} {
      lappend dirs $dir
      lappend read_options -library_dir $dir
    }
  }
} else {
  fail "scope must be whole or unit, not '$scope'"
}

# Set the module count where the top takes it
# A unit without the parameter, such as a per-module slice, is the same at
# every module count and is read as it is.
if {$modules ne "1"} {
  set handle [open [lindex $files 0]]
  set text [read $handle]
  close $handle
  if {$scope eq "whole" || [regexp {\mparameter\s+MODULES\M} $text]} {
    lappend read_options -parameter MODULES=$modules
  } else {
    say "$top takes no MODULES parameter and is read as it is"
  }
}

# Read the libraries
say "reading [llength $libs] Liberty files"
read_liberty -dont_use $dont_use {*}$libs
set_thread_count $threads

# Keep the stored polarity of every register for equivalence
set_design_rules -same_polarity -no_loops

# Read and constrain the design
if {$scope eq "whole"} {
  say "reading $top from [llength $files] files of $list"
} else {
  say "reading $top from [lindex $files 0], and the modules below it from [join $dirs {, }]"
}
read_rtl -top $top {*}$read_options {*}$files
read_sdc $sdc

set clocks [all_clocks]
if {[llength $clocks] != 1} {
  fail "the constraints give [llength $clocks] clocks, not one"
}
set period [get_property [lindex $clocks 0] period]

# Build the netlist
# SYNTH_STAGES names a folder for the inner stages, which guide the
# equivalence check of the layout. They do not change the netlist.
say "synthesizing $top for a period of $period ps"
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  say "writing the inner stages to $::env(SYNTH_STAGES)"
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out/netlist.v

# Write the full reports
say "writing reports to $out"
report_results > $out/results.txt
report_cell_usage > $out/cell_usage.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count $endpoint_count -format end > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
report_check_types > $out/design_rules.txt

# Count cells, area and latches
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set registers [all_registers -edge_triggered -cells]
set latches [all_registers -level_sensitive -cells]
set worst [worst_slack -max]
set total [total_negative_slack -max]
if {$worst >= 1e29} {
  fail "no path of $top is timed"
}

# Group the worst endpoints by bus
# Bits of one register or port that fail from one start are one group, so
# that the summary shows different paths rather than bits of one bus.
proc bus_name {name} {
  regsub {\$_[A-Z0-9_]+_} $name {} name
  regsub {/(CLK|QN?)$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set groups {}
set handle [open $out/endpoints.txt r]
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start]} {
    fail "cannot read endpoint line '$line'"
  }
  set key "[bus_name $start] [bus_name $end]"
  if {[dict exists $groups $key]} {
    dict incr groups $key
  } else {
    dict set groups $key 1
    lappend paths [list $slack $key]
  }
}
close $handle
if {![info exists paths]} {
  fail "the endpoint report is empty"
}

# Write the summary that the make target checks
set handle [open $out/summary.txt w]
puts $handle "top $top"
puts $handle "scope $scope"
puts $handle "period $period"
puts $handle "cells [llength $cells]"
puts $handle "registers [llength $registers]"
puts $handle [format "area %.1f" $area]
puts $handle [format "worst_slack %.1f" $worst]
puts $handle [format "total_negative_slack %.1f" $total]
puts $handle "latches [llength $latches]"
foreach latch $latches {
  puts $handle "latch [get_full_name $latch]"
}
foreach path [lrange $paths 0 [expr {$path_count - 1}]] {
  lassign $path slack key
  lassign $key start end
  puts $handle [format "path %.1f %d %s %s" $slack [dict get $groups $key] $start $end]
}
puts $handle "end"
close $handle
say "done"
