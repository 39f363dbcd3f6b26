# Timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set design $::env(DESIGN_NAME)
set report [file join $::env(REPORTS_DIR) sta_synth.txt]
set summary [file join $::env(REPORTS_DIR) sta_summary.txt]
puts "sta: $design, netlist loaded"

# Time data pins only
# The reset nets are still unbuffered at this stage, so recovery and removal
# checks would measure their raw fanout rather than the logic.
set sta_recovery_removal_checks_enabled 0

# Map instance paths to modules
# Yosys names every elaborated module after its instance path, so the
# canonical RTLIL gives the module of each path without a second elaboration.
# A block joined from separately mapped parts has no RTLIL of its own. There
# SYNTH_MODULE_MAPS pairs the block with the RTLIL of its glue, whose black-box
# cells name the part at each path, and each part with its own RTLIL.
set units {gfh_rx gfh_dgram gfh_arb gfh_seq gfh_seq_offer gfh_seq_lost gfh_hold
  gfh_spill gfh_axi gfh_rcv gfh_rply_u gfh_rply_t gfh_merge gfh_out gfh_csr}
set maps [dict create $design [file join $::env(RESULTS_DIR) 1_1_yosys_canonicalize.rtlil]]
if { [info exists ::env(SYNTH_MODULE_MAPS)] } {
  set maps [dict merge $maps $::env(SYNTH_MODULE_MAPS)]
}
set module_of [dict create]
set children 0
set part_paths [dict create]

# Read the paths of one module's RTLIL below a path prefix
proc read_paths { top prefix } {
  global maps module_of children part_paths
  set parts {}
  set scope ""
  set stream [open [dict get $maps $top] r]
  while { [gets $stream line] >= 0 } {
    if { [string match "module *" $line] } {
      if { [regexp {^module \\gfh_} $line] && $line ne "module \\$top" } {
        incr children
      }
      set scope [expr { $line eq "module \\$top" ? "" : "-" }]
      if { [regexp {^module \\([A-Za-z0-9_]+)\$([^ ]+)$} $line -> module path] &&
        [string first "$top." $path] == 0 } {
        set scope [string range $path [string length "$top."] end]
        dict set module_of "$prefix$scope" $module
      }
    } elseif { [string match {  cell \\gfh_*} $line] &&
      [regexp {^  cell \\([A-Za-z0-9_]+) \\?(\S+)$} $line -> type name] &&
      $scope ne "-" && $type ne $top && [dict exists $maps $type] } {
      if { $scope eq "" } {
        set path "$prefix$name"
      } else {
        set path "$prefix$scope.$name"
      }
      dict set module_of $path $type
      dict lappend part_paths $type $path
      lappend parts $type $path
    }
  }
  close $stream
  foreach {type path} $parts {
    read_paths $type "$path."
  }
}
read_paths $design ""

# Fail only where submodules exist, since a flat unit has no module paths
if { [dict size $module_of] == 0 && $children > 0 } {
  puts "sta: no module paths found in the canonical RTLIL"
  exit 1
}
foreach part [dict keys $maps] {
  if { $part ne $design && ![dict exists $part_paths $part] } {
    puts "sta: no instance of $part found in the glue RTLIL"
    exit 1
  }
}

# Split a flat name into its instance path
# Kept hierarchy is joined with a slash and flattened hierarchy with a dot,
# and OpenROAD escapes the brackets of generate blocks in kept hierarchy.
proc name_parts { name } {
  return [split [string map {/ . \\ {}} $name] .]
}

# Name the unit that holds a pin: its innermost enclosing unit, else the design
proc unit_of { pin } {
  global module_of units design
  set name [get_full_name $pin]
  if { [llength [get_ports -quiet $name]] > 0 } {
    return port
  }
  set parts [name_parts $name]
  for { set n [expr { [llength $parts] - 1 }] } { $n > 0 } { incr n -1 } {
    set path [join [lrange $parts 0 [expr { $n - 1 }]] .]
    if { [dict exists $module_of $path] } {
      set module [dict get $module_of $path]
      if { [lsearch -exact $units $module] >= 0 } {
        return $module
      }
    }
  }
  return $design
}

# Count cells, area and macros
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    dict lappend macros [$master getName] [$inst getName]
  }
}

