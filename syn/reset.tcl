# Timing of the reset release in the synthesized netlist

# Report a step with the seconds since the start
set start_time [clock seconds]
proc progress { step } {
  global start_time
  puts "reset: $step after [expr { [clock seconds] - $start_time }] s"
}

progress "loading $::env(DESIGN_NAME)"
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
progress "netlist loaded"
set report [file join $::env(REPORTS_DIR) reset_synth.txt]
set summary [file join $::env(REPORTS_DIR) reset_summary.txt]

# Time the release as recovery and removal checks
# They are switched on before the first timing update, because OpenSTA fails
# when they are switched on over a finished one.
set sta_recovery_removal_checks_enabled 1

# Find the synchronizer flops
set reset_starts {}
foreach pin [all_registers -clock_pins] {
  if { [string match "*u_rst_sync*" [get_full_name $pin]] } {
    lappend reset_starts $pin
  }
}
if { [llength $reset_starts] == 0 } {
  puts "reset: no synchronizer in $::env(DESIGN_NAME)"
  exit 1
}
progress "[llength $reset_starts] synchronizer flops found"

# Buffer the high-fanout nets as placement will
# Each synchronizer branch drives the reset pins of a whole unit, which
# repair_design buffers before placement only with gain buffering.
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement
progress "buffered"

# Take the worst release at the slow corner and at the fast corner
# Recovery and removal checks and any data path from the synchronizers count.
# The worst path of each path group is both the summary figure and the report,
# so each corner is searched once.
proc worst_slack { paths } {
  set worst ""
  foreach path_end $paths {
    if { $worst == "" || [$path_end slack] < $worst } {
      set worst [$path_end slack]
    }
  }
  return [sta::format_time $worst 1]
}
set stream [open $report w]
puts $stream "design $::env(DESIGN_NAME), reset release after gain buffering"
close $stream
set options {-format full_clock_expanded -fields {fanout cap slew} -digits 1}
sta::parse_report_path_options report_checks options full 0
set figures {}
foreach {corner delay} {WC max BC min} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -from $reset_starts]
  lappend figures "release $corner [worst_slack $paths] ps"
  sta::redirect_file_append_begin $report
  sta::report_path_ends $paths
  sta::redirect_file_end
  progress "release at $corner found"
}
set stream [open $summary w]
puts $stream [join $figures "\n"]
close $stream

set stream [open $summary r]
puts -nonewline [read $stream]
close $stream
