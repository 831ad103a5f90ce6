// =============================================================================
// blr_tag_pipe_decide.sv : P4 decision of the tag pipeline
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_decide
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass in P4
    input logic      valid_i,
    input pass_t     pass_i,
    input pass_ctx_t ctx_i,
    input lookup_t   lookup_i,

    // Configuration
    input logic     alloc_en_i,
    input logic     stash_en_i,
    input way_vec_t gated_ways_i,
    input way_vec_t drain_ways_i,

    // Partition of the pass
    input way_vec_t                        part_mask_i,
    input logic signed [QUOTA_SLACK_W-1:0] part_slack_i,

    // Resources, each already net of the pass in P5
    input logic [        BANKS-1:0] bankq_free_i,
    input logic [        BANKS-1:0] bank_drain_free_i,
    input logic                     snp_q_free_i,
    input logic [MEM_RD_FREE_W-1:0] mem_rd_free_i,
    input logic [  WBB_ENTRIES-1:0] wbb_free_i,
    input logic                     bi_free_i,
    input logic [    HOME_ID_W-1:0] bi_free_idx_i,

    // Delta of the pass in P5 in this pass's partition, zero when P5 is empty
    input quota_delta_t quota_delta_i,

    output effect_t effect_o
);

  // ===========================================================================
  // Request side
  // ===========================================================================
  request_t req;
  logic replay, complete;

  blr_tag_pipe_request u_request (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .complete_i   (complete),
      .pass_i       (pass_i),
      .ctx_i        (ctx_i),
      .lookup_i     (lookup_i),
      .alloc_en_i   (alloc_en_i),
      .stash_en_i   (stash_en_i),
      .gated_ways_i (gated_ways_i),
      .drain_ways_i (drain_ways_i),
      .part_mask_i  (part_mask_i),
      .part_slack_i (part_slack_i),
      .quota_delta_i(quota_delta_i),
      .request_o    (req)
  );

  // ===========================================================================
  // Resources
  // ===========================================================================
  bank_t bank;
  logic need_bank, need_snp, need_mem, need_wbb_line, need_wbb_bi, wbb_ok;
  logic [WBB_ENTRIES-1:0] wbb_first;
  /* verilator lint_off UNUSEDSIGNAL */
  // The second entry is used by index only
  logic [WBB_ENTRIES-1:0] wbb_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WBB_W-1:0] wbb_first_idx, wbb_second_idx;
  logic wbb_first_ok, wbb_second_ok;
  logic bi_entry;

  assign bank          = bank_of(pass_i.set);
  assign need_bank     = (req.data_src == SRC_LLC) || req.victim_dirty;
  assign need_snp      = req.snp_targets != '0;
  assign need_mem      = req.need_fill && req.miss;

  // WBB entries: the line lane serves a write with no way, possible dirty
  // data with no way, or a dirty victim. The BI lane serves Y.
  assign need_wbb_line = (req.wr_wbb && !ctx_i.mem.hit) || req.victim_dirty;
  assign need_wbb_bi   = req.y_wbb;

  blr_prio_enc #(
      .N(WBB_ENTRIES)
  ) u_wbb_first (
      .in_i    (wbb_free_i),
      .onehot_o(wbb_first),
      .index_o (wbb_first_idx),
      .valid_o (wbb_first_ok)
  );

  blr_prio_enc #(
      .N(WBB_ENTRIES)
  ) u_wbb_second (
      .in_i    (wbb_free_i & ~wbb_first),
      .onehot_o(wbb_second),
      .index_o (wbb_second_idx),
      .valid_o (wbb_second_ok)
  );

  always_comb begin
    unique case ({
      need_wbb_line, need_wbb_bi
    })
      2'b11:   wbb_ok = wbb_second_ok;
      2'b10:   wbb_ok = wbb_first_ok;
      2'b01:   wbb_ok = wbb_first_ok;
      default: wbb_ok = 1'b1;
    endcase
  end

  // The offered home ID is a BI entry from TRACKERS up, else an overflow tracker
  assign bi_entry = bi_free_idx_i >= HOME_ID_W'(TRACKERS);

  // ===========================================================================
  // Maintenance, drain, flush and scrub
  // ===========================================================================
  maint_t maint;

  blr_tag_pipe_maint u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_i),
      .complete_i       (complete),
      .kind_i           (pass_i.kind),
      .id_i             (pass_i.id),
      .addr_i           (pass_i.addr),
      .set_i            (pass_i.set),
      .busy_i           (ctx_i.busy),
      .tag_i            (lookup_i.tag),
      .sf_i             (lookup_i.sf),
      .llc_hit_i        (lookup_i.llc_hit),
      .gated_ways_i     (gated_ways_i),
      .bankq_free_i     (bankq_free_i),
      .bank_drain_free_i(bank_drain_free_i),
      .wbb_free_i       (wbb_free_i),
      .wbb_first_ok_i   (wbb_first_ok),
      .wbb_second_ok_i  (wbb_second_ok),
      .bi_free_i        (bi_free_i),
      .maint_o          (maint)
  );

  // ===========================================================================
  // Replay
  // ===========================================================================
  res_e wake;

  always_comb begin
    replay = 1'b1;
    wake   = RES_NONE;
    if (pass_i.kill || lookup_i.removed || req.hit_busy) wake = RES_SET_BUSY;
    else if (req.is_later) wake = RES_NONE;
    else if ((need_bank || (req.is_scrub && maint.scrub_read)) && !bankq_free_i[bank])
      wake = RES_BANK_Q;
    else if (need_snp && !snp_q_free_i) wake = RES_SNP_Q;
    else if (need_mem && (mem_rd_free_i == '0)) wake = RES_MEM_RD;
    else if (!wbb_ok) wake = RES_WBB;
    else if (req.need_bi && !bi_free_i) wake = RES_BI;
    else replay = 1'b0;
  end

  assign complete = valid_i && !replay;

  // ===========================================================================
  // New tag row
  // ===========================================================================
  tag_entry_t [WAYS-1:0] tag_row;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      tag_row[w] = lookup_i.tag[w];
      if (req.alloc && req.aged && req.cand[w]) tag_row[w].rrpv = lookup_i.tag[w].rrpv + req.age;
      if (req.hit_use && req.hit_onehot[w]) begin
        tag_row[w].rrpv  = RRPV_HIT;
        tag_row[w].dirty = lookup_i.tag[w].dirty || req.line_dirty;
      end
      if (req.alloc && req.victim[w]) begin
        tag_row[w].valid = 1'b1;
        tag_row[w].dirty = req.line_dirty;
        tag_row[w].part  = ctx_i.part;
        tag_row[w].rrpv  = RRPV_INSERT;
        tag_row[w].tag   = tag_of(pass_i.addr);
      end
      if (req.y_to_llc && req.y_onehot[w]) tag_row[w].dirty = 1'b1;
      if (maint.flush_take && maint.flush_to_llc && maint.flush_llc_onehot[w])
        tag_row[w].dirty = 1'b1;
      if (maint.taken[w]) tag_row[w] = '0;
      if (req.is_init) tag_row[w] = '0;
    end
  end

  // ===========================================================================
  // New SF row
  // ===========================================================================
  sf_entry_t [WAYS-1:0] sf_row;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      sf_row[w] = lookup_i.sf[w];
      if (req.need_bi) sf_row[w].rrpv = lookup_i.sf[w].rrpv + lookup_i.sf_age;
      if (req.sf_line_write && (req.sf_hit ? lookup_i.sf_hit[w] : lookup_i.sf_slot[w]))
        sf_row[w] = req.sf_new;
      if (maint.flush_take && maint.flush_onehot[w]) sf_row[w] = '0;
      if (req.is_init) sf_row[w] = '0;
    end
  end

  // ===========================================================================
  // Effect
  // ===========================================================================
  always_comb begin
    effect_o                 = '0;
    effect_o.complete        = complete;

    // Pass result
    effect_o.result.valid    = valid_i;
    effect_o.result.id       = pass_i.id;
    effect_o.result.replay   = replay;
    effect_o.result.wake_res = replay ? wake : RES_NONE;
    if (complete && req.is_req) begin
      effect_o.result.llc_hit           = req.llc_hit;
      effect_o.result.way_rsv           = req.wr_llc;
      effect_o.result.way               = req.llc_hit ? req.hit_way :
                                          (req.alloc ? req.victim_way : '0);
      effect_o.result.grant             = req.grant;
      effect_o.result.comp_only         = req.comp_only;
      effect_o.result.snp_sent          = need_snp;
      effect_o.result.snp_unique_holder = req.unique_holder;
      effect_o.result.data_src          = req.data_src;
      effect_o.result.wr_llc            = req.wr_llc;
      effect_o.result.wr_wbb            = req.wr_wbb;
      effect_o.result.bi_alloc          = req.need_bi;
      effect_o.result.bi_idx            = (req.need_bi && bi_entry) ? BI_W'(bi_free_idx_i) : '0;
      effect_o.result.stash_snp         = req.stash;
    end
    if (complete && !req.is_init) effect_o.result.err_fatal = lookup_i.fatal;

    // Rows
    effect_o.tag_we = complete && (req.is_init || req.hit_use || req.alloc || req.y_to_llc ||
                                   (maint.taken != '0) || (maint.flush_take && maint.flush_to_llc) ||
                                   lookup_i.tag_err);
    effect_o.tag_row = tag_row;
    effect_o.sf_we = complete && (req.is_init || req.sf_line_write || maint.flush_take || lookup_i.sf_err);
    effect_o.sf_row = sf_row;

    // Bank command
    effect_o.bank_valid = complete && need_bank;
    effect_o.bank = bank;
    effect_o.bank_cmd.op = (req.data_src == SRC_LLC) ? BANK_READ_DBUF : BANK_READ_WBB;
    effect_o.bank_cmd.row = row_of(pass_i.set);
    effect_o.bank_cmd.way = (req.data_src == SRC_LLC) ? req.hit_way : req.victim_way;
    effect_o.bank_cmd.id = pass_i.id;
    effect_o.bank_cmd.quiet = req.is_fix;

    // Snoop request and memory read
    effect_o.snp.valid = complete && need_snp;
    effect_o.snp.id = pass_i.id;
    effect_o.snp.opcode = req.snp_op;
    effect_o.snp.addr = pass_i.addr;
    effect_o.snp.targets = req.snp_targets;
    effect_o.mem_rd.valid = complete && need_mem;
    effect_o.mem_rd.id = pass_i.id;
    effect_o.mem_rd.addr = pass_i.addr;
    effect_o.mem_rd.part = ctx_i.part;

    // WBB reservations
    effect_o.wbb_rsv[WBB_LANE_LINE].valid = complete && (req.wr_wbb || req.victim_dirty);
    effect_o.wbb_rsv[WBB_LANE_LINE].reuse = req.wr_wbb && ctx_i.mem.hit;
    effect_o.wbb_rsv[WBB_LANE_LINE].from_bank = req.victim_dirty;
    effect_o.wbb_rsv[WBB_LANE_LINE].idx = (req.wr_wbb && ctx_i.mem.hit) ? ctx_i.mem.idx :
        wbb_first_idx;
    effect_o.wbb_rsv[WBB_LANE_LINE].addr = req.victim_dirty ? addr_of(req.victim_entry.tag, pass_i.set) :
        pass_i.addr;
    effect_o.wbb_rsv[WBB_LANE_LINE].part = req.victim_dirty ? req.victim_entry.part : ctx_i.part;
    effect_o.wbb_rsv[WBB_LANE_BI].valid = complete && req.y_wbb;
    effect_o.wbb_rsv[WBB_LANE_BI].idx = need_wbb_line ? wbb_second_idx : wbb_first_idx;
    effect_o.wbb_rsv[WBB_LANE_BI].addr = addr_of(req.y_entry.tag, pass_i.set);
    effect_o.wbb_rsv[WBB_LANE_BI].part = ctx_i.part;

    // Back-invalidation
    effect_o.bi.valid = complete && req.need_bi;
    effect_o.bi.id = bi_free_idx_i;
    effect_o.bi.addr = addr_of(req.y_entry.tag, pass_i.set);
    effect_o.bi.presence = req.y_entry.presence;
    effect_o.bi.excl = req.y_entry.excl;
    effect_o.bi.to_llc = req.y_to_llc;
    effect_o.bi.way = req.y_way;

    // Occupancy and bandwidth
    effect_o.held.occ_inc = complete && req.alloc;
    effect_o.held.occ_inc_part = ctx_i.part;
    effect_o.held.occ_dec = (complete && req.victim_valid) ? req.victim : '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      effect_o.held.occ_dec_part[w] = lookup_i.tag[w].part;
      effect_o.drain_tag[w] = lookup_i.tag[w].tag;
    end
    effect_o.bw_rd = complete && (req.data_src == SRC_MEM);
    effect_o.bw_rd_part = ctx_i.part;
    effect_o.bw_wr = complete && req.victim_dirty;
    effect_o.bw_wr_part = req.victim_entry.part;

    // Events
    effect_o.rd_hit = complete && req.read && req.llc_hit;
    effect_o.rd_miss = complete && req.read && !req.llc_hit;
    effect_o.wr_hit = complete && (req.wb_data || req.write_line) && req.llc_hit;
    effect_o.wr_miss = complete && (req.wb_data || req.write_line) && !req.llc_hit;
    effect_o.evict = complete && req.victim_valid;

    // Error reports
    effect_o.tag_report = lookup_i.tag_report;
    effect_o.tag_report.valid = complete && !req.is_init && lookup_i.tag_report.valid;
    effect_o.sf_report = lookup_i.sf_report;
    effect_o.sf_report.valid = complete && !req.is_init && lookup_i.sf_report.valid;

    // Maintenance pass
    if (req.is_maint) begin
      effect_o.result.revisit = replay || (maint.left != '0);
      effect_o.bank_valid = complete && (maint.line_read || (maint.drain_read != '0));
      effect_o.bank_cmd.op = maint.drain_pass ? BANK_READ_DRAIN : BANK_READ_WBB;
      effect_o.bank_cmd.way = maint.drain_pass ? '0 : maint.line_way;
      effect_o.drain.ways = complete ? maint.drain_read : '0;
      effect_o.drain.idx = maint.drain_idx;
      effect_o.wbb_rsv[WBB_LANE_LINE].valid = complete && maint.line_take && maint.line_dirty;
      effect_o.wbb_rsv[WBB_LANE_LINE].reuse = 1'b0;
      effect_o.wbb_rsv[WBB_LANE_LINE].from_bank = 1'b1;
      effect_o.wbb_rsv[WBB_LANE_LINE].idx = wbb_first_idx;
      effect_o.wbb_rsv[WBB_LANE_LINE].addr = addr_of(maint.line_entry.tag, pass_i.set);
      effect_o.wbb_rsv[WBB_LANE_LINE].part = maint.line_entry.part;
      effect_o.wbb_rsv[WBB_LANE_BI].valid = complete && maint.flush_take && maint.flush_wbb;
      effect_o.wbb_rsv[WBB_LANE_BI].idx = (maint.line_take && maint.line_dirty) ? wbb_second_idx :
          wbb_first_idx;
      effect_o.wbb_rsv[WBB_LANE_BI].addr = addr_of(maint.flush_entry.tag, pass_i.set);
      // A flush BI has no requester, so its write is charged to partition 0.
      effect_o.wbb_rsv[WBB_LANE_BI].part = '0;
      effect_o.bi.valid = complete && maint.flush_take;
      effect_o.bi.addr = addr_of(maint.flush_entry.tag, pass_i.set);
      effect_o.bi.presence = maint.flush_entry.presence;
      effect_o.bi.excl = maint.flush_entry.excl;
      effect_o.bi.to_llc = maint.flush_to_llc;
      effect_o.bi.way = maint.flush_llc_way;
      effect_o.held.occ_dec = complete ? maint.taken : '0;
      effect_o.bw_wr = complete && maint.line_take && maint.line_dirty;
      effect_o.bw_wr_part = maint.line_entry.part;
    end

    // Scrub pass
    if (req.is_scrub) begin
      effect_o.result.llc_hit = complete && maint.scrub_read;
      effect_o.result.way     = (complete && maint.scrub_found) ? maint.scrub_way : '0;
      effect_o.result.revisit = complete && maint.scrub_busy;
      effect_o.bank_valid     = complete && maint.scrub_read;
      effect_o.bank_cmd.op    = BANK_CHECK;
      effect_o.bank_cmd.way   = maint.scrub_way;
      effect_o.scrub.valid    = complete && maint.scrub_read;
      effect_o.scrub.addr     = addr_of(maint.scrub_entry.tag, pass_i.set);
      effect_o.scrub.way      = maint.scrub_way;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `BLR_COVER(c_two_wbb_entries, complete && need_wbb_line && need_wbb_bi)
  `BLR_COVER(c_overflow_tracker, complete && req.need_bi && !bi_entry)
  `BLR_COVER(c_scrub_bank_short, valid_i && req.is_scrub && maint.scrub_read && wake == RES_BANK_Q)

  `BLR_ASSERT(a_maint_no_request_effect,
              !(valid_i && req.is_maint) || !(req.alloc || req.need_bi || need_snp || need_mem))
  `BLR_ASSERT(a_scrub_no_request_effect,
              !(valid_i && req.is_scrub) || !(req.alloc || req.need_bi || need_snp || need_mem ||
                                              req.sf_line_write || maint.line_take ||
                                              maint.flush_take))
  `BLR_ASSERT(a_fix_local,
              !(valid_i && req.is_fix) || !(req.uses_data || req.alloc || req.need_bi || need_snp ||
                                            need_mem || req.sf_line_write || req.wr_wbb ||
                                            req.victim_valid))
  `BLR_ASSERT(a_fix_row_kept, !(complete && req.is_fix) || !effect_o.tag_we || lookup_i.tag_err)
  `BLR_ASSERT(a_fix_reads_hit_way,
              !(complete && req.fix_hit) || (effect_o.bank_valid &&
                                             effect_o.bank_cmd.op == BANK_READ_DBUF &&
                                             effect_o.bank_cmd.way == req.hit_way))

endmodule
