// =============================================================================
// blr_tag_pipe_lookup_stage.sv : tag pipeline P3 lookup and P4 register
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_lookup_stage
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic p4_clk_i,

    // Pass in P3
    input logic                    p3_valid_i,
    input pass_kind_e              p3_kind_i,
    input line_addr_t              p3_addr_i,
    input set_t                    p3_set_i,
    input logic       [PART_W-1:0] p3_part_i,
    input tag_row_t                p3_tag_row_i,
    input sf_row_t                 p3_sf_row_i,

    // Forward from the pass ahead on the same set
    input logic                  fwd_tag_i,
    input tag_entry_t [WAYS-1:0] fwd_tag_row_i,
    input logic                  fwd_sf_i,
    input sf_entry_t  [WAYS-1:0] fwd_sf_row_i,
    input logic                  fwd_removed_i,

    // Lookup of the pass in P4
    output lookup_t p4_lookup_o
);

  // ===========================================================================
  // P3: ECC, compare and SF slot
  // ===========================================================================
  lookup_t p3_lookup, p3_result;

  blr_tag_pipe_lookup u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (p3_valid_i),
      .kind_i       (p3_kind_i),
      .addr_i       (p3_addr_i),
      .set_i        (p3_set_i),
      .part_i       (p3_part_i),
      .tag_row_i    (p3_tag_row_i),
      .sf_row_i     (p3_sf_row_i),
      .fwd_tag_i    (fwd_tag_i),
      .fwd_tag_row_i(fwd_tag_row_i),
      .fwd_sf_i     (fwd_sf_i),
      .fwd_sf_row_i (fwd_sf_row_i),
      .lookup_o     (p3_lookup)
  );

  always_comb begin
    p3_result         = p3_lookup;
    p3_result.removed = fwd_removed_i;
  end

  // ===========================================================================
  // P4 lookup register
  // ===========================================================================
  lookup_t p4_lookup_q;

  always_ff @(posedge p4_clk_i) begin
    p4_lookup_q <= p3_result;
  end

  assign p4_lookup_o = p4_lookup_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Only a request or stash-clear pass can find its line removed ahead.
  `BLR_ASSERT(a_removed_tracker_pass,
              !(p3_valid_i && fwd_removed_i) || (p3_kind_i == PASS_REQ) ||
                  (p3_kind_i == PASS_STASH_CLEAR))

endmodule
