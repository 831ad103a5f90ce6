// =============================================================================
// blr_check.svh : checker assertion macros for simulation and proofs
// =============================================================================

`ifndef BLR_CHECK_SVH
`define BLR_CHECK_SVH

`include "blr_assert.svh"

// The proofs read the design with BLR_NO_SVA, because Yosys takes no
// implication or sequence, so a checker property is written as one expression
// and given its own assert there.
`ifdef BLR_FORMAL
`define BLR_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define BLR_ENV(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define BLR_CHECK(name, prop) `BLR_ASSERT(name, prop)
`define BLR_ENV(name, prop)
`endif

`endif
