// =============================================================================
// blr_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

`include "blr_assert.svh"

module blr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  // ===========================================================================
  // Latch model
  // ===========================================================================
  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The gate has no reset, so the checks run from the first clock edge.
  `BLR_ASSERT_KNOWN(EnableKnown, {enable_i, test_en_i}, clk_i, 1'b1)
  `BLR_ASSERT(TestForcesOn, test_en_i |-> enable_latch, clk_i, 1'b1)
`endif

endmodule
