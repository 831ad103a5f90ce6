// =============================================================================
// blr_reset_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

`include "blr_assert.svh"

module blr_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // ===========================================================================
  // Synchronizer
  // ===========================================================================
  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(ReleaseAfterHighEdge, $rose(rst_no) |-> $past(rst_ni))
  `BLR_ASSERT_IN_RESET(LowInReset, !rst_no)
  /* verilator lint_on SYNCASYNCNET */

endmodule
