# Standard cells from their Liberty files

yosys -import

set libs $::env(GATE_LIBS)
set output $::env(GATE_CELLS)

# Build each cell from its function and ff groups
foreach lib $libs {
  puts "cell_models: cells of [file tail $lib]"
  read_liberty -ignore_miss_func $lib
}

puts "cell_models: writing $output"
write_verilog -noattr $output
