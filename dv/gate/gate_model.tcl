# Gate-level simulation model from a synthesized netlist

yosys -import

set libs $::env(GATE_LIBS)
set macros $::env(GATE_MACROS)
set netlist $::env(GATE_NETLIST)
set top $::env(GATE_TOP)
set model $::env(GATE_MODEL)
set name [expr {[info exists ::env(GATE_NAME)] ? $::env(GATE_NAME) : $top}]

# Build each standard cell from the function and ff groups of its Liberty file
# Cells without a function (the clock gates) are skipped, so a netlist that uses one
# fails the hierarchy check below instead of simulating a guess.
foreach lib $libs {
  puts "gate_model: cells of [file tail $lib]"
  read_liberty -ignore_miss_func $lib
}

# Keep the memory macros as black boxes for their own simulation models
foreach macro $macros {
  read_verilog -lib $macro
}

# Read the netlist and flatten it down to gates and flops
puts "gate_model: reading $netlist"
read_verilog $netlist
hierarchy -check -top $top
setattr -mod -unset keep_hierarchy
flatten
opt_clean -purge

# Fold constants and merge identical gates to cut the size of the model
# Every flop stays, because -keepdc leaves apart flops that have no initial value.
opt_expr -keepdc
opt_merge -keepdc
opt_clean -purge
tee -o $model.stat stat

# Write the model with the ports of the top module, renamed to sit beside its RTL if asked
if {$name ne $top} {
  yosys rename $top $name
}
puts "gate_model: writing $name to $model"
write_verilog -noattr $model
