// =============================================================================
// blr_tag_pipe_request.sv : P4 request outcome and victim choice
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_request
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass in P4. The ID, set, WBB index, SF age, error flags, reports and
    // the removed flag serve the effect and the replay only.
    input logic      valid_i,
    input logic      complete_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t     pass_i,
    input pass_ctx_t ctx_i,
    input lookup_t   lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration
    input logic     alloc_en_i,
    input logic     stash_en_i,
    input way_vec_t gated_ways_i,
    input way_vec_t drain_ways_i,

    // Partition of the pass
    input way_vec_t                        part_mask_i,
    input logic signed [QUOTA_SLACK_W-1:0] part_slack_i,

    // Delta of the pass in P5 in this pass's partition, zero when P5 is empty
    input quota_delta_t quota_delta_i,

    output request_t request_o
);

  // ===========================================================================
  // Request decode
  // ===========================================================================
  logic is_req, is_init, is_clear, is_maint, is_scrub, is_later;
  logic is_rs, is_ru, is_cu, is_wb, is_ev, is_wu, is_sw, is_fix;
  logic [CLUSTERS-1:0] req_vec, tgt_vec;
  /* verilator lint_off UNUSEDSIGNAL */
  // Node IDs and the TxnID serve the tracker's responses only
  payload_t payload;
  /* verilator lint_on UNUSEDSIGNAL */

  assign payload = ctx_i.payload;
  assign is_req = pass_i.kind == PASS_REQ;
  assign is_init = pass_i.kind == PASS_INIT;
  assign is_clear = pass_i.kind == PASS_STASH_CLEAR;
  assign is_maint = pass_i.kind == PASS_MAINT;
  assign is_scrub = pass_i.kind == PASS_SCRUB;
  assign is_later = !(is_req || is_init || is_clear || is_maint || is_scrub);

  assign is_rs = is_req && (pass_i.opcode == REQ_READ_SHARED);
  assign is_ru = is_req && (pass_i.opcode == REQ_READ_UNIQUE);
  assign is_cu = is_req && (pass_i.opcode == REQ_CLEAN_UNIQUE);
  assign is_wb = is_req && (pass_i.opcode == REQ_WRITE_BACK);
  assign is_ev = is_req && (pass_i.opcode == REQ_EVICT);
  assign is_wu = is_req && (pass_i.opcode == REQ_WRITE_UNIQUE);
  assign is_sw = is_req && (pass_i.opcode == REQ_STASH_WRITE);
  assign is_fix = is_req && (pass_i.opcode == REQ_SCRUB_FIX);

  assign req_vec = payload.src_is_cluster ? CLUSTERS'(1) << payload.src_cluster : '0;
  assign tgt_vec = payload.tgt_is_cluster ? CLUSTERS'(1) << payload.tgt_cluster : '0;

  // ===========================================================================
  // Snoop-filter entry of the line
  // ===========================================================================
  sf_entry_t sf_old;
  logic sf_hit;
  logic [CLUSTERS-1:0] presence, others;
  logic req_present, tgt_present;

  assign sf_old      = sf_entry_at(lookup_i.sf_hit, lookup_i.sf);
  assign sf_hit      = |lookup_i.sf_hit;
  assign presence    = sf_old.presence;
  assign others      = presence & ~req_vec;
  assign req_present = |(presence & req_vec);
  assign tgt_present = |(presence & tgt_vec);

  // ===========================================================================
  // Request classes
  // ===========================================================================
  logic comp_only, read, read_unique, write_line, wb_data, stash, uses_data, partial;

  assign comp_only   = is_cu && req_present;
  assign read_unique = is_ru || (is_cu && !req_present);
  assign read        = is_rs || read_unique;
  assign write_line  = is_wu || is_sw;
  assign wb_data     = is_wb && !payload.data_cancel;
  assign stash       = is_sw && stash_en_i && payload.tgt_is_cluster;
  assign uses_data   = read || wb_data || write_line;
  assign partial     = write_line && payload.partial;

  // ===========================================================================
  // Snoops, grant and new SF entry
  // ===========================================================================
  logic [CLUSTERS-1:0] snp_targets;
  snp_op_e snp_op;
  logic unique_holder;
  line_state_e grant;
  logic sf_adds, sf_line_write;
  sf_entry_t sf_new;

  always_comb begin
    snp_targets   = '0;
    snp_op        = SNP_UNIQUE;
    unique_holder = 1'b0;
    grant         = ST_I;
    sf_adds       = 1'b0;
    sf_line_write = 1'b0;
    sf_new        = sf_old;
    sf_new.tag    = tag_of(pass_i.addr);

    if (is_rs) begin
      unique_holder   = sf_old.excl && (others != '0);
      snp_targets     = unique_holder ? others : '0;
      snp_op          = SNP_SHARED;
      grant           = (others != '0) ? ST_S : ST_E;
      sf_adds         = 1'b1;
      sf_new.presence = (others != '0) ? (presence | req_vec) : req_vec;
      sf_new.excl     = (others == '0);
    end else if (read_unique || comp_only) begin
      unique_holder   = sf_old.excl && (others != '0);
      snp_targets     = others;
      grant           = ST_E;
      sf_adds         = 1'b1;
      sf_new.presence = req_vec;
      sf_new.excl     = 1'b1;
    end else if (write_line) begin
      unique_holder = sf_old.excl && (presence != '0);
      snp_targets   = presence;
      if (stash) begin
        sf_adds         = 1'b1;
        sf_new.presence = tgt_vec;
        sf_new.excl     = 1'b1;
      end else begin
        sf_line_write = sf_hit;
        sf_new        = '0;
      end
    end else if (is_wb || is_ev) begin
      sf_line_write   = req_present;
      sf_new.presence = presence & ~req_vec;
      sf_new.excl     = 1'b0;
      sf_new.valid    = (presence & ~req_vec) != '0;
    end else if (is_clear) begin
      sf_line_write   = tgt_present;
      sf_new.presence = presence & ~tgt_vec;
      sf_new.excl     = 1'b0;
      sf_new.valid    = (presence & ~tgt_vec) != '0;
    end

    if (sf_adds) begin
      sf_line_write = 1'b1;
      sf_new.valid  = 1'b1;
      sf_new.rrpv   = sf_hit ? RRPV_HIT : RRPV_INSERT;
    end
  end

  // ===========================================================================
  // Snoop-filter victim
  // ===========================================================================
  // A new entry in a full SF set evicts the SRRIP victim Y, which gets a BI.
  // Y's LLC way is taken out of this pass's candidates, so the BI's dirty
  // data and this pass's fill never meet in one way.
  logic need_bi;
  sf_entry_t y_entry;
  way_vec_t y_llc;
  logic y_resident, y_to_llc, y_wbb;

  assign y_entry = sf_entry_at(lookup_i.sf_slot, lookup_i.sf);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      y_llc[w] = need_bi && lookup_i.tag[w].valid && (lookup_i.tag[w].tag == y_entry.tag);
    end
  end

  way_vec_t y_onehot;
  way_t y_way;

  blr_prio_enc #(
      .N(WAYS)
  ) u_y_way (
      .in_i    (y_llc),
      .onehot_o(y_onehot),
      .index_o (y_way),
      .valid_o (y_resident)
  );

  assign need_bi  = sf_adds && !sf_hit && lookup_i.sf_full;
  assign y_to_llc = y_resident && y_entry.excl;
  assign y_wbb    = need_bi && y_entry.excl && !y_resident;

  // ===========================================================================
  // LLC hit
  // ===========================================================================
  logic llc_hit, hit_use, miss, hit_write, hit_busy, fix_hit;
  way_t hit_way;
  logic line_dirty;

  way_vec_t hit_onehot;

  blr_prio_enc #(
      .N(WAYS)
  ) u_hit_way (
      .in_i    (lookup_i.llc_hit),
      .onehot_o(hit_onehot),
      .index_o (hit_way),
      .valid_o (llc_hit)
  );

  assign hit_use    = llc_hit && uses_data;
  assign miss       = !llc_hit && uses_data;
  assign line_dirty = wb_data || write_line || unique_holder;
  assign hit_write  = hit_use && line_dirty;

  // A scrub repair rewrites the line in place and leaves the tag row alone
  assign fix_hit    = is_fix && llc_hit;
  assign hit_busy   = (hit_write || fix_hit) && ((hit_onehot & ctx_i.busy) != '0);

  // ===========================================================================
  // Data source
  // ===========================================================================
  // A fill that misses always takes a memory read slot. The memory port
  // serves it from the line's WBB entry when that holds the newest data, and
  // otherwise reads memory after any write of the line in flight.
  logic need_fill;
  data_src_e data_src;

  assign need_fill = read || partial;

  always_comb begin
    data_src = SRC_NONE;
    if ((need_fill && hit_use) || fix_hit) data_src = SRC_LLC;
    else if (need_fill && miss) data_src = (ctx_i.mem.hit && ctx_i.mem.data) ? SRC_WBB : SRC_MEM;
  end

  // ===========================================================================
  // Quota test
  // ===========================================================================
  // The slack counts every pass up to the one in P5. That pass's own delta
  // in this partition is folded in here.
  localparam int unsigned DecW = $clog2(WAYS + 1);

  logic inc_here, at_quota;
  logic [DecW-1:0] dec_count;
  logic signed [QUOTA_SLACK_W:0] dec_signed, inc_signed, quota_need;

  assign inc_here = quota_delta_i.inc;

  always_comb begin
    dec_count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      dec_count = dec_count + DecW'(quota_delta_i.dec[w]);
    end
  end

  assign dec_signed = $signed({{(QUOTA_SLACK_W + 1 - DecW) {1'b0}}, dec_count});
  assign inc_signed = $signed({{QUOTA_SLACK_W{1'b0}}, inc_here});
  assign quota_need = dec_signed - inc_signed;
  assign at_quota   = $signed({part_slack_i[QUOTA_SLACK_W-1], part_slack_i}) >= quota_need;

  // ===========================================================================
  // Victim choice
  // ===========================================================================
  // The choice is made for both candidate sets, the partition's mask and its
  // own lines, and the quota test selects one at the end, so that test stays
  // off the path through the SRRIP pick.
  way_vec_t llc_invalid, excluded, cand, victim;
  way_vec_t [1:0] cand_by, victim_by;
  way_t [1:0] victim_way_by;
  logic [1:0] found_by, aged_by;
  logic [1:0][1:0] age_by;
  logic [WAYS-1:0][1:0] llc_rrpv;
  logic found, aged;
  logic [1:0] age;
  logic alloc;
  tag_entry_t victim_entry;
  way_t victim_way;
  logic victim_valid, victim_dirty;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      llc_invalid[w] = !lookup_i.tag[w].valid;
      llc_rrpv[w]    = lookup_i.tag[w].rrpv;
    end
  end

  assign excluded   = gated_ways_i | drain_ways_i | ctx_i.busy | y_llc;
  assign cand_by[0] = part_mask_i & ~excluded;
  assign cand_by[1] = lookup_i.own & ~excluded;

  for (genvar side = 0; side < 2; side++) begin : g_llc_pick
    blr_tag_rrip_pick u_llc_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .cand_i   (cand_by[side]),
        .invalid_i(llc_invalid),
        .rrpv_i   (llc_rrpv),
        .found_o  (found_by[side]),
        .way_o    (victim_by[side]),
        .index_o  (victim_way_by[side]),
        .aged_o   (aged_by[side]),
        .age_o    (age_by[side])
    );
  end

  assign cand       = cand_by[at_quota];
  assign victim     = victim_by[at_quota];
  assign victim_way = victim_way_by[at_quota];
  assign found      = found_by[at_quota];
  assign aged       = aged_by[at_quota];
  assign age        = age_by[at_quota];

  assign victim_entry = tag_entry_at(victim, lookup_i.tag);
  assign alloc        = miss && alloc_en_i && found;
  assign victim_valid = alloc && victim_entry.valid;
  assign victim_dirty = victim_valid && victim_entry.dirty;

  // ===========================================================================
  // Data destination
  // ===========================================================================
  logic wr_llc, wr_wbb;

  assign wr_llc = hit_write || alloc || fix_hit;
  assign wr_wbb = miss && !alloc && line_dirty;

  // ===========================================================================
  // Output
  // ===========================================================================
  always_comb begin
    request_o               = '0;
    request_o.is_req        = is_req;
    request_o.is_init       = is_init;
    request_o.is_maint      = is_maint;
    request_o.is_scrub      = is_scrub;
    request_o.is_later      = is_later;
    request_o.is_fix        = is_fix;
    request_o.read          = read;
    request_o.comp_only     = comp_only;
    request_o.write_line    = write_line;
    request_o.wb_data       = wb_data;
    request_o.stash         = stash;
    request_o.uses_data     = uses_data;
    request_o.need_fill     = need_fill;
    request_o.line_dirty    = line_dirty;
    request_o.unique_holder = unique_holder;
    request_o.snp_op        = snp_op;
    request_o.snp_targets   = snp_targets;
    request_o.grant         = grant;
    request_o.sf_hit        = sf_hit;
    request_o.sf_line_write = sf_line_write;
    request_o.sf_new        = sf_new;
    request_o.need_bi       = need_bi;
    request_o.y_entry       = y_entry;
    request_o.y_onehot      = y_onehot;
    request_o.y_way         = y_way;
    request_o.y_to_llc      = y_to_llc;
    request_o.y_wbb         = y_wbb;
    request_o.llc_hit       = llc_hit;
    request_o.hit_onehot    = hit_onehot;
    request_o.hit_way       = hit_way;
    request_o.hit_use       = hit_use;
    request_o.miss          = miss;
    request_o.hit_busy      = hit_busy;
    request_o.fix_hit       = fix_hit;
    request_o.data_src      = data_src;
    request_o.cand          = cand;
    request_o.victim        = victim;
    request_o.victim_way    = victim_way;
    request_o.victim_entry  = victim_entry;
    request_o.aged          = aged;
    request_o.age           = age;
    request_o.alloc         = alloc;
    request_o.victim_valid  = victim_valid;
    request_o.victim_dirty  = victim_dirty;
    request_o.wr_llc        = wr_llc;
    request_o.wr_wbb        = wr_wbb;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `BLR_COVER(c_y_way_excluded, complete_i && alloc && y_resident)
  `BLR_COVER(c_bi_to_llc, complete_i && y_to_llc)
  `BLR_COVER(c_hit_way_busy, valid_i && !pass_i.kill && hit_busy)
  `BLR_COVER(c_quota_own_line, complete_i && alloc && at_quota)
  `BLR_COVER(c_quota_inc, valid_i && inc_here && (dec_count == '0))
  `BLR_COVER(c_quota_dec, valid_i && !inc_here && (dec_count != '0))
  `BLR_COVER(c_quota_multi_dec, valid_i && (dec_count > DecW'(1)))
  `BLR_COVER(c_fix_hit, complete_i && fix_hit)
  `BLR_COVER(c_fix_miss, complete_i && is_fix && !llc_hit)
  `BLR_COVER(c_fix_busy, valid_i && !pass_i.kill && fix_hit && hit_busy)

  `BLR_ASSERT(a_y_onehot, !valid_i || is_init || $onehot0(y_llc))
  `BLR_ASSERT(
      a_victim_legal,
      !(complete_i && alloc) || ((victim & (ctx_i.busy | gated_ways_i | drain_ways_i | y_llc)) == '0))
  `BLR_ASSERT(a_read_from_cluster,
              !(valid_i && (is_rs || is_ru || is_cu || is_wb || is_ev)) || payload.src_is_cluster)

endmodule
