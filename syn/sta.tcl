# Timing of the synthesized netlist

# Report a step with the seconds since the start
set start_time [clock seconds]
proc progress { step } {
  global start_time
  puts "sta: $step after [expr { [clock seconds] - $start_time }] s"
}

progress "loading $::env(DESIGN_NAME)"
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set design $::env(DESIGN_NAME)
set report [file join $::env(REPORTS_DIR) sta_synth.txt]
set summary [file join $::env(REPORTS_DIR) sta_summary.txt]
progress "netlist loaded"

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
progress "module map read"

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
set master_area [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { ![dict exists $master_area $master] } {
    dict set master_area $master \
      [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  }
  set area [expr { $area + [dict get $master_area $master] }]
  if { [$master isBlock] } {
    dict lappend macros [$master getName] [$inst getName]
  }
}
progress "$cells cells counted"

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

# Report one path in full, as report_checks does
proc report_path_full { path_end } {
  set options {-format full_clock_expanded -fields {fanout cap slew} -digits 1}
  sta::parse_report_path_options report_checks options full 0
  sta::report_path_ends [list $path_end]
}

# Return the full report of a path as text
proc path_text { path_end } {
  sta::redirect_string_begin
  report_path_full $path_end
  return [sta::redirect_string_end]
}

# Tell the start points of the paths apart
# The constraints set delays on ports only, so a path that does not start at a
# port starts at a register.
proc starts_at_register { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  return [expr { [llength [get_ports -quiet $start]] == 0 }]
}
proc starts_at_logic { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  return [expr { ![string match "*u_rst_sync*" $start] }]
}

# Find the worst endpoints by their worst path that passes a start test
# A -from list of every register would time the whole block once more, so the
# worst path of each endpoint is taken and tested instead. An endpoint whose
# worst path fails the test may still hide a passing path worse than those
# found, so the next paths of such endpoints are searched in turn, and only
# when they do not settle it is the exact -from search run. Each result is a
# pair of slack and path end.
proc worst_passing { test count targets exact_from } {
  set to [expr { [llength $targets] > 0 ? [list -to $targets] : {} }]
  set found {}
  set hidden {}
  set limit [expr { $count * 10 }]
  while { 1 } {
    set path_ends [find_timing_paths -path_delay max -corner WC -sort_by_slack \
      {*}$to -group_path_count $limit -endpoint_path_count 1]
    set found {}
    set hidden {}
    foreach path_end $path_ends {
      if { [$test $path_end] } {
        lappend found [list [$path_end slack] $path_end]
        if { [llength $found] == $count } {
          break
        }
      } else {
        lappend hidden [get_property $path_end endpoint]
      }
    }
    if { [llength $found] == $count || [llength $path_ends] < $limit || $limit >= 100000 } {
      break
    }
    set limit [expr { $limit * 10 }]
  }
  if { [llength $found] < $count && [llength $path_ends] == $limit } {
    return [exact_passing $count $targets $exact_from]
  }
  if { [llength $hidden] == 0 } {
    return $found
  }

  # Search the next paths of the hidden endpoints
  if { [llength $found] == $count } {
    set bound [lindex $found end 0]
  } else {
    set bound 1e30
  }
  set depth 20
  set seen [dict create]
  set settled [dict create]
  foreach path_end [find_timing_paths -path_delay max -corner WC -sort_by_slack \
      -to $hidden -group_path_count [expr { $depth * [llength $hidden] }] \
      -endpoint_path_count $depth -unique_paths_to_endpoint] {
    set end [get_full_name [get_property $path_end endpoint]]
    if { [dict exists $settled $end] } {
      continue
    }
    if { [$test $path_end] } {
      lappend found [list [$path_end slack] $path_end]
      dict set settled $end 1
    } else {
      dict incr seen $end
      dict set last $end [$path_end slack]
    }
  }
  foreach end [dict keys $seen] {
    if { ![dict exists $settled $end] && [dict get $seen $end] == $depth &&
      [dict get $last $end] < $bound } {
      puts "sta: $end not settled by its $depth worst paths, searching from the starts"
      return [exact_passing $count $targets $exact_from]
    }
  }
  return [lrange [lsort -real -index 0 $found] 0 [expr { $count - 1 }]]
}

# Search the worst endpoints from an explicit start list
proc exact_passing { count targets exact_from } {
  set to [expr { [llength $targets] > 0 ? [list -to $targets] : {} }]
  set found {}
  foreach path_end [find_timing_paths -path_delay max -corner WC -sort_by_slack \
      -from [{*}$exact_from] {*}$to -group_path_count $count -endpoint_path_count 1] {
    lappend found [list [$path_end slack] $path_end]
  }
  return $found
}

# List the start points of the logic paths
proc logic_starts {} {
  set starts [all_inputs -no_clocks]
  foreach pin [all_registers -clock_pins] {
    if { ![string match "*u_rst_sync*" [get_full_name $pin]] } {
      lappend starts $pin
    }
  }
  return $starts
}

# Update the timing once before the searches
progress "updating timing"
sta::find_timing
progress "timing updated"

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
set worst_text [path_text [lindex $worst_paths 0]]
progress "ten worst paths found"

# Count the failing endpoints
set failing [llength [find_timing_paths -path_delay max -corner WC \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]
progress "$failing failing endpoints counted"

# Find the worst path between registers
set internal [worst_passing starts_at_register 1 [all_registers -data_pins] \
  {all_registers -clock_pins}]
if { [llength $internal] > 0 } {
  set internal_line [describe_path [lindex $internal 0 1]]
  set internal_text [path_text [lindex $internal 0 1]]
} else {
  set internal_line none
  set internal_text "No paths found.\n"
}
progress "internal path found"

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
puts -nonewline $worst_text
puts -nonewline $internal_text
report_checks -path_delay max -corner WC -group_path_count 100 \
  -endpoint_path_count 1 -format end
sta::redirect_file_end
progress "report written"

# Size the drivers as placement will, then time again
# Synthesis leaves wide fanouts on small cells, so the slack above can be set
# by a few slow edges that repair_design removes at once.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
progress "sized"
set sized_end [lindex [find_timing_paths -path_delay max -corner WC] 0]
set sized_line [describe_path $sized_end]
set sized_text [path_text $sized_end]
progress "sized path found"

# Take the ten worst endpoints again, leaving out the reset synchronizers
# Each synchronizer branch drives the asynchronous reset pins of a whole unit
# on one net, which repair_design does not buffer before placement, so it sets
# the slack of any path it starts. syn/reset.tcl times the release.
set logic_lines {}
foreach path [worst_passing starts_at_logic 10 {} logic_starts] {
  lappend logic_lines [describe_path [lindex $path 1]]
}
progress "logic paths found"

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
puts -nonewline $sized_text
sta::redirect_file_end

set stream [open $summary r]
puts -nonewline [read $stream]
close $stream
progress "reports written to $summary and $report"
