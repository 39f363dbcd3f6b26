# Sign-off checks of the routed design

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set design $::env(DESIGN_NAME)
set failures 0
puts "signoff: $design, routed design loaded"

# Count signal nets left without wires
set block [ord::get_db_block]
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
  if { $setup < 0 || $hold < 0 } {
    incr failures
  }
}
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1

# Fail on any miss
if { $failures != 0 } {
  puts "signoff: $design FAILED ($failures checks)"
  exit 1
}
puts "signoff: $design passed"
