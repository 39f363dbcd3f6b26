# Guadalupe-FH timing constraints

# Clock at 600 MHz
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk_i]

# Clock uncertainty
# Setup keeps 50 ps (3% of the period) for clock jitter and for on-chip
# variation that the slow and fast corners do not cover. Hold keeps 20 ps for
# skew variation between launch and capture, since jitter moves both edges of
# a hold check alike.
set_clock_uncertainty -setup 50 [get_clocks clk]
set hold_uncertainty 20
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Whole block or one unit
set whole_block [expr {[lsearch -exact {gfh_top_u gfh_top_t} $::env(DESIGN_NAME)] >= 0}]

# Port budgets
# Logic outside a port takes at most 30% of the period (500 ps). In a unit run
# every budget counts from the clock as it reaches the unit's registers, which
# one register's clock pin stands for, because the units hang off one balanced
# tree and an input comes from a register clocked as late as this unit's own.
# An output must not change before the hold uncertainty has passed, and an
# input is credited with that earliest arrival, so hold between two units is
# met when each unit meets it in its own run.
set io_max [expr {round(0.3 * $clk_period)}]
set io_min $hold_uncertainty
proc io_reference {} {
  if {[lsearch -exact {gfh_top_u gfh_top_t} $::env(DESIGN_NAME)] >= 0} {
    return {}
  }
  return [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk {*}[io_reference] $data_inputs
set_input_delay -min $io_min -clock clk {*}[io_reference] $data_inputs
set_output_delay -max $io_max -clock clk {*}[io_reference] [all_outputs]
set_output_delay -min 0 -clock clk {*}[io_reference] [all_outputs]

# Reset
# The whole block releases rst_ni through the gfh_rst_sync synchronizers, so
# the port itself is not timed there, and syn/reset.tcl times the release from
# each synchronizer branch. In a unit run rst_ni stands for such a branch flop,
# so it keeps the port budgets and its release is timed as recovery and removal.
if {$whole_block} {
  set_false_path -from [get_ports rst_ni]
}

# Paths kept between units
# The timing section of the specification splits the period on each such path.
# A unit run gives the port on each side the other side's share as its external
# delay in place of the port budget above. Each list names the ports of one
# unit, so a port of the same name in another unit keeps the port budget.
proc unit_ports {unit names} {
  if {$::env(DESIGN_NAME) ne $unit} {
    return {}
  }
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      error "constraint.sdc: $unit has no port $name"
    }
    lappend ports {*}$found
  }
  return $ports
}

# Drive a path out of the unit, leaving the taker's share as output delay
proc driver_ports {unit names taker_share} {
  set ports [unit_ports $unit $names]
  if {[llength $ports] > 0} {
    set_output_delay -max $taker_share -clock clk {*}[io_reference] $ports
  }
}

# Take a path into the unit after the driver's share
proc taker_ports {unit names driver_share} {
  set ports [unit_ports $unit $names]
  if {[llength $ports] > 0} {
    set_input_delay -max $driver_share -clock clk {*}[io_reference] $ports
  }
}

# Learned session
set learn_share 1100
driver_ports gfh_arb {learn_valid_o learn_o} [expr {$clk_period - $learn_share}]
taker_ports gfh_rcv {learn_valid_i learn_i} $learn_share

# Live message and hold drain, read from the driver's queue head
set queue_share 350
driver_ports gfh_arb {live_valid_o live_o} [expr {$clk_period - $queue_share}]
taker_ports gfh_merge {live_valid_i live_i} $queue_share
driver_ports gfh_hold {drain_valid_o drain_o} [expr {$clk_period - $queue_share}]
taker_ports gfh_merge {hold_drain_valid_i hold_drain_i} $queue_share

# Readies, the frame event take and the step of N, driven by gfh_merge
set merge_share 1167
driver_ports gfh_merge {live_ready_o frame_ready_o hold_drain_ready_o hold_step_o hold_load_o} \
  [expr {$clk_period - $merge_share}]
taker_ports gfh_arb {live_ready_i frame_ready_i} $merge_share
taker_ports gfh_hold {drain_ready_i step_i load_i} $merge_share

# Hold writes of gfh_merge and the answers of gfh_hold in the same cycle
# The beats leave the lane head registers of gfh_merge and keep the port
# budget. The valids and windows, which gfh_merge works out late, reach
# gfh_hold by 850 ps and go only into its write ports. gfh_hold answers a
# refusal by 700 ps from decisions it made a cycle ahead for the heads the
# merge could offer, picked by the moved flags, and its readies by 870 ps
# from the framing of the beats and its free cells. gfh_merge takes each in
# the rest of the period.
set write_share 850
set answer_share 700
set ready_share 870
driver_ports gfh_merge {hold_live_valid_o hold_live_window_o
  hold_replay_valid_o hold_replay_window_o} [expr {$clk_period - $write_share}]
taker_ports gfh_hold {live_valid_i live_window_i replay_valid_i replay_window_i} $write_share
driver_ports gfh_hold {live_refuse_o live_stored_o replay_refuse_o replay_stored_o} \
  [expr {$clk_period - $answer_share}]
taker_ports gfh_merge {hold_live_refuse_i hold_live_stored_i
  hold_replay_refuse_i hold_replay_stored_i} $answer_share
driver_ports gfh_hold {live_ready_o replay_ready_o} [expr {$clk_period - $ready_share}]
taker_ports gfh_merge {hold_live_ready_i hold_replay_ready_i} $ready_share

# Heads of the next cycle, from the lane spares or the messages entering the lanes
set ahead_share 700
driver_ports gfh_merge {hold_live_ahead_o hold_replay_ahead_o} [expr {$clk_period - $ahead_share}]
taker_ports gfh_hold {live_ahead_i replay_ahead_i} $ahead_share

# Output position, into the hold of the sequencer ports
# next_o leaves a register of gfh_merge with no logic behind it, so its share
# is the clock-to-output and the route. gfh_seq compares it with next of the
# last cycle, and the hold that follows gates its results.
set next_share 300
driver_ports gfh_merge {next_o} [expr {$clk_period - $next_share}]
taker_ports gfh_seq {next_i} $next_share

# Classification results, from the decision of gfh_seq into the line readers
set result_share 1167
driver_ports gfh_seq {result_o} [expr {$clk_period - $result_share}]
taker_ports gfh_arb {result_i} $result_share

# Offer mark of gfh_seq_offer and the offer edits of gfh_seq in the same cycle
# The mark leaves the ready entries of gfh_seq_offer through the pick of the
# lowest by 700 ps. gfh_seq works out behind the decision of its ports where
# the marked entry stands after the edit of the cycle, and gives the mark, its
# range and the moves by 1,450 ps. gfh_seq_offer takes them straight into
# registers.
set mark_share 700
set edit_share 1450
driver_ports gfh_seq_offer {mark_valid_o mark_index_o} [expr {$clk_period - $mark_share}]
taker_ports gfh_seq {mark_valid_i mark_index_i} $mark_share
driver_ports gfh_seq {mark_taken_o mark_range_o edit_o moved_down_o moved_up_o renewed_o joined_o} \
  [expr {$clk_period - $edit_share}]
taker_ports gfh_seq_offer {mark_taken_i mark_range_i edit_i moved_down_i moved_up_i renewed_i
  joined_i} $edit_share
