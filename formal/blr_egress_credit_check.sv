// =============================================================================
// blr_egress_credit_check.sv : outbound credit counter checker
// =============================================================================

`include "blr_check.svh"

module blr_egress_credit_check
  import blr_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                credit_i,
    input logic                take_i,
    input logic                available_o,
    input logic [CREDIT_W-1:0] count_q
);

  // Credits returned less credits taken, one bit wider than the counter, so a
  // wrap of the counter shows as a mismatch
  logic [CREDIT_W:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (CREDIT_W + 1)'(credit_i) - (CREDIT_W + 1)'(take_i);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(EgressCreditExact, {1'b0, count_q} == held_q)
  `BLR_CHECK(EgressAvailableExact, available_o == (held_q != '0))
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind blr_egress_credit blr_egress_credit_check u_credit_check (.*);
