# Guadalupe-FH timing constraints

# Clock at 600 MHz
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port budgets
# Logic outside a port takes at most 30% of the period (500 ps). An input is
# launched by a flop on the same clock tree, so it arrives no earlier than the
# insertion delay plus clock-to-q, taken as 20% (333 ps). With a floor of zero
# every input to a flop or RAM fails hold once the clock is propagated.
# Outputs need no hold time beyond the clock edge (minimum 0).
set io_max [expr {round(0.3 * $clk_period)}]
set input_min [expr {round(0.2 * $clk_period)}]
set output_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset
# rst_ni asserts asynchronously and is released through the gfh_rst_sync
# synchronizers, so the port itself is not timed. The release from each
# synchronizer branch is timed as a recovery and removal check.
set_false_path -from [get_ports rst_ni]

# Paths between units kept without a flop
# The timing section of the specification splits the period on each such path.
# A unit run gives the port on each side the other side's share as its external
# delay in place of the port budget above. The whole block has none of these ports.
set learn_driver_share 1100
set learn_outputs [get_ports -quiet {learn_valid_o learn_o*}]
if {[llength $learn_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $learn_driver_share}] -clock clk $learn_outputs
}
set learn_inputs [get_ports -quiet {learn_valid_i learn_i*}]
if {[llength $learn_inputs] > 0} {
  set_input_delay -max $learn_driver_share -clock clk $learn_inputs
}

# Live messages and the hold drain, read from the driver's queue head
set queue_driver_share 350
set queue_outputs [get_ports -quiet {live_valid_o live_o* drain_valid_o drain_o*}]
if {[llength $queue_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $queue_driver_share}] -clock clk $queue_outputs
}
set queue_inputs [get_ports -quiet {live_valid_i live_i* hold_drain_valid_i hold_drain_i*}]
if {[llength $queue_inputs] > 0} {
  set_input_delay -max $queue_driver_share -clock clk $queue_inputs
}

# Readies, the frame event take and the step of N, driven by gfh_merge
set merge_driver_share 1167
set merge_outputs [get_ports -quiet {live_ready_o frame_ready_o hold_drain_ready_o hold_step_o hold_load_o}]
if {[llength $merge_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $merge_driver_share}] -clock clk $merge_outputs
}
set merge_inputs [get_ports -quiet {live_ready_i frame_ready_i drain_ready_i step_i load_i}]
if {[llength $merge_inputs] > 0} {
  set_input_delay -max $merge_driver_share -clock clk $merge_inputs
}
