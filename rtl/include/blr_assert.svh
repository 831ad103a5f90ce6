// =============================================================================
// blr_assert.svh : assertion macros
// =============================================================================

`ifndef BLR_ASSERT_SVH
`define BLR_ASSERT_SVH

// Synthesis and formal front ends that lack concurrent SVA define BLR_NO_SVA.
`ifndef BLR_NO_SVA

// Concurrent property, checked on every clock outside reset
`define BLR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal never unknown outside reset
`define BLR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Expression that must hold while reset is asserted. It samples at the
// falling clock edge: a simulator applies an asynchronous reset that was
// already low at time zero only at the first rising edge, which a rising-edge
// sample would see before the reset takes effect. Time zero is skipped
// because the clock's first value can look like a falling edge.
`define BLR_ASSERT_IN_RESET(name, expr, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(negedge clk) ($time != 0) && !(rst_n) |-> (expr)) \
    else $error("%m: assertion %s failed", `"name`");

// Cover point
`define BLR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else

`define BLR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BLR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define BLR_ASSERT_IN_RESET(name, expr, clk = clk_i, rst_n = rst_ni)
`define BLR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
