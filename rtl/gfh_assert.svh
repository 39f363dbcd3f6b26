// Assertion macros

`ifndef GFH_ASSERT_SVH
`define GFH_ASSERT_SVH

// Concurrent assertions are left out of synthesis and of the Yosys elaboration check.
`ifndef SYNTHESIS

`define GFH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define GFH_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define GFH_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GFH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `GFH_ASSERT(name, !$isunknown(sig), clk, rst_n)

// A valid that is not taken stays up with its payload unchanged
`define GFH_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `GFH_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define GFH_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `GFH_ASSERT(name, $onehot0(sig), clk, rst_n)

`else

`define GFH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GFH_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define GFH_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define GFH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define GFH_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define GFH_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
