// =============================================================================
// blr_tag_pipe.sv : tag and snoop-filter pipeline
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pick and payload
    input  pick_t                pick_i,
    input  payload_t             pick_payload_i,
    output logic     [BANKS-1:0] block_bank_o,

    // Busy-way CAM
    output set_t            bw_set_o,
    input  logic [WAYS-1:0] bw_mask_i,

    // Memory port match
    output logic       mem_match_valid_o,
    output line_addr_t mem_match_addr_o,
    input  wbb_match_t mem_match_i,

    // Partition lookup
    output logic        [       PART_W-1:0] part_lookup_o,
    input  logic        [         WAYS-1:0] part_mask_i,
    input  logic signed [QUOTA_SLACK_W-1:0] part_slack_i,

    // Configuration
    input logic              alloc_en_i,
    input logic              stash_en_i,
    input logic [PART_W-1:0] stash_part_i,
    input logic [  WAYS-1:0] gated_ways_i,
    input logic [  WAYS-1:0] drain_ways_i,

    // Resources, each already net of the pass in P5
    input logic [        BANKS-1:0] bankq_free_i,
    input logic [        BANKS-1:0] bank_drain_free_i,
    input logic                     snp_q_free_i,
    input logic [MEM_RD_FREE_W-1:0] mem_rd_free_i,
    input logic [  WBB_ENTRIES-1:0] wbb_free_i,
    input logic                     bi_free_i,
    input logic [    HOME_ID_W-1:0] bi_free_idx_i,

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
    output err_report_t sf_err_o,

    // RAM power
    input logic [BANKS-1:0] tag_sleep_i,
    input logic [BANKS-1:0] tag_pgate_i,
    input logic [BANKS-1:0] sf_sleep_i,
    input logic [BANKS-1:0] sf_pgate_i
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  logic p2_valid_q, p3_valid_q, p4_valid_q, p5_valid_q;
  pass_t p2_q, p3_q, p4_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // P5 needs the set, ID, address and kill flag of the pass only
  pass_t p5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_ctx_t p3_ctx_q, p4_ctx_q;
  lookup_t p4_lookup_q;
  effect_t p5_effect_q;

  // ===========================================================================
  // P1: array read and same-set check
  // ===========================================================================
  set_t pick_set;
  bank_t pick_bank;
  logic same_set;
  pass_t p1;

  assign pick_set = set_of(pick_i.addr);
  assign pick_bank = bank_of(pick_set);

  // A pass one cycle behind a live pass on its set is killed. It travels on
  // and returns a replay result. Passes further behind take the rows of the
  // pass ahead in P3.
  assign same_set = p2_valid_q && !p2_q.kill && (p2_q.set == pick_set);

  always_comb begin
    p1.kill   = same_set;
    p1.kind   = pick_i.kind;
    p1.id     = pick_i.id;
    p1.addr   = pick_i.addr;
    p1.opcode = pick_i.opcode;
    p1.set    = pick_set;
  end

  assign bw_set_o          = pick_set;
  assign mem_match_valid_o = pick_i.valid;
  assign mem_match_addr_o  = pick_i.addr;

  // ===========================================================================
  // P2: payload, busy ways and memory match
  // ===========================================================================
  pass_ctx_t p2_ctx;

  always_comb begin
    p2_ctx.payload = pick_payload_i;
    p2_ctx.part = (p2_q.kind == PASS_REQ && p2_q.opcode == REQ_STASH_WRITE) ?
        stash_part_i : pick_payload_i.part_id;
    p2_ctx.busy = bw_mask_i;
    p2_ctx.mem = mem_match_i;
  end

  // ===========================================================================
  // P3: forward from the pass ahead on the same set
  // ===========================================================================
  // The completed pass two cycles ahead is in P5, and the one three cycles
  // ahead is in the hold. Both match at once only if those two passes were
  // one cycle apart on the set, which the P1 kill prevents.
  // The P5 flags leave reset flops that are cleared while P5 is empty, and
  // the payload that only a flag qualifies skips the P5 valid. The other
  // payload reads as zero while P5 is empty. This keeps p5_valid_q off the
  // paths through the resource offers back into P4.
  localparam effect_t EffectFlags = effect_flags();
  localparam effect_t EffectQualified = effect_qualified();
  localparam effect_t EffectGated = ~(EffectFlags | EffectQualified);

  effect_t out, p5_flags_q;
  logic fwd_near, fwd_far, fwd_any;
  fwd_t fwd_near_data, fwd;
  logic hold_match_q;
  fwd_t hold_q;

  always_comb begin
    out = (p5_effect_q & EffectQualified) | p5_flags_q;
    if (p5_valid_q) out = out | (p5_effect_q & EffectGated);
  end

  assign fwd_near      = p3_valid_q && out.complete && (p5_q.set == p3_q.set);
  assign fwd_far       = p3_valid_q && hold_match_q;
  assign fwd_any       = fwd_near || fwd_far;
  assign fwd_near_data = forward_of(out, p3_q.kind, p3_q.addr);
  assign fwd           = fwd_near ? fwd_near_data : hold_q;

  // ===========================================================================
  // P3: ECC, compare and SF slot
  // ===========================================================================
  tag_row_t [BANKS-1:0] tag_rdata;
  sf_row_t  [BANKS-1:0] sf_rdata;
  logic [BANKS-1:0] tag_rvalid, sf_rvalid;
  lookup_t p3_lookup, p3_result;
  pass_ctx_t p3_ctx;

  blr_tag_pipe_lookup u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (p3_valid_q),
      .kind_i       (p3_q.kind),
      .addr_i       (p3_q.addr),
      .set_i        (p3_q.set),
      .part_i       (p3_ctx_q.part),
      .tag_row_i    (tag_rdata[bank_of(p3_q.set)]),
      .sf_row_i     (sf_rdata[bank_of(p3_q.set)]),
      .fwd_tag_i    (fwd_any && fwd.tag_we),
      .fwd_tag_row_i(fwd.tag_row),
      .fwd_sf_i     (fwd_any && fwd.sf_we),
      .fwd_sf_row_i (fwd.sf_row),
      .lookup_o     (p3_lookup)
  );

  // The busy-way mask was captured before the reservations of the pass
  // ahead reached the busy-way CAM.
  always_comb begin
    p3_result         = p3_lookup;
    p3_result.removed = fwd_any && fwd.removed;
    p3_ctx            = p3_ctx_q;
    p3_ctx.busy       = p3_ctx_q.busy | (fwd_any ? fwd.rsv : '0);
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
      .lookup_i         (p4_lookup_q),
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
    quota_delta_d.inc = p4_effect.held.occ_inc &&
                        (p4_effect.held.occ_inc_part == p3_ctx_q.part);
    for (int unsigned w = 0; w < WAYS; w++) begin
      quota_delta_d.dec[w] = p4_effect.held.occ_dec[w] &&
                             (p4_effect.held.occ_dec_part[w] == p3_ctx_q.part);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quota_delta_q <= '0;
    else quota_delta_q <= quota_delta_d;
  end

  // ===========================================================================
  // Pipeline flops
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= pick_i.valid;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
    end
  end

  // Stage clock gates. A stage's payload flops load only when the stage
  // before it holds a pass, and every reader qualifies them with the valid.
  localparam int unsigned GatedStages = 4;

  logic [GatedStages-1:0] stage_load;
  logic [GatedStages-1:0] stage_clk;

  assign stage_load = {p4_valid_q, p3_valid_q, p2_valid_q, pick_i.valid};

  for (genvar stage = 0; stage < GatedStages; stage++) begin : g_stage_gate
    blr_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .enable_i (stage_load[stage]),
        .test_en_i(1'b0),
        .clk_o    (stage_clk[stage])
    );
  end

  always_ff @(posedge stage_clk[0]) begin
    p2_q <= p1;
  end

  always_ff @(posedge stage_clk[1]) begin
    p3_q     <= p2_q;
    p3_ctx_q <= p2_ctx;
  end

  always_ff @(posedge stage_clk[2]) begin
    p4_q        <= p3_q;
    p4_ctx_q    <= p3_ctx;
    p4_lookup_q <= p3_result;
  end

  always_ff @(posedge stage_clk[3]) begin
    p5_q        <= p4_q;
    p5_effect_q <= p4_effect;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p5_flags_q <= '0;
    else p5_flags_q <= p4_valid_q ? (p4_effect & EffectFlags) : '0;
  end

  // ===========================================================================
  // P6: hold of the completed pass for the pass three cycles behind
  // ===========================================================================
  // The hold loads only when the pass in P2 is on the set of the completed
  // pass in P5, and it keeps whether that pass's line was removed instead of
  // the removed tags. The match flop has a reset and qualifies every use.
  logic hold_match_d, hold_clk;

  assign hold_match_d = p2_valid_q && out.complete && (p5_q.set == p2_q.set);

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
    hold_q <= forward_of(out, p2_q.kind, p2_q.addr);
  end

  // The pick skips the bank that the pass now in P4 writes next cycle.
  logic [BANKS-1:0] block_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_bank_q <= '0;
    end else begin
      block_bank_q <= (p3_valid_q && !p3_q.kill) ? BANKS'(1) << bank_of(p3_q.set) : '0;
    end
  end

  assign block_bank_o = block_bank_q;

  // ===========================================================================
  // P5: row encode and arrays
  // ===========================================================================
  tag_row_t tag_wdata;
  sf_row_t  sf_wdata;
  bank_t    p5_bank;
  row_t     p5_row;
  logic tag_write, sf_write;

  assign p5_bank   = bank_of(p5_q.set);
  assign p5_row    = row_of(p5_q.set);
  assign tag_write = out.tag_we;
  assign sf_write  = out.sf_we;

  for (genvar w = 0; w < WAYS; w++) begin : g_encode
    blr_tag_ecc_enc u_tag_enc (
        .entry_i   (out.tag_row[w]),
        .codeword_o(tag_wdata[w*TAG_CW+:TAG_CW])
    );

    blr_sf_ecc_enc u_sf_enc (
        .entry_i   (out.sf_row[w]),
        .codeword_o(sf_wdata[w*SF_CW+:SF_CW])
    );
  end

  // A bank takes the P5 write or the P1 read. The pick never reads the bank
  // written in P5 because it skipped block_bank one cycle earlier.
  logic [BANKS-1:0] tag_req, tag_we, sf_req, sf_we;
  row_t [BANKS-1:0] tag_addr, sf_addr;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign tag_we[b]   = tag_write && (p5_bank == bank_t'(b));
    assign sf_we[b]    = sf_write && (p5_bank == bank_t'(b));
    assign tag_req[b]  = tag_we[b] || (pick_i.valid && (pick_bank == bank_t'(b)));
    assign sf_req[b]   = sf_we[b] || (pick_i.valid && (pick_bank == bank_t'(b)));
    assign tag_addr[b] = tag_we[b] ? p5_row : row_of(pick_set);
    assign sf_addr[b]  = sf_we[b] ? p5_row : row_of(pick_set);

    blr_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(TAG_ROW_W)
    ) u_tag_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (tag_req[b]),
        .we_i    (tag_we[b]),
        .addr_i  (tag_addr[b]),
        .wdata_i (tag_wdata),
        .rvalid_o(tag_rvalid[b]),
        .rdata_o (tag_rdata[b]),
        .sleep_i (tag_sleep_i[b]),
        .pgate_i (tag_pgate_i[b])
    );

    blr_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(SF_ROW_W)
    ) u_sf_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (sf_req[b]),
        .we_i    (sf_we[b]),
        .addr_i  (sf_addr[b]),
        .wdata_i (sf_wdata),
        .rvalid_o(sf_rvalid[b]),
        .rdata_o (sf_rdata[b]),
        .sleep_i (sf_sleep_i[b]),
        .pgate_i (sf_pgate_i[b])
    );
  end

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
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  // Live passes in adjacent stages are on different sets.
  logic [3:0] live;
  set_t [3:0] live_set;

  assign live = {
    p5_valid_q && !p5_q.kill,
    p4_valid_q && !p4_q.kill,
    p3_valid_q && !p3_q.kill,
    p2_valid_q && !p2_q.kill
  };
  assign live_set = {p5_q.set, p4_q.set, p3_q.set, p2_q.set};

  for (genvar i = 0; i < 3; i++) begin : g_set_check
    `BLR_ASSERT(a_adjacent_sets_differ,
                !(live[i] && live[i+1] && (live_set[i] == live_set[i+1])))
  end

  // The pass in P3 has at most one source to forward from.
  `BLR_ASSERT(a_one_forward_source, !(fwd_near && fwd_far))

  `BLR_COVER(c_same_set_kill, pick_i.valid && same_set)
  `BLR_COVER(c_forward_near, fwd_near && !p3_q.kill)
  `BLR_COVER(c_forward_far, fwd_far && !p3_q.kill)
  `BLR_COVER(c_forward_tag_row, fwd_any && fwd.tag_we && !p3_q.kill)
  `BLR_COVER(c_forward_sf_row, fwd_any && fwd.sf_we && !p3_q.kill)
  `BLR_COVER(c_forward_busy_way, fwd_any && (fwd.rsv != '0) && !p3_q.kill)
  `BLR_COVER(c_forward_removed_near, fwd_near && fwd.removed && !p3_q.kill)
  `BLR_COVER(c_forward_removed_far, fwd_far && fwd.removed && !p3_q.kill)
  `BLR_COVER(c_block_bank, block_bank_q != '0)

  // Array port use
  `BLR_ASSERT(a_no_bank_clash, !(tag_write && pick_i.valid && (pick_bank == p5_bank)))
  `BLR_ASSERT(a_one_tag_write, $onehot0(tag_we))
  `BLR_ASSERT(a_one_sf_write, $onehot0(sf_we))
  for (genvar w = 0; w < WAYS; w++) begin : g_gated_check
    `BLR_ASSERT(a_gated_way_empty, !(tag_write && gated_ways_i[w] && out.tag_row[w].valid))
    `BLR_ASSERT(a_gated_way_read_empty,
                !(p4_valid_q && !p4_lookup_q.fatal && gated_ways_i[w] && p4_lookup_q.tag[w].valid))
  end
  `BLR_ASSERT(a_row_arrives, !p3_valid_q || tag_rvalid[bank_of(p3_q.set)])
  `BLR_ASSERT(a_sf_row_arrives, !p3_valid_q || sf_rvalid[bank_of(p3_q.set)])

`ifndef BLR_NO_SVA
  // Resources taken in P5 were offered to the pass in P4
  logic [BANKS-1:0] bankq_free_q;
  logic [BANKS-1:0] bank_drain_free_q;
  logic snp_q_free_q;
  logic [MEM_RD_FREE_W-1:0] mem_rd_free_q;
  logic [WBB_ENTRIES-1:0] wbb_free_q;
  logic bi_free_q;
  logic [HOME_ID_W-1:0] bi_free_idx_q;
  logic [WBB_LANES-1:0] wbb_fresh;
  logic replay_out, side_effect;

  always_ff @(posedge clk_i) begin
    bankq_free_q      <= bankq_free_i;
    bank_drain_free_q <= bank_drain_free_i;
    snp_q_free_q      <= snp_q_free_i;
    mem_rd_free_q     <= mem_rd_free_i;
    wbb_free_q        <= wbb_free_i;
    bi_free_q         <= bi_free_i;
    bi_free_idx_q     <= bi_free_idx_i;
  end

  assign wbb_fresh[WBB_LANE_LINE] = wbb_rsv_o[WBB_LANE_LINE].valid && !wbb_rsv_o[WBB_LANE_LINE].reuse;
  assign wbb_fresh[WBB_LANE_BI] = wbb_rsv_o[WBB_LANE_BI].valid && !wbb_rsv_o[WBB_LANE_BI].reuse;
  assign replay_out = p5_valid_q && out.result.replay;
  assign side_effect = tag_write || sf_write || (bank_cmd_valid_o != '0) || snp_req_o.valid ||
      mem_rd_o.valid || wbb_rsv_o[0].valid || wbb_rsv_o[1].valid || bi_create_o.valid ||
      occ_inc_valid_o || (occ_dec_ways_o != '0) || (bank_drain_o.ways != '0);

  `BLR_ASSERT(a_bank_slot, !bank_cmd_valid_o[0] || bankq_free_q[bank_cmd_bank_o])
  `BLR_ASSERT(a_snp_slot, !snp_req_o.valid || snp_q_free_q)
  `BLR_ASSERT(a_mem_slot, !mem_rd_o.valid || (mem_rd_free_q != '0))
  for (genvar lane = 0; lane < WBB_LANES; lane++) begin : g_wbb_check
    `BLR_ASSERT(a_wbb_entry, !wbb_fresh[lane] || wbb_free_q[wbb_rsv_o[lane].idx])
  end
  `BLR_ASSERT(a_wbb_lanes_differ,
              !(wbb_fresh[0] && wbb_fresh[1]) || (wbb_rsv_o[0].idx != wbb_rsv_o[1].idx))
  `BLR_ASSERT(a_bi_offered, !bi_create_o.valid || (bi_free_q && (bi_create_o.id == bi_free_idx_q)))
  `BLR_ASSERT(a_bank_lane_idle, !bank_cmd_valid_o[1])
  `BLR_ASSERT(a_scrub_line_has_check,
              scrub_line_o.valid == (bank_cmd_valid_o[0] && (bank_cmd_o[0].op == BANK_CHECK)))

  // A drain command comes with its reads and finds the bank's drain
  // register free. Every drain lane takes a fresh entry that was offered
  // and that no other lane of the pass takes.
  logic is_drain_cmd;
  logic [WBB_LANES+WAYS-1:0] fresh_all;
  logic [WBB_LANES+WAYS-1:0][WBB_W-1:0] fresh_idx;

  assign is_drain_cmd = bank_cmd_valid_o[0] && (bank_cmd_o[0].op == BANK_READ_DRAIN);
  assign fresh_all = {bank_drain_o.ways, wbb_fresh};

  always_comb begin
    for (int unsigned lane = 0; lane < WBB_LANES; lane++) fresh_idx[lane] = wbb_rsv_o[lane].idx;
    for (int unsigned w = 0; w < WAYS; w++) fresh_idx[WBB_LANES+w] = wbb_drain_o[w].idx;
  end

  `BLR_ASSERT(a_drain_cmd_has_reads, is_drain_cmd == (bank_drain_o.ways != '0))
  `BLR_ASSERT(a_drain_register_free, !is_drain_cmd || bank_drain_free_q[bank_cmd_bank_o])
  for (genvar w = 0; w < WAYS; w++) begin : g_drain_check
    `BLR_ASSERT(a_drain_entry_offered, !wbb_drain_o[w].valid || wbb_free_q[wbb_drain_o[w].idx])
  end
  for (genvar i = 0; i < WBB_LANES + WAYS; i++) begin : g_fresh_i
    for (genvar j = i + 1; j < WBB_LANES + WAYS; j++) begin : g_fresh_j
      `BLR_ASSERT(a_entry_reserved_once,
                  !(fresh_all[i] && fresh_all[j]) || (fresh_idx[i] != fresh_idx[j]))
    end
  end

  // A replayed pass has no side effect.
  `BLR_ASSERT(a_replay_silent, !(replay_out && side_effect))

  // One result per pick, four cycles later. The history counter keeps the
  // checks off until four cycles have been sampled after reset.
  logic [2:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) history_q <= '0;
    else if (history_q != 3'd4) history_q <= history_q + 3'd1;
  end

  logic [3:0] pick_valid_q;
  logic [3:0][HOME_ID_W-1:0] pick_id_q;
  logic [BANKS-1:0] block_bank_prev_q;
  logic result_checked;

  always_ff @(posedge clk_i) begin
    pick_valid_q      <= {pick_valid_q[2:0], pick_i.valid};
    pick_id_q         <= {pick_id_q[2:0], pick_i.id};
    block_bank_prev_q <= block_bank_o;
  end

  assign result_checked = history_q == 3'd4;

  `BLR_ASSERT(a_result_per_pick, !result_checked || (pass_result_o.valid == pick_valid_q[3]))
  `BLR_ASSERT(a_result_id,
              !result_checked || !pass_result_o.valid || (pass_result_o.id == pick_id_q[3]))
  `BLR_ASSERT(a_pick_skips_block, !pick_i.valid || !block_bank_prev_q[pick_bank])

  // A stage that holds a pass had its clock on when the pass entered it
  `BLR_ASSERT(a_stage_clock_p2, !p2_valid_q || $past(stage_load[0]))
  `BLR_ASSERT(a_stage_clock_p3, !p3_valid_q || $past(stage_load[1]))
  `BLR_ASSERT(a_stage_clock_p4, !p4_valid_q || $past(stage_load[2]))
  `BLR_ASSERT(a_stage_clock_p5, !p5_valid_q || $past(stage_load[3]))
  `BLR_ASSERT(a_complete_flag, out.complete == (p5_valid_q && !out.result.replay))

  // The registered quota delta is the P5 pass's delta in the P4 pass's partition
  quota_delta_t quota_delta_check;

  always_comb begin
    quota_delta_check.inc = out.held.occ_inc && (out.held.occ_inc_part == p4_ctx_q.part);
    for (int unsigned w = 0; w < WAYS; w++) begin
      quota_delta_check.dec[w] = out.held.occ_dec[w] &&
                                 (out.held.occ_dec_part[w] == p4_ctx_q.part);
    end
  end

  `BLR_ASSERT(a_quota_delta, !p4_valid_q || (quota_delta_q == quota_delta_check))

  // Row stamps. Every completed pass that writes an array stamps the set
  // with its pick number. A pass takes the stamp of the row it reads in P1,
  // or that of the pass it forwards from in P3, and a live pass in P4 must
  // hold the newest stamp of its set, so it never decides on a row older
  // than the last completed pass on the set.
  int unsigned pick_number_q;
  int unsigned tag_stamp_q[SETS];
  int unsigned sf_stamp_q[SETS];
  int unsigned p2_number_q, p3_number_q, p4_number_q, p5_number_q, hold_number_q;
  int unsigned p2_tag_stamp_q, p3_tag_stamp_q, p4_tag_stamp_q;
  int unsigned p2_sf_stamp_q, p3_sf_stamp_q, p4_sf_stamp_q;
  int unsigned fwd_number;

  assign fwd_number = fwd_near ? p5_number_q : hold_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_number_q <= 1;
      for (int unsigned set = 0; set < SETS; set++) begin
        tag_stamp_q[set] <= 0;
        sf_stamp_q[set]  <= 0;
      end
    end else begin
      if (pick_i.valid) pick_number_q <= pick_number_q + 1;
      if (out.tag_we) tag_stamp_q[p5_q.set] <= p5_number_q;
      if (out.sf_we) sf_stamp_q[p5_q.set] <= p5_number_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_number_q    <= pick_number_q;
    p2_tag_stamp_q <= tag_stamp_q[pick_set];
    p2_sf_stamp_q  <= sf_stamp_q[pick_set];
    p3_number_q    <= p2_number_q;
    p3_tag_stamp_q <= p2_tag_stamp_q;
    p3_sf_stamp_q  <= p2_sf_stamp_q;
    p4_number_q    <= p3_number_q;
    p4_tag_stamp_q <= (fwd_any && fwd.tag_we) ? fwd_number : p3_tag_stamp_q;
    p4_sf_stamp_q  <= (fwd_any && fwd.sf_we) ? fwd_number : p3_sf_stamp_q;
    p5_number_q    <= p4_number_q;
    hold_number_q  <= p5_number_q;
  end

  `BLR_ASSERT(a_tag_row_newest,
              !(p4_valid_q && !p4_q.kill) || (p4_tag_stamp_q == tag_stamp_q[p4_q.set]))
  `BLR_ASSERT(a_sf_row_newest,
              !(p4_valid_q && !p4_q.kill) || (p4_sf_stamp_q == sf_stamp_q[p4_q.set]))
`endif

  `BLR_ASSERT_KNOWN(a_pick_known, pick_i.valid)
  `BLR_ASSERT_KNOWN(a_result_known, pass_result_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
