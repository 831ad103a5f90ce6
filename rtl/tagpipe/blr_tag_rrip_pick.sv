// =============================================================================
// blr_tag_rrip_pick.sv : SRRIP victim choice over one set
// =============================================================================

`include "blr_assert.svh"

module blr_tag_rrip_pick
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input way_vec_t                 cand_i,
    input way_vec_t                 invalid_i,
    input logic     [WAYS-1:0][1:0] rrpv_i,

    output logic           found_o,
    output way_vec_t       way_o,
    output way_t           index_o,
    output logic           aged_o,
    output logic     [1:0] age_o
);

  // ===========================================================================
  // Level vectors
  // ===========================================================================
  way_vec_t free;
  way_vec_t level3, level2, level1, level0;

  always_comb begin
    free = cand_i & invalid_i;
    for (int unsigned w = 0; w < WAYS; w++) begin
      level3[w] = cand_i[w] && (rrpv_i[w] == 2'd3);
      level2[w] = cand_i[w] && (rrpv_i[w] == 2'd2);
      level1[w] = cand_i[w] && (rrpv_i[w] == 2'd1);
      level0[w] = cand_i[w] && (rrpv_i[w] == 2'd0);
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================
  // An invalid candidate is taken first and ages nothing, so the levels only
  // matter when every candidate is valid. Otherwise the first
  // candidate at the highest level wins, and every candidate ages by the
  // distance of that level from RRPV_MAX.
  way_vec_t best;

  always_comb begin
    aged_o = 1'b1;
    if (|free) begin
      best   = free;
      aged_o = 1'b0;
      age_o  = 2'd0;
    end else if (|level3) begin
      best  = level3;
      age_o = 2'd0;
    end else if (|level2) begin
      best  = level2;
      age_o = 2'd1;
    end else if (|level1) begin
      best  = level1;
      age_o = 2'd2;
    end else begin
      best   = level0;
      aged_o = |level0;
      age_o  = 2'd3;
    end
  end

  blr_prio_enc #(
      .N(WAYS)
  ) u_first (
      .in_i    (best),
      .onehot_o(way_o),
      .index_o (index_o),
      .valid_o (found_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `BLR_ASSERT(a_way_onehot, $onehot0(way_o))
  `BLR_ASSERT(a_way_is_candidate, (way_o & ~cand_i) == '0)
  `BLR_ASSERT(a_found_has_way, found_o == (cand_i != '0))

endmodule
