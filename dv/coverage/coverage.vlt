// Coverage control

`verilator_config

// Testbench and models
coverage_off -file "dv/*"
