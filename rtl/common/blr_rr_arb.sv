// =============================================================================
// blr_rr_arb.sv : round-robin arbiter, one grant per cycle
// =============================================================================

`include "blr_assert.svh"

module blr_rr_arb #(
    parameter  int unsigned N       = 4,
    parameter  int unsigned GROUP   = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] req_i,
    input  logic               advance_i,
    output logic [      N-1:0] grant_o,
    output logic [INDEX_W-1:0] grant_index_o,
    output logic               grant_valid_o
);

  // ===========================================================================
  // Masked and plain picks
  // ===========================================================================
  // mask_q holds the requesters above the last advanced grant. The masked
  // pick wins when any of them requests, otherwise the pick wraps to the
  // lowest requester.
  logic [      N-1:0] mask_q;
  logic [      N-1:0] mask_d;
  logic [      N-1:0] masked_onehot;
  logic [INDEX_W-1:0] masked_index;
  logic               masked_valid;
  logic [      N-1:0] plain_onehot;
  logic [INDEX_W-1:0] plain_index;
  logic               plain_valid;

  blr_prio_enc #(
      .N    (N),
      .GROUP(GROUP)
  ) u_masked (
      .in_i    (req_i & mask_q),
      .onehot_o(masked_onehot),
      .index_o (masked_index),
      .valid_o (masked_valid)
  );

  blr_prio_enc #(
      .N    (N),
      .GROUP(GROUP)
  ) u_plain (
      .in_i    (req_i),
      .onehot_o(plain_onehot),
      .index_o (plain_index),
      .valid_o (plain_valid)
  );

  assign grant_o       = masked_valid ? masked_onehot : plain_onehot;
  assign grant_index_o = masked_valid ? masked_index : plain_index;
  assign grant_valid_o = plain_valid;

  // ===========================================================================
  // Pointer
  // ===========================================================================
  assign mask_d[0]     = 1'b0;

  for (genvar i = 1; i < N; i++) begin : g_mask
    assign mask_d[i] = grant_index_o < INDEX_W'(i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= mask_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ReqKnown, req_i)
  `BLR_ASSERT_KNOWN(AdvanceKnown, advance_i)
  `BLR_ASSERT(GrantOneHot, $onehot0(grant_o))
  `BLR_ASSERT(GrantIsRequested, (grant_o & ~req_i) == '0)
  `BLR_ASSERT(GrantWhenRequested, |req_i |-> |grant_o)
  `BLR_ASSERT(IndexMatchesGrant, grant_valid_o |-> grant_o[grant_index_o])
  `BLR_COVER(Wrap, grant_valid_o && !masked_valid && mask_q != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
