// =============================================================================
// blr_egress_credit.sv : outbound link credit counter
// =============================================================================

`include "blr_assert.svh"

module blr_egress_credit
  import blr_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic credit_i,
    input  logic take_i,
    output logic available_o
);

  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;

  // Outbound credits start at zero and arrive from the mesh stop after reset
  logic [CREDIT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CREDIT_W'(credit_i) - CREDIT_W'(take_i);
    end
  end

  assign available_o = count_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(CreditKnown_A, credit_i)
  `BLR_ASSERT(TakeHasCredit_A, !take_i || count_q != '0)
  `BLR_ASSERT(NoOverflow_A, !credit_i || take_i || count_q != CREDIT_MAX)
  /* verilator lint_on SYNCASYNCNET */

endmodule
