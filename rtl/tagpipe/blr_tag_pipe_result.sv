// =============================================================================
// blr_tag_pipe_result.sv : tag pipeline P5 stage, hold and outputs
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_result
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic p5_clk_i,

    // Passes behind
    input logic  p2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The hold reads the set, kind and address, the bank block the set and kill flag
    input pass_t p2_pass_i,
    input logic  p3_valid_i,
    input pass_t p3_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pass in P4 and effect of the pass in P5
    input logic    p4_valid_i,
    input pass_t   p4_pass_i,
    input effect_t p5_effect_i,
    input effect_t p5_flags_i,

    // Pass in P5
    output logic    p5_valid_o,
    output pass_t   p5_pass_o,
    output effect_t effect_o,

    // Hold of the completed pass
    output logic hold_match_o,
    output fwd_t hold_o,

    // Bank the pick skips
    output logic [BANKS-1:0] block_bank_o,

    // Pass outcome
    output pass_result_t pass_result_o,

    // Data-bank reads, all to the bank of the pass
    output logic        [PASS_BANK_CMDS-1:0] bank_cmd_valid_o,
    output bank_t                            bank_cmd_bank_o,
    output bank_cmd_t   [PASS_BANK_CMDS-1:0] bank_cmd_o,
    output bank_drain_t                      bank_drain_o,

    // Snoop request and memory read
    output snp_req_t    snp_req_o,
    output mem_rd_req_t mem_rd_o,

    // WBB reservations and the entries the memory port gives them
    output wbb_lane_t [WBB_LANES-1:0]            wbb_rsv_o,
    input  logic      [WBB_LANES-1:0][WBB_W-1:0] wbb_rsv_idx_i,
    output wbb_lane_t [     WAYS-1:0]            wbb_drain_o,
    input  logic      [     WAYS-1:0][WBB_W-1:0] wbb_drain_idx_i,

    // Back-invalidation
    output bi_create_t bi_create_o,

    // Line of a scrub check read
    output scrub_line_t scrub_line_o,

    // Occupancy and bandwidth
    output logic                          occ_inc_valid_o,
    output logic [PART_W-1:0]             occ_inc_part_o,
    output logic [  WAYS-1:0]             occ_dec_ways_o,
    output logic [  WAYS-1:0][PART_W-1:0] occ_dec_part_o,
    output logic                          bw_rd_valid_o,
    output logic [PART_W-1:0]             bw_rd_part_o,
    output logic                          bw_wr_valid_o,
    output logic [PART_W-1:0]             bw_wr_part_o,

    // Events
    output logic evt_rd_hit_o,
    output logic evt_rd_miss_o,
    output logic evt_wr_hit_o,
    output logic evt_wr_miss_o,
    output logic evt_evict_o,
    output logic evt_bi_o,
    output logic evt_replay_o,

    // Errors
    output err_report_t tag_err_o,
    output err_report_t sf_err_o
);

  // ===========================================================================
  // P5 registers
  // ===========================================================================
  logic  p5_valid_q;
  pass_t p5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_i;
    end
  end

  always_ff @(posedge p5_clk_i) begin
    p5_q <= p4_pass_i;
  end

  assign p5_valid_o = p5_valid_q;
  assign p5_pass_o  = p5_q;

  // ===========================================================================
  // P5 effect
  // ===========================================================================
  // The P5 flags leave reset flops that are cleared while P5 is empty, and
  // the payload that only a flag qualifies skips the P5 valid. The other
  // payload reads as zero while P5 is empty. This keeps p5_valid_q off the
  // paths through the resource offers back into P4.
  localparam effect_t EffectFlags = effect_flags();
  localparam effect_t EffectQualified = effect_qualified();
  localparam effect_t EffectGated = ~(EffectFlags | EffectQualified);

  effect_t out;

  always_comb begin
    out = (p5_effect_i & EffectQualified) | p5_flags_i;
    if (p5_valid_q) out = out | (p5_effect_i & EffectGated);
  end

  assign effect_o = out;

  // ===========================================================================
  // P6: hold of the completed pass for the pass three cycles behind
  // ===========================================================================
  // The hold loads only when the pass in P2 is on the set of the completed
  // pass in P5, and it keeps whether that pass's line was removed instead of
  // the removed tags. The match flop has a reset and qualifies every use.
  logic hold_match_d, hold_match_q, hold_clk;
  fwd_t hold_q;

  assign hold_match_d = p2_valid_i && out.complete && (p5_q.set == p2_pass_i.set);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_match_q <= 1'b0;
    else hold_match_q <= hold_match_d;
  end

  blr_clock_gate u_hold_gate (
      .clk_i    (clk_i),
      .enable_i (hold_match_d),
      .test_en_i(1'b0),
      .clk_o    (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_q <= forward_of(out, p2_pass_i.kind, p2_pass_i.addr);
  end

  assign hold_match_o = hold_match_q;
  assign hold_o       = hold_q;

  // ===========================================================================
  // Bank block
  // ===========================================================================
  // The pick skips the bank that the pass now in P4 writes next cycle.
  logic [BANKS-1:0] block_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_bank_q <= '0;
    end else begin
      block_bank_q <= (p3_valid_i && !p3_pass_i.kill) ? BANKS'(1) << bank_of(p3_pass_i.set) : '0;
    end
  end

  assign block_bank_o = block_bank_q;

  // ===========================================================================
  // P5 outputs
  // ===========================================================================
  // The memory port may give a lane the existing entry of its line instead
  // of the proposed one, so every WBB index leaving P5 is the given entry.
  logic [WBB_W-1:0] line_entry, bi_entry;

  assign line_entry = wbb_rsv_idx_i[WBB_LANE_LINE];
  assign bi_entry   = wbb_rsv_idx_i[WBB_LANE_BI];

  always_comb begin
    pass_result_o         = out.result;
    pass_result_o.valid   = p5_valid_q;
    pass_result_o.wbb_idx = out.result.wr_wbb ? line_entry : '0;

    // A request pass queues one read at most, so lane 1 stays idle.
    bank_cmd_valid_o      = '0;
    bank_cmd_valid_o[0]   = out.bank_valid;
    bank_cmd_bank_o       = out.bank;
    bank_cmd_o            = '0;
    bank_cmd_o[0]         = out.bank_cmd;
    bank_cmd_o[0].wbb_idx = (out.bank_cmd.op == BANK_READ_WBB) ? line_entry : '0;

    // Drain reads, each into the entry that the memory port gives its line
    bank_drain_o.ways     = out.drain.ways;
    bank_drain_o.idx      = wbb_drain_idx_i;
    for (int unsigned w = 0; w < WAYS; w++) begin
      wbb_drain_o[w].valid     = out.drain.ways[w];
      wbb_drain_o[w].reuse     = 1'b0;
      wbb_drain_o[w].from_bank = 1'b1;
      wbb_drain_o[w].idx       = out.drain.idx[w];
      wbb_drain_o[w].addr      = addr_of(out.drain_tag[w], p5_q.set);
      wbb_drain_o[w].part      = out.held.occ_dec_part[w];
    end

    snp_req_o           = out.snp;
    mem_rd_o            = out.mem_rd;
    wbb_rsv_o           = out.wbb_rsv;
    scrub_line_o        = out.scrub;

    bi_create_o         = out.bi;
    bi_create_o.wbb_idx = out.wbb_rsv[WBB_LANE_BI].valid ? bi_entry : '0;

    occ_inc_valid_o     = out.held.occ_inc;
    occ_inc_part_o      = out.held.occ_inc_part;
    occ_dec_ways_o      = out.held.occ_dec;
    occ_dec_part_o      = out.held.occ_dec_part;
    bw_rd_valid_o       = out.bw_rd;
    bw_rd_part_o        = out.bw_rd_part;
    bw_wr_valid_o       = out.bw_wr;
    bw_wr_part_o        = out.bw_wr_part;

    evt_rd_hit_o        = out.rd_hit;
    evt_rd_miss_o       = out.rd_miss;
    evt_wr_hit_o        = out.wr_hit;
    evt_wr_miss_o       = out.wr_miss;
    evt_evict_o         = out.evict;
    evt_bi_o            = out.bi.valid;
    evt_replay_o        = p5_valid_q && out.result.replay;

    tag_err_o           = out.tag_report;
    sf_err_o            = out.sf_report;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_COVER(c_block_bank, block_bank_q != '0)
  `BLR_ASSERT(a_complete_flag, out.complete == (p5_valid_q && !out.result.replay))
  /* verilator lint_on SYNCASYNCNET */

endmodule
