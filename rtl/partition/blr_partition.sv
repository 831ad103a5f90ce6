// =============================================================================
// blr_partition.sv : partition masks, quotas and monitors
// =============================================================================

`include "blr_assert.svh"

module blr_partition
  import blr_pkg::*;
#(
    parameter int unsigned OCC_W = QUOTA_W,
    parameter int unsigned BW_W  = BW_CNT_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [PARTS-1:0][ WAYS-1:0] part_mask_i,
    input logic [PARTS-1:0][OCC_W-1:0] part_quota_i,

    // Occupancy deltas: one insert, and the evicted ways of one pass
    input logic                          occ_inc_valid_i,
    input logic [PART_W-1:0]             occ_inc_part_i,
    input logic [  WAYS-1:0]             occ_dec_ways_i,
    input logic [  WAYS-1:0][PART_W-1:0] occ_dec_part_i,

    // Memory traffic pulses
    input logic              bw_rd_valid_i,
    input logic [PART_W-1:0] bw_rd_part_i,
    input logic              bw_wr_valid_i,
    input logic [PART_W-1:0] bw_wr_part_i,

    // Lookup
    input  logic        [       PART_W-1:0] lookup_part_i,
    output logic        [         WAYS-1:0] lookup_mask_o,
    output logic signed [QUOTA_SLACK_W-1:0] lookup_slack_o,

    // Monitors
    output logic [PARTS-1:0][OCC_W-1:0] occ_o,
    output logic [PARTS-1:0]            at_quota_o,
    output logic [PARTS-1:0][ BW_W-1:0] bw_rd_cnt_o,
    output logic [PARTS-1:0][ BW_W-1:0] bw_wr_cnt_o
);

  localparam int unsigned LINES = SETS * WAYS;

  // ===========================================================================
  // Occupancy counters and quota slack
  // ===========================================================================
  localparam int unsigned DecW = $clog2(WAYS + 1);
  localparam int unsigned DiffW = OCC_W + 2;
  localparam int SlackMin = -2;
  localparam int SlackMax = WAYS;

  typedef logic signed [QUOTA_SLACK_W-1:0] slack_t;
  typedef logic signed [DiffW-1:0] diff_t;

  logic [PARTS-1:0][OCC_W-1:0] occ_d, occ_q;
  logic [PARTS-1:0] at_quota_d, at_quota_q;
  slack_t [PARTS-1:0] slack_d, slack_q;
  logic [PARTS-1:0] inc_hit;
  logic [PARTS-1:0][WAYS-1:0] dec_vec;
  logic [PARTS-1:0][DecW-1:0] dec_count;
  diff_t [PARTS-1:0] diff;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      inc_hit[p]   = occ_inc_valid_i && (occ_inc_part_i == PART_W'(p));
      dec_count[p] = '0;
      for (int w = 0; w < WAYS; w++) begin
        dec_vec[p][w] = occ_dec_ways_i[w] && (occ_dec_part_i[w] == PART_W'(p));
        dec_count[p]  = dec_count[p] + DecW'(dec_vec[p][w]);
      end
      occ_d[p] = occ_q[p] + OCC_W'(inc_hit[p]) - OCC_W'(dec_count[p]);

      // The pipeline compares the slack with the delta of the pass that
      // the counters do not show yet, so the clamp keeps every answer. The
      // quota is taken from the counter before the delta is added, to keep
      // the two long adds side by side.
      at_quota_d[p] = occ_d[p] >= part_quota_i[p];
      diff[p] = diff_t'({2'b00, occ_q[p]}) - diff_t'({2'b00, part_quota_i[p]}) +
          diff_t'(inc_hit[p]) - diff_t'({1'b0, dec_count[p]});
      if (diff[p] < diff_t'(SlackMin)) slack_d[p] = slack_t'(SlackMin);
      else if (diff[p] > diff_t'(SlackMax)) slack_d[p] = slack_t'(SlackMax);
      else slack_d[p] = slack_t'(diff[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q      <= '0;
      at_quota_q <= '0;
      slack_q    <= {PARTS{slack_t'(SlackMin)}};
    end else begin
      occ_q      <= occ_d;
      at_quota_q <= at_quota_d;
      slack_q    <= slack_d;
    end
  end

  assign occ_o          = occ_q;
  assign at_quota_o     = at_quota_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================
  assign lookup_mask_o  = part_mask_i[lookup_part_i];
  assign lookup_slack_o = slack_q[lookup_part_i];

  // ===========================================================================
  // Bandwidth monitors
  // ===========================================================================
  // The pulses are registered first and one shared incrementer per direction
  // updates the selected counter, to keep 64 adders out of the block.
  logic bw_rd_valid_q, bw_wr_valid_q;
  logic [PART_W-1:0] bw_rd_part_q, bw_wr_part_q;
  logic [PARTS-1:0][BW_W-1:0] bw_rd_cnt_q, bw_wr_cnt_q;
  logic [BW_W-1:0] bw_rd_next, bw_wr_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_rd_valid_q <= 1'b0;
      bw_wr_valid_q <= 1'b0;
      bw_rd_part_q  <= '0;
      bw_wr_part_q  <= '0;
    end else begin
      bw_rd_valid_q <= bw_rd_valid_i;
      bw_wr_valid_q <= bw_wr_valid_i;
      bw_rd_part_q  <= bw_rd_part_i;
      bw_wr_part_q  <= bw_wr_part_i;
    end
  end

  assign bw_rd_next = bw_rd_cnt_q[bw_rd_part_q] + BW_W'(1);
  assign bw_wr_next = bw_wr_cnt_q[bw_wr_part_q] + BW_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_rd_cnt_q <= '0;
      bw_wr_cnt_q <= '0;
    end else begin
      if (bw_rd_valid_q) bw_rd_cnt_q[bw_rd_part_q] <= bw_rd_next;
      if (bw_wr_valid_q) bw_wr_cnt_q[bw_wr_part_q] <= bw_wr_next;
    end
  end

  assign bw_rd_cnt_o = bw_rd_cnt_q;
  assign bw_wr_cnt_o = bw_wr_cnt_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < PARTS; p++) begin : g_check
    `BLR_ASSERT(a_occ_no_underflow,
                (OCC_W + 1)'(occ_q[p]) + (OCC_W + 1)'(inc_hit[p]) >= (OCC_W + 1)'(dec_count[p]))
    `BLR_ASSERT(a_occ_no_overflow, !(inc_hit[p] && dec_count[p] == '0 && occ_q[p] >= OCC_W'(LINES)))
  end
  `BLR_COVER(c_multi_dec, $countones(occ_dec_ways_i) > 1)
  `BLR_ASSERT_KNOWN(a_inc_known, occ_inc_valid_i)
  `BLR_ASSERT_KNOWN(a_dec_known, occ_dec_ways_i)
  `BLR_ASSERT_KNOWN(a_bw_rd_known, bw_rd_valid_i)
  `BLR_ASSERT_KNOWN(a_bw_wr_known, bw_wr_valid_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
