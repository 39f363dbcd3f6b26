# Sign-off checks of the routed design

source $::env(SCRIPTS_DIR)/load.tcl

# Time the reset release as recovery and removal checks
# They are switched on before the first timing update, because OpenSTA fails
# when they are switched on over a finished one.
set sta_recovery_removal_checks_enabled 1
load_design 6_final.odb 6_final.sdc
set design $::env(DESIGN_NAME)
set failures 0
set summary [file join $::env(REPORTS_DIR) signoff_summary.txt]
set summary_stream [open $summary w]
puts "signoff: $design, routed design loaded"
puts $summary_stream "design $design"

# Count cells, area and macros
# Fillers, decaps and tap cells are left out of the cell count and the area.
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [string match CORE* [$master getType]] &&
    [lsearch -exact {CORE_SPACER CORE_WELLTAP} [$master getType]] < 0 &&
    ![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]] } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set utilization [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]
puts $summary_stream "cells $cells"
puts $summary_stream [format "area %.1f um2" [expr { $cell_area + $macro_area }]]
puts $summary_stream "macros $macros"
puts $summary_stream [format "utilization %.1f percent of %.1f um2" $utilization $core_area]

# Count signal nets left without wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "signoff: $nets signal nets, $unrouted unrouted"
puts $summary_stream "nets $nets unrouted $unrouted"
if { $unrouted != 0 } {
  incr failures
}

# Count the router's DRC violations
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if { ![file exists $drc_report] } {
  puts "signoff: no router DRC report at $drc_report"
  incr failures
} else {
  set stream [open $drc_report r]
  set violations [regexp -all -line {^\s*violation type:} [read $stream]]
  close $stream
  puts "signoff: $violations router DRC violations"
  if { $violations != 0 } {
    incr failures
  }
}

# Time with extracted parasitics at both corners
set_propagated_clock [all_clocks]
read_spef [file join $::env(RESULTS_DIR) 6_final.spef]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "signoff: corner %s setup slack %.1f ps, hold slack %.1f ps" $corner $setup $hold]
  puts $summary_stream [format "corner %s setup %.1f ps hold %.1f ps" $corner $setup $hold]
  if { $setup < 0 || $hold < 0 } {
    incr failures
  }
}
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1

# Take the worst recovery and removal checks at both corners
# A unit without them has rst_ni untimed, which counts as a miss.
proc release_slack { delay corner } {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -path_group asynchronous -group_path_count 1]
  if { [llength $paths] == 0 } {
    return none
  }
  return [sta::format_time [[lindex $paths 0] slack] 1]
}
foreach corner $::env(CORNERS) {
  set recovery [release_slack max $corner]
  set removal [release_slack min $corner]
  puts "signoff: corner $corner recovery slack $recovery ps, removal slack $removal ps"
  puts $summary_stream "corner $corner recovery $recovery ps removal $removal ps"
  if { $recovery == "none" || $removal == "none" || $recovery < 0 || $removal < 0 } {
    incr failures
  }
}
report_checks -path_delay max -corner WC -path_group asynchronous -format full_clock_expanded -digits 1
report_checks -path_delay min -corner BC -path_group asynchronous -format full_clock_expanded -digits 1

close $summary_stream

# Fail on any miss
if { $failures != 0 } {
  puts "signoff: $design FAILED ($failures checks)"
  exit 1
}
puts "signoff: $design passed"
