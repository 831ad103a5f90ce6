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
  // Stage signals
  // ===========================================================================
  logic p2_valid, p3_valid, p4_valid, p5_valid;
  pass_t p2_pass, p3_pass, p4_pass;
  /* verilator lint_off UNUSEDSIGNAL */
  // The top reads the set and kill flag of the pass in P5 only
  pass_t p5_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_ctx_t p2_ctx, p3_ctx;
  lookup_t p4_lookup;
  quota_delta_t quota_delta;
  effect_t p5_effect, p5_flags, out;
  logic hold_match;
  fwd_t hold;
  logic fwd_near, fwd_tag, fwd_sf;

  // ===========================================================================
  // Stage clock gates
  // ===========================================================================
  // A stage's payload flops load only when the stage before it holds a pass,
  // and every reader qualifies them with the valid.
  localparam int unsigned GatedStages = 4;

  logic [GatedStages-1:0] stage_load;
  logic [GatedStages-1:0] stage_clk;

  assign stage_load = {p4_valid, p3_valid, p2_valid, pick_i.valid};

  for (genvar stage = 0; stage < GatedStages; stage++) begin : g_stage_gate
    blr_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .enable_i (stage_load[stage]),
        .test_en_i(1'b0),
        .clk_o    (stage_clk[stage])
    );
  end

  // ===========================================================================
  // P1 and P2: array ports
  // ===========================================================================
  logic [BANKS-1:0] tag_req, tag_we, sf_req, sf_we;
  row_t [BANKS-1:0] tag_addr, sf_addr;
  tag_row_t tag_wdata;
  sf_row_t  sf_wdata;

  blr_tag_pipe_array u_array (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .p2_clk_i         (stage_clk[0]),
      .pick_i           (pick_i),
      .pick_payload_i   (pick_payload_i),
      .bw_set_o         (bw_set_o),
      .bw_mask_i        (bw_mask_i),
      .mem_match_valid_o(mem_match_valid_o),
      .mem_match_addr_o (mem_match_addr_o),
      .mem_match_i      (mem_match_i),
      .stash_part_i     (stash_part_i),
      .p2_valid_o       (p2_valid),
      .p2_pass_o        (p2_pass),
      .p2_ctx_o         (p2_ctx),
      .write_set_i      (p5_pass.set),
      .write_tag_i      (out.tag_we),
      .write_tag_row_i  (out.tag_row),
      .write_sf_i       (out.sf_we),
      .write_sf_row_i   (out.sf_row),
      .tag_req_o        (tag_req),
      .tag_we_o         (tag_we),
      .tag_addr_o       (tag_addr),
      .tag_wdata_o      (tag_wdata),
      .sf_req_o         (sf_req),
      .sf_we_o          (sf_we),
      .sf_addr_o        (sf_addr),
      .sf_wdata_o       (sf_wdata)
  );

  // The arrays stay at this level so that their instance paths do not change
  // with the stage split.
  tag_row_t [BANKS-1:0] tag_rdata;
  sf_row_t  [BANKS-1:0] sf_rdata;
  logic [BANKS-1:0] tag_rvalid, sf_rvalid;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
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
  // P3: forwards and lookup
  // ===========================================================================
  tag_row_t p3_tag_row;
  sf_row_t  p3_sf_row;
  tag_entry_t [WAYS-1:0] fwd_tag_row;
  sf_entry_t  [WAYS-1:0] fwd_sf_row;
  logic fwd_removed;

  blr_tag_pipe_forward_stage u_forward_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .p3_clk_i     (stage_clk[1]),
      .p2_valid_i   (p2_valid),
      .p2_pass_i    (p2_pass),
      .p2_ctx_i     (p2_ctx),
      .tag_rdata_i  (tag_rdata),
      .sf_rdata_i   (sf_rdata),
      .effect_i     (out),
      .p5_set_i     (p5_pass.set),
      .hold_match_i (hold_match),
      .hold_i       (hold),
      .p3_valid_o   (p3_valid),
      .p3_pass_o    (p3_pass),
      .p3_ctx_o     (p3_ctx),
      .p3_tag_row_o (p3_tag_row),
      .p3_sf_row_o  (p3_sf_row),
      .fwd_near_o   (fwd_near),
      .fwd_tag_o    (fwd_tag),
      .fwd_sf_o     (fwd_sf),
      .fwd_tag_row_o(fwd_tag_row),
      .fwd_sf_row_o (fwd_sf_row),
      .fwd_removed_o(fwd_removed)
  );

  blr_tag_pipe_lookup_stage u_lookup_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .p4_clk_i     (stage_clk[2]),
      .p3_valid_i   (p3_valid),
      .p3_kind_i    (p3_pass.kind),
      .p3_addr_i    (p3_pass.addr),
      .p3_set_i     (p3_pass.set),
      .p3_part_i    (p3_ctx.part),
      .p3_tag_row_i (p3_tag_row),
      .p3_sf_row_i  (p3_sf_row),
      .fwd_tag_i    (fwd_tag),
      .fwd_tag_row_i(fwd_tag_row),
      .fwd_sf_i     (fwd_sf),
      .fwd_sf_row_i (fwd_sf_row),
      .fwd_removed_i(fwd_removed),
      .p4_lookup_o  (p4_lookup)
  );

  // ===========================================================================
  // P4: decision
  // ===========================================================================
  blr_tag_pipe_decide_stage u_decide_stage (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .p4_clk_i         (stage_clk[2]),
      .p5_clk_i         (stage_clk[3]),
      .p3_valid_i       (p3_valid),
      .p3_pass_i        (p3_pass),
      .p3_ctx_i         (p3_ctx),
      .p4_lookup_i      (p4_lookup),
      .part_lookup_o    (part_lookup_o),
      .part_mask_i      (part_mask_i),
      .part_slack_i     (part_slack_i),
      .alloc_en_i       (alloc_en_i),
      .stash_en_i       (stash_en_i),
      .gated_ways_i     (gated_ways_i),
      .drain_ways_i     (drain_ways_i),
      .bankq_free_i     (bankq_free_i),
      .bank_drain_free_i(bank_drain_free_i),
      .snp_q_free_i     (snp_q_free_i),
      .mem_rd_free_i    (mem_rd_free_i),
      .wbb_free_i       (wbb_free_i),
      .bi_free_i        (bi_free_i),
      .bi_free_idx_i    (bi_free_idx_i),
      .p4_valid_o       (p4_valid),
      .p4_pass_o        (p4_pass),
      .quota_delta_o    (quota_delta),
      .p5_effect_o      (p5_effect),
      .p5_flags_o       (p5_flags)
  );

  // ===========================================================================
  // P5 and P6: result, hold and outputs
  // ===========================================================================
  blr_tag_pipe_result u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .p5_clk_i        (stage_clk[3]),
      .p2_valid_i      (p2_valid),
      .p2_pass_i       (p2_pass),
      .p3_valid_i      (p3_valid),
      .p3_pass_i       (p3_pass),
      .p4_valid_i      (p4_valid),
      .p4_pass_i       (p4_pass),
      .p5_effect_i     (p5_effect),
      .p5_flags_i      (p5_flags),
      .p5_valid_o      (p5_valid),
      .p5_pass_o       (p5_pass),
      .effect_o        (out),
      .hold_match_o    (hold_match),
      .hold_o          (hold),
      .block_bank_o    (block_bank_o),
      .pass_result_o   (pass_result_o),
      .bank_cmd_valid_o(bank_cmd_valid_o),
      .bank_cmd_bank_o (bank_cmd_bank_o),
      .bank_cmd_o      (bank_cmd_o),
      .bank_drain_o    (bank_drain_o),
      .snp_req_o       (snp_req_o),
      .mem_rd_o        (mem_rd_o),
      .wbb_rsv_o       (wbb_rsv_o),
      .wbb_rsv_idx_i   (wbb_rsv_idx_i),
      .wbb_drain_o     (wbb_drain_o),
      .wbb_drain_idx_i (wbb_drain_idx_i),
      .bi_create_o     (bi_create_o),
      .scrub_line_o    (scrub_line_o),
      .occ_inc_valid_o (occ_inc_valid_o),
      .occ_inc_part_o  (occ_inc_part_o),
      .occ_dec_ways_o  (occ_dec_ways_o),
      .occ_dec_part_o  (occ_dec_part_o),
      .bw_rd_valid_o   (bw_rd_valid_o),
      .bw_rd_part_o    (bw_rd_part_o),
      .bw_wr_valid_o   (bw_wr_valid_o),
      .bw_wr_part_o    (bw_wr_part_o),
      .evt_rd_hit_o    (evt_rd_hit_o),
      .evt_rd_miss_o   (evt_rd_miss_o),
      .evt_wr_hit_o    (evt_wr_hit_o),
      .evt_wr_miss_o   (evt_wr_miss_o),
      .evt_evict_o     (evt_evict_o),
      .evt_bi_o        (evt_bi_o),
      .evt_replay_o    (evt_replay_o),
      .tag_err_o       (tag_err_o),
      .sf_err_o        (sf_err_o)
  );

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
    p5_valid && !p5_pass.kill,
    p4_valid && !p4_pass.kill,
    p3_valid && !p3_pass.kill,
    p2_valid && !p2_pass.kill
  };
  assign live_set = {p5_pass.set, p4_pass.set, p3_pass.set, p2_pass.set};

  for (genvar i = 0; i < 3; i++) begin : g_set_check
    `BLR_ASSERT(a_adjacent_sets_differ, !(live[i] && live[i+1] && (live_set[i] == live_set[i+1])))
  end

  // Array port use
  for (genvar w = 0; w < WAYS; w++) begin : g_gated_check
    `BLR_ASSERT(a_gated_way_empty, !(out.tag_we && gated_ways_i[w] && out.tag_row[w].valid))
  end
  `BLR_ASSERT(a_row_arrives, !p3_valid || tag_rvalid[bank_of(p3_pass.set)])
  `BLR_ASSERT(a_sf_row_arrives, !p3_valid || sf_rvalid[bank_of(p3_pass.set)])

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
  assign replay_out = p5_valid && out.result.replay;
  assign side_effect = out.tag_we || out.sf_we || (bank_cmd_valid_o != '0) || snp_req_o.valid ||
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
  `BLR_ASSERT(a_pick_skips_block, !pick_i.valid || !block_bank_prev_q[bank_of(bw_set_o)])

  // A stage that holds a pass had its clock on when the pass entered it
  `BLR_ASSERT(a_stage_clock_p2, !p2_valid || $past(stage_load[0]))
  `BLR_ASSERT(a_stage_clock_p3, !p3_valid || $past(stage_load[1]))
  `BLR_ASSERT(a_stage_clock_p4, !p4_valid || $past(stage_load[2]))
  `BLR_ASSERT(a_stage_clock_p5, !p5_valid || $past(stage_load[3]))

  // The registered quota delta is the P5 pass's delta in the P4 pass's partition
  quota_delta_t quota_delta_check;

  always_comb begin
    quota_delta_check.inc = out.held.occ_inc && (out.held.occ_inc_part == part_lookup_o);
    for (int unsigned w = 0; w < WAYS; w++) begin
      quota_delta_check.dec[w] = out.held.occ_dec[w] && (out.held.occ_dec_part[w] == part_lookup_o);
    end
  end

  `BLR_ASSERT(a_quota_delta, !p4_valid || (quota_delta == quota_delta_check))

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
      if (out.tag_we) tag_stamp_q[p5_pass.set] <= p5_number_q;
      if (out.sf_we) sf_stamp_q[p5_pass.set] <= p5_number_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_number_q    <= pick_number_q;
    p2_tag_stamp_q <= tag_stamp_q[bw_set_o];
    p2_sf_stamp_q  <= sf_stamp_q[bw_set_o];
    p3_number_q    <= p2_number_q;
    p3_tag_stamp_q <= p2_tag_stamp_q;
    p3_sf_stamp_q  <= p2_sf_stamp_q;
    p4_number_q    <= p3_number_q;
    p4_tag_stamp_q <= fwd_tag ? fwd_number : p3_tag_stamp_q;
    p4_sf_stamp_q  <= fwd_sf ? fwd_number : p3_sf_stamp_q;
    p5_number_q    <= p4_number_q;
    hold_number_q  <= p5_number_q;
  end

  `BLR_ASSERT(a_tag_row_newest,
              !(p4_valid && !p4_pass.kill) || (p4_tag_stamp_q == tag_stamp_q[p4_pass.set]))
  `BLR_ASSERT(a_sf_row_newest,
              !(p4_valid && !p4_pass.kill) || (p4_sf_stamp_q == sf_stamp_q[p4_pass.set]))
`endif

  `BLR_ASSERT_KNOWN(a_pick_known, pick_i.valid)
  `BLR_ASSERT_KNOWN(a_result_known, pass_result_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
