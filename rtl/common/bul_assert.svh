// Assertion macros

`ifndef BUL_ASSERT_SVH
`define BUL_ASSERT_SVH

`ifdef BUL_SYNTH
`define BUL_ASSERT(name, prop, clk, rst_n)
`define BUL_ASSERT_KNOWN(name, sig, clk, rst_n)
`else
// Check a property on every clock outside reset
`define BUL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

// Check that a signal carries no X or Z outside reset
`define BUL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");
`endif

`endif
