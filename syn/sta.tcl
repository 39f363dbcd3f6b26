# Timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set design $::env(DESIGN_NAME)
set report [file join $::env(REPORTS_DIR) sta_synth.txt]
puts "sta: $design, netlist loaded"

# Time data pins only
# The reset nets are still unbuffered at this stage, so recovery and removal
# checks would measure their raw fanout rather than the logic.
set sta_recovery_removal_checks_enabled 0

# Count cells and area
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}

# Describe the worst setup path at the slow corner
proc describe_path { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]

  # Count the cells between the start and end points
  set depth 0
  set counting 0
  foreach pin [lrange [lreverse [[$path_end path] pins]] 0 end-1] {
    if { $counting && [get_property $pin direction] == "output" } {
      incr depth
    }
    if { [get_full_name $pin] == $start } {
      set counting 1
    }
  }
  return [list [sta::format_time [$path_end slack] 1] $start $end $depth]
}

lassign [describe_path [lindex [find_timing_paths -path_delay max -corner WC] 0]] \
  slack start end depth
set internal [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { [llength $internal] > 0 } {
  lassign [describe_path [lindex $internal 0]] \
    internal_slack internal_start internal_end internal_depth
} else {
  lassign {none - - 0} internal_slack internal_start internal_end internal_depth
}
set failing_ends [find_timing_paths -path_delay max -corner WC \
  -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]
set failing [llength $failing_ends]

# Group the failing paths by register or port name
proc base_name { pin } {
  regsub {\$_.*$} [get_full_name $pin] {} name
  regsub {/[A-Z0-9]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc group_paths { path_ends } {
  set groups [dict create]
  foreach path_end $path_ends {
    set key "[base_name [get_property $path_end startpoint]] -> [base_name [get_property $path_end endpoint]]"
    set slack [$path_end slack]
    if { [dict exists $groups $key] } {
      lassign [dict get $groups $key] count worst
      dict set groups $key [list [expr { $count + 1 }] [expr { min($slack, $worst) }]]
    } else {
      dict set groups $key [list 1 $slack]
    }
  }
  return $groups
}

proc write_groups { stream title groups } {
  puts $stream "$title (endpoints, worst slack, start -> end):"
  foreach {key value} $groups {
    lassign $value count worst
    puts $stream [format "  %5d %8s  %s" $count [sta::format_time $worst 1] $key]
  }
}

# Search results last only until the next search, so group them at once
set failing_groups [group_paths $failing_ends]
set internal_groups [group_paths [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]

# Write the full reports
set stream [open $report w]
puts $stream "design $design"
puts $stream "cells $cells (macros $macros)"
puts $stream [format "area %.1f um2" $area]
puts $stream "worst setup slack WC $slack ps, $failing failing endpoints"
puts $stream "worst path $start -> $end, depth $depth"
puts $stream "worst internal slack WC $internal_slack ps"
puts $stream "worst internal path $internal_start -> $internal_end, depth $internal_depth"
write_groups $stream "failing paths" $failing_groups
write_groups $stream "failing internal paths" $internal_groups
close $stream
sta::redirect_file_append_begin $report
report_tns -max
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]
report_checks -path_delay max -corner WC -group_path_count 50 \
  -endpoint_path_count 1 -format end
sta::redirect_file_end

puts [format "sta: %s cells %d macros %d area %.1f um2" $design $cells $macros $area]
puts "sta: slack(WC) $slack ps, $failing failing endpoints, depth $depth"
puts "sta: worst path $start -> $end"
puts "sta: internal slack(WC) $internal_slack ps, depth $internal_depth"
puts "sta: worst internal path $internal_start -> $internal_end"

# Size the drivers as placement will, then time again
# Synthesis leaves wide fanouts on small cells, so the slack above can be set
# by a few slow edges that repair_design removes at once.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
lassign [describe_path [lindex [find_timing_paths -path_delay max -corner WC] 0]] \
  sized_slack sized_start sized_end sized_depth
set stream [open $report a]
puts $stream "\nafter repair_design: worst setup slack WC $sized_slack ps"
close $stream
sta::redirect_file_append_begin $report
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
sta::redirect_file_end
puts "sta: sized slack(WC) $sized_slack ps, depth $sized_depth"
puts "sta: sized worst path $sized_start -> $sized_end"
puts "sta: report written to $report"
