// =============================================================================
// blr_tag_pipe_decide_stage.sv : tag pipeline P4 stage and effect
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_decide_stage
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic p4_clk_i,
    input logic p5_clk_i,

    // Pass in P3
    input logic      p3_valid_i,
    input pass_t     p3_pass_i,
    input pass_ctx_t p3_ctx_i,
    input lookup_t   p4_lookup_i,

    // Partition lookup
    output logic        [       PART_W-1:0] part_lookup_o,
    input  logic        [         WAYS-1:0] part_mask_i,
    input  logic signed [QUOTA_SLACK_W-1:0] part_slack_i,

    // Configuration
    input logic            alloc_en_i,
    input logic            stash_en_i,
    input logic [WAYS-1:0] gated_ways_i,
    input logic [WAYS-1:0] drain_ways_i,

    // Resources, each already net of the pass in P5
    input logic [        BANKS-1:0] bankq_free_i,
    input logic [        BANKS-1:0] bank_drain_free_i,
    input logic                     snp_q_free_i,
    input logic [MEM_RD_FREE_W-1:0] mem_rd_free_i,
    input logic [  WBB_ENTRIES-1:0] wbb_free_i,
    input logic                     bi_free_i,
    input logic [    HOME_ID_W-1:0] bi_free_idx_i,

    // Pass in P4
    output logic         p4_valid_o,
    output pass_t        p4_pass_o,
    output quota_delta_t quota_delta_o,

    // Effect of the pass in P5
    output effect_t p5_effect_o,
    output effect_t p5_flags_o
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  logic p4_valid_q;
  pass_t p4_q;
  pass_ctx_t p4_ctx_q;
  effect_t p5_effect_q, p5_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_i;
    end
  end

  always_ff @(posedge p4_clk_i) begin
    p4_q     <= p3_pass_i;
    p4_ctx_q <= p3_ctx_i;
  end

  // ===========================================================================
  // P4: decision
  // ===========================================================================
  effect_t p4_effect;
  quota_delta_t quota_delta_d, quota_delta_q;

  assign part_lookup_o = p4_ctx_q.part;

  blr_tag_pipe_decide u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (p4_valid_q),
      .pass_i           (p4_q),
      .ctx_i            (p4_ctx_q),
      .lookup_i         (p4_lookup_i),
      .alloc_en_i       (alloc_en_i),
      .stash_en_i       (stash_en_i),
      .gated_ways_i     (gated_ways_i),
      .drain_ways_i     (drain_ways_i),
      .part_mask_i      (part_mask_i),
      .part_slack_i     (part_slack_i),
      .bankq_free_i     (bankq_free_i),
      .bank_drain_free_i(bank_drain_free_i),
      .snp_q_free_i     (snp_q_free_i),
      .mem_rd_free_i    (mem_rd_free_i),
      .wbb_free_i       (wbb_free_i),
      .bi_free_i        (bi_free_i),
      .bi_free_idx_i    (bi_free_idx_i),
      .quota_delta_i    (quota_delta_q),
      .effect_o         (p4_effect)
  );

  // The occupancy delta that the pass entering P5 makes in the partition of
  // the pass entering P4 is registered here, so the P4 quota test starts at
  // a flop. The delta is zero for a pass that does not complete.
  always_comb begin
    quota_delta_d.inc = p4_effect.held.occ_inc && (p4_effect.held.occ_inc_part == p3_ctx_i.part);
    for (int unsigned w = 0; w < WAYS; w++) begin
      quota_delta_d.dec[w] = p4_effect.held.occ_dec[w] &&
                             (p4_effect.held.occ_dec_part[w] == p3_ctx_i.part);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quota_delta_q <= '0;
    else quota_delta_q <= quota_delta_d;
  end

  // ===========================================================================
  // P5 effect
  // ===========================================================================
  // The flags leave reset flops that are cleared while P5 is empty. The
  // payload loads only with a pass, and the result stage masks it.
  localparam effect_t EffectFlags = effect_flags();

  always_ff @(posedge p5_clk_i) begin
    p5_effect_q <= p4_effect;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p5_flags_q <= '0;
    else p5_flags_q <= p4_valid_q ? (p4_effect & EffectFlags) : '0;
  end

  assign p4_valid_o    = p4_valid_q;
  assign p4_pass_o     = p4_q;
  assign quota_delta_o = quota_delta_q;
  assign p5_effect_o   = p5_effect_q;
  assign p5_flags_o    = p5_flags_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  for (genvar w = 0; w < WAYS; w++) begin : g_gated_check
    `BLR_ASSERT(a_gated_way_read_empty,
                !(p4_valid_q && !p4_lookup_i.fatal && gated_ways_i[w] && p4_lookup_i.tag[w].valid))
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
