// Sweep cases of build T

`include "gfh_top_sweep_tests.svh"
