# Input launch and timing repair after the clock tree

# Read the input delays of the loaded constraints
# Each port maps to its min and max delay, each with its clock and reference
# pin, as write_sdc gives them. A line that is not understood stops the step.
proc input_delays {file} {
  set pattern {^set_input_delay (-?[0-9.]+) -clock \[get_clocks \{([^\}]+)\}\] (.*)\[get_ports \{([^\}]+)\}\]$}
  write_sdc $file
  set handle [open $file r]
  set text [read $handle]
  close $handle
  set delays [dict create]
  foreach line [split $text "\n"] {
    if {![string match "set_input_delay *" $line]} {
      continue
    }
    if {![regexp $pattern $line -> delay clock options ports]} {
      error "cannot read '$line' in $file"
    }
    set reference ""
    regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $options -> reference
    regsub {\-reference_pin \[get_pins \{[^\}]+\}\]} $options {} options
    set words [lsort $options]
    if {$words eq {-add_delay -min}} {
      set kind min
    } elseif {$words eq {-add_delay -max}} {
      set kind max
    } else {
      error "unexpected options '$options' in '$line'"
    }
    foreach port $ports {
      if {[dict exists $delays $port $kind]} {
        error "two $kind input delays on $port in $file"
      }
      dict set delays $port $kind [list $delay $clock $reference]
    }
  }
  return $delays
}

# Find the unit's earliest flop clock pin
# Skip the clock pins of RAM macros. The tree may clock a macro far earlier
# than the flops, and no other unit launches from a macro.
set earliest ""
set earliest_arrival 1e30
foreach pin [all_registers -clock_pins] {
  set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if {[get_property $cell is_memory]} {
    continue
  }
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival < $earliest_arrival} {
    set earliest $pin
    set earliest_arrival $arrival
  }
}

# Count every min input delay from that clock pin
# The inputs of a unit come from adapter flops on the same clock tree, so
# they launch no earlier than the unit's own earliest flop. Timed from the
# ideal edge instead, nearly every bit of a wide input bus needs hold
# buffers. The reference pin adds that flop's latency at each corner, also
# as the tree changes in later steps. The earliest pin at the fast corner,
# where hold is tightest, serves both corners. Max input delays stay on the
# ideal edge. A unit without flops keeps its min input delays as they are.
set report_file $::env(REPORTS_DIR)/4_input_launch.rpt
set data_inputs [all_inputs -no_clocks]
if {$earliest eq ""} {
  set handle [open $report_file w]
  puts $handle "reference none"
  close $handle
  puts "input launch: no register, min input delays kept on the ideal edge"
} else {
  set reference [get_full_name $earliest]
  set before [input_delays $::env(OBJECTS_DIR)/4_inputs_before.sdc]
  set groups [dict create]
  foreach port $data_inputs {
    set name [get_full_name $port]
    foreach kind {min max} {
      if {![dict exists $before $name $kind]} {
        error "input $name has no $kind input delay"
      }
    }
    lassign [dict get $before $name min] delay clock
    dict lappend groups [list $delay $clock] $port
  }
  dict for {key ports} $groups {
    lassign $key delay clock
    set_input_delay -min $delay -clock $clock -reference_pin $earliest $ports
  }

  # Check that every input keeps its min and max delay
  set after [input_delays $::env(OBJECTS_DIR)/4_inputs_after.sdc]
  foreach port $data_inputs {
    set name [get_full_name $port]
    lassign [dict get $before $name min] delay clock
    if {![dict exists $after $name min]
        || [dict get $after $name min] ne [list $delay $clock $reference]} {
      error "input $name lost its min input delay"
    }
    if {![dict exists $after $name max]
        || [dict get $after $name max] ne [dict get $before $name max]} {
      error "input $name lost its max input delay"
    }
  }

  # Record the reference and the latency at each corner
  set handle [open $report_file w]
  puts $handle "reference $reference"
  puts $handle "inputs [llength $data_inputs]"
  close $handle
  foreach corner $::env(CORNERS) {
    report_clock_latency -corner $corner >> $report_file
  }
  puts "input launch: min delays of [llength $data_inputs] inputs count from $reference"
}

# Repair setup and hold as the flow's own step would
# The config skips that repair, which would otherwise run before this hook
# with every input still timed from the ideal edge.
repair_timing_helper
detailed_placement

# Repair hold again past the buffer cap
# The default cap of 20% of the cells can stop hold repair short on a unit
# with wide input buses, so a second pass may add up to one buffer a cell.
if {[worst_slack -min] < 0} {
  repair_timing -hold -max_buffer_percent 100
  detailed_placement
}
check_placement -verbose
