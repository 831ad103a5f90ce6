// =============================================================================
// blr_clock_gate_warm.sv : clock gate held open after reset
// =============================================================================

`include "blr_assert.svh"

module blr_clock_gate_warm #(
    parameter int unsigned WARM_CYCLES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    input  logic test_en_i,
    output logic clk_o
);

  if (WARM_CYCLES == 0) begin : g_bad_warm
    $error("blr_clock_gate_warm: WARM_CYCLES must be at least 1");
  end

  // ===========================================================================
  // Warm-up
  // ===========================================================================
  // The clock runs in reset and for WARM_CYCLES cycles after it, so the
  // gated flops leave their reset values before the enable takes over.
  logic [WARM_CYCLES-1:0] warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '1;
    end else begin
      warm_q <= WARM_CYCLES'(warm_q << 1);
    end
  end

  // ===========================================================================
  // Gate
  // ===========================================================================
  blr_clock_gate u_gate (
      .clk_i    (clk_i),
      .enable_i (enable_i || warm_q[WARM_CYCLES-1]),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(EnableKnown, enable_i)
  `BLR_COVER(WarmEnds, $fell(warm_q[WARM_CYCLES-1]))
  /* verilator lint_on SYNCASYNCNET */

endmodule