# Find the RAM wrapper above each macro
proc wrapper_of { inst_name } {
  global module_of
  set parts [name_parts $inst_name]
  for { set n [expr { [llength $parts] - 1 }] } { $n > 0 } { incr n -1 } {
    set path [join [lrange $parts 0 [expr { $n - 1 }]] .]
    if { [dict exists $module_of $path] &&
      [regexp {^gfh_ram_} [dict get $module_of $path]] } {
      return $path
    }
  }
  return ""
}

# Count the cells between the start and end points of a path
proc path_depth { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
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
  return $depth
}

# Describe a path as slack, units, depth, start and end
proc describe_path { path_end } {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set start_unit [unit_of $start]
  set end_unit [unit_of $end]
  if { $start_unit == $end_unit } {
    set unit $start_unit
  } else {
    set unit "$start_unit->$end_unit"
  }
  return [format "%s ps unit %s depth %d from %s to %s" \
    [sta::format_time [$path_end slack] 1] $unit [path_depth $path_end] \
    [get_full_name $start] [get_full_name $end]]
}

# Take the ten worst endpoints at the slow corner
set worst_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -group_path_count 10 -endpoint_path_count 1]
set worst_lines {}
foreach path_end [lrange $worst_paths 0 9] {
  lappend worst_lines [describe_path $path_end]
}
if { [llength $worst_lines] == 0 } {
  puts "sta: no timed path at the slow corner"
  exit 1
}
set worst_slack [sta::format_time [[lindex $worst_paths 0] slack] 1]
set internal [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { [llength $internal] > 0 } {
  set internal_line [describe_path [lindex $internal 0]]
} else {
  set internal_line none
}
set failing [llength [find_timing_paths -path_delay max -corner WC \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]

# Write the summary
set stream [open $summary w]
puts $stream "design $design"
puts $stream "cells $cells"
puts $stream [format "area %.1f um2" $area]
set macro_count 0
foreach master [lsort [dict keys $macros]] {
  set wrappers [dict create]
  foreach inst_name [dict get $macros $master] {
    incr macro_count
    dict incr wrappers [wrapper_of $inst_name]
  }
  foreach wrapper [lsort [dict keys $wrappers]] {
    if { $wrapper == "" } {
      set wrapper_name "outside"
    } else {
      set wrapper_name $wrapper
    }
    puts $stream "macro $master [dict get $wrappers $wrapper] $wrapper_name"
  }
}
puts $stream "macros $macro_count"
puts $stream "slack WC $worst_slack ps, $failing failing endpoints"
set rank 0
foreach line $worst_lines {
  incr rank
  puts $stream "path $rank $line"
}
puts $stream "internal $internal_line"
close $stream

# Write the full timing report
set stream [open $report w]
puts $stream "design $design, slow corner, synthesized netlist"
close $stream
sta::redirect_file_append_begin $report
report_tns -max
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]
report_checks -path_delay max -corner WC -group_path_count 100 \
  -endpoint_path_count 1 -format end
sta::redirect_file_end

# Size the drivers as placement will, then time again
# Synthesis leaves wide fanouts on small cells, so the slack above can be set
# by a few slow edges that repair_design removes at once.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
set sized_line [describe_path [lindex [find_timing_paths -path_delay max -corner WC] 0]]

# Take the ten worst endpoints again, leaving out the reset synchronizers
# Each synchronizer branch drives the asynchronous reset pins of a whole unit
# on one net, which repair_design does not buffer before placement, so it sets
# the slack of any path it starts. syn/reset.tcl times the release.
set logic_starts [all_inputs -no_clocks]
foreach pin [all_registers -clock_pins] {
  if { ![string match "*u_rst_sync*" [get_full_name $pin]] } {
    lappend logic_starts $pin
  }
}
set logic_lines {}
foreach path_end [lrange [find_timing_paths -path_delay max -corner WC -sort_by_slack \
    -from $logic_starts -group_path_count 10 -endpoint_path_count 1] 0 9] {
  lappend logic_lines [describe_path $path_end]
}

set stream [open $summary a]
puts $stream "sized $sized_line"
set rank 0
foreach line $logic_lines {
  incr rank
  puts $stream "logic $rank $line"
}
close $stream
sta::redirect_file_append_begin $report
puts "\nafter repair_design"
report_checks -path_delay max -corner WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
sta::redirect_file_end

set stream [open $summary r]
puts -nonewline [read $stream]
close $stream
puts "sta: reports written to $summary and $report"
