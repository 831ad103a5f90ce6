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

    // Occupancy delta of the pass in P5, zero when P5 is empty
    input held_t held_i,

    output effect_t effect_o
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

  always_comb begin
    sf_old = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (lookup_i.sf_hit[w]) sf_old = sf_old | lookup_i.sf[w];
    end
  end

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

  always_comb begin
    y_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (lookup_i.sf_slot[w]) y_entry = y_entry | lookup_i.sf[w];
    end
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
  way_vec_t dec_here;
  logic [DecW-1:0] dec_count;
  logic signed [QUOTA_SLACK_W:0] dec_signed, inc_signed, quota_need;

  assign inc_here = held_i.occ_inc && (held_i.occ_inc_part == ctx_i.part);

  always_comb begin
    dec_count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      dec_here[w] = held_i.occ_dec[w] && (held_i.occ_dec_part[w] == ctx_i.part);
      dec_count   = dec_count + DecW'(dec_here[w]);
    end
  end

  assign dec_signed = $signed({{(QUOTA_SLACK_W + 1 - DecW) {1'b0}}, dec_count});
  assign inc_signed = $signed({{QUOTA_SLACK_W{1'b0}}, inc_here});
  assign quota_need = dec_signed - inc_signed;
  assign at_quota   = $signed({part_slack_i[QUOTA_SLACK_W-1], part_slack_i}) >= quota_need;

  // ===========================================================================
  // Victim choice
  // ===========================================================================
  way_vec_t base, cand, llc_invalid, victim;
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

  assign base = at_quota ? lookup_i.own : part_mask_i;
  assign cand = base & ~gated_ways_i & ~drain_ways_i & ~ctx_i.busy & ~y_llc;

  blr_tag_rrip_pick u_llc_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cand_i   (cand),
      .invalid_i(llc_invalid),
      .rrpv_i   (llc_rrpv),
      .found_o  (found),
      .way_o    (victim),
      .index_o  (victim_way),
      .aged_o   (aged),
      .age_o    (age)
  );

  always_comb begin
    victim_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (victim[w]) victim_entry = victim_entry | lookup_i.tag[w];
    end
  end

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
  assign need_bank     = (data_src == SRC_LLC) || victim_dirty;
  assign need_snp      = snp_targets != '0;
  assign need_mem      = need_fill && miss;

  // WBB entries: the line lane serves a write with no way, possible dirty
  // data with no way, or a dirty victim. The BI lane serves Y.
  assign need_wbb_line = (wr_wbb && !ctx_i.mem.hit) || victim_dirty;
  assign need_wbb_bi   = y_wbb;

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
  // Maintenance lines
  // ===========================================================================
  // Selections other than the way groups clean one selected line per pass,
  // the lowest that no live transaction reserves. A dirty line needs a
  // bank-queue slot and a WBB entry, and without them it is left for the
  // revisit.
  maint_sel_e maint_sel;
  tag_t maint_arg;
  way_vec_t m_select, m_free, m_onehot, m_taken, m_left, maint_taken;
  way_t m_way;
  logic m_found, m_dirty, m_take, m_read, drain_pass;
  tag_entry_t m_entry;

  assign maint_sel = maint_sel_e'(3'(pass_i.id - HOME_ID_W'(HOME_IDS)));
  assign maint_arg = tag_of(pass_i.addr);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      unique case (maint_sel)
        MSEL_LINE:   m_select[w] = lookup_i.llc_hit[w];
        MSEL_WAY:    m_select[w] = maint_arg[WAY_W-1:0] == way_t'(w);
        MSEL_PART:   m_select[w] = lookup_i.tag[w].part == maint_arg[PART_W-1:0];
        MSEL_ALL:    m_select[w] = 1'b1;
        MSEL_GROUPS: m_select[w] = maint_arg[w/(WAYS/WAY_GROUPS)];
        default:     m_select[w] = 1'b0;
      endcase
      m_select[w] = is_maint && lookup_i.tag[w].valid && m_select[w];
    end
  end

  assign m_free = m_select & ~ctx_i.busy;

  blr_prio_enc #(
      .N(WAYS)
  ) u_maint_way (
      .in_i    (m_free),
      .onehot_o(m_onehot),
      .index_o (m_way),
      .valid_o (m_found)
  );

  always_comb begin
    m_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (m_onehot[w]) m_entry = m_entry | lookup_i.tag[w];
    end
  end

  assign drain_pass = is_maint && (maint_sel == MSEL_GROUPS);
  assign m_dirty = m_found && m_entry.dirty;
  assign m_take = !drain_pass && m_found && (!m_dirty || (bankq_free_i[bank] && wbb_first_ok));
  assign m_read = m_take && m_dirty;
  assign m_taken = m_take ? m_onehot : '0;

  // ===========================================================================
  // Drain lines
  // ===========================================================================
  // A drain pass takes every selected clean line that is not busy, and the
  // dirty ones lowest way first, one per free WBB entry. The n-th dirty way
  // gets the n-th free entry, so both sides are ranked by prefix counts and
  // matched by rank. The reads share one bank command, which needs a queue
  // slot and the bank's drain register.
  way_vec_t d_clean, d_dirty, d_read, d_taken;
  logic [WAYS-1:0][WAY_W-1:0] way_rank;
  logic [WBB_ENTRIES-1:0][WBB_W-1:0] entry_rank;
  logic [WAYS-1:0][WBB_ENTRIES-1:0] d_match;
  logic [WAYS-1:0][WBB_W-1:0] d_idx;
  logic d_bank_ok;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      d_clean[w] = drain_pass && m_free[w] && !lookup_i.tag[w].dirty;
      d_dirty[w] = drain_pass && m_free[w] && lookup_i.tag[w].dirty;
    end
  end

  always_comb begin
    logic [WAY_W-1:0] ways_below;
    logic [WBB_W-1:0] entries_below;
    ways_below = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      way_rank[w] = ways_below;
      ways_below  = ways_below + WAY_W'(d_dirty[w]);
    end
    entries_below = '0;
    for (int unsigned e = 0; e < WBB_ENTRIES; e++) begin
      entry_rank[e] = entries_below;
      entries_below = entries_below + WBB_W'(wbb_free_i[e]);
    end
  end

  assign d_bank_ok = bankq_free_i[bank] && bank_drain_free_i[bank];

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      d_idx[w] = '0;
      for (int unsigned e = 0; e < WBB_ENTRIES; e++) begin
        d_match[w][e] = wbb_free_i[e] && (32'(entry_rank[e]) == 32'(way_rank[w]));
        if (d_match[w][e]) d_idx[w] = d_idx[w] | WBB_W'(e);
      end
      d_read[w] = d_dirty[w] && d_bank_ok && (d_match[w] != '0);
    end
  end

  assign d_taken     = d_clean | d_read;
  assign maint_taken = m_taken | d_taken;
  assign m_left      = m_select & ~maint_taken;

  // ===========================================================================
  // Full-flush SF entry
  // ===========================================================================
  // Under a full flush one valid SF entry is back-invalidated per pass. The
  // entry of the line invalidated in the same pass waits for the revisit, so
  // its BI never writes into the way that the pass frees.
  logic flush_sf, f_found, f_take, f_resident, f_to_llc, f_wbb, f_wbb_ok;
  way_vec_t f_cand, f_onehot, f_llc, f_llc_onehot, f_left;
  /* verilator lint_off UNUSEDSIGNAL */
  // The SF way is used one-hot only
  way_t f_way;
  /* verilator lint_on UNUSEDSIGNAL */
  way_t f_llc_way;
  sf_entry_t f_entry;

  assign flush_sf = is_maint && (maint_sel == MSEL_ALL);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      f_cand[w] = flush_sf && lookup_i.sf[w].valid &&
          !(m_found && (lookup_i.sf[w].tag == m_entry.tag));
    end
  end

  blr_prio_enc #(
      .N(WAYS)
  ) u_flush_sf_way (
      .in_i    (f_cand),
      .onehot_o(f_onehot),
      .index_o (f_way),
      .valid_o (f_found)
  );

  always_comb begin
    f_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (f_onehot[w]) f_entry = f_entry | lookup_i.sf[w];
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      f_llc[w] = f_found && lookup_i.tag[w].valid && (lookup_i.tag[w].tag == f_entry.tag);
    end
  end

  blr_prio_enc #(
      .N(WAYS)
  ) u_flush_llc_way (
      .in_i    (f_llc),
      .onehot_o(f_llc_onehot),
      .index_o (f_llc_way),
      .valid_o (f_resident)
  );

  assign f_to_llc = f_resident && f_entry.excl;
  assign f_wbb    = f_found && f_entry.excl && !f_resident;
  assign f_wbb_ok = !f_wbb || ((m_take && m_dirty) ? wbb_second_ok : wbb_first_ok);
  assign f_take   = f_found && bi_free_i && f_wbb_ok;

  // The entry held back for the line taken in this pass is left too.
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      f_left[w] = flush_sf && lookup_i.sf[w].valid && !(f_take && f_onehot[w]);
    end
  end

  // ===========================================================================
  // Scrub read
  // ===========================================================================
  // A scrub pass checks the lowest valid way from the first way named in its
  // address. Gated ways hold no line and are never read. A busy way is left
  // for a revisit, because the transaction that holds it may be writing it.
  way_t scrub_first, s_way;
  way_vec_t s_select, s_onehot;
  logic s_found, s_busy, s_read;
  tag_entry_t s_entry;

  assign scrub_first = maint_arg[WAY_W-1:0];

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      s_select[w] = is_scrub && lookup_i.tag[w].valid && !gated_ways_i[w] &&
          (way_t'(w) >= scrub_first);
    end
  end

  blr_prio_enc #(
      .N(WAYS)
  ) u_scrub_way (
      .in_i    (s_select),
      .onehot_o(s_onehot),
      .index_o (s_way),
      .valid_o (s_found)
  );

  always_comb begin
    s_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (s_onehot[w]) s_entry = s_entry | lookup_i.tag[w];
    end
  end

  assign s_busy = s_found && ((s_onehot & ctx_i.busy) != '0);
  assign s_read = s_found && !s_busy;

  // ===========================================================================
  // Replay
  // ===========================================================================
  logic replay, complete;
  res_e wake;

  always_comb begin
    replay = 1'b1;
    wake   = RES_NONE;
    if (pass_i.kill || hit_busy) wake = RES_SET_BUSY;
    else if (is_later) wake = RES_NONE;
    else if ((need_bank || (is_scrub && s_read)) && !bankq_free_i[bank]) wake = RES_BANK_Q;
    else if (need_snp && !snp_q_free_i) wake = RES_SNP_Q;
    else if (need_mem && (mem_rd_free_i == '0)) wake = RES_MEM_RD;
    else if (!wbb_ok) wake = RES_WBB;
    else if (need_bi && !bi_free_i) wake = RES_BI;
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
      if (alloc && aged && cand[w]) tag_row[w].rrpv = lookup_i.tag[w].rrpv + age;
      if (hit_use && hit_onehot[w]) begin
        tag_row[w].rrpv  = RRPV_HIT;
        tag_row[w].dirty = lookup_i.tag[w].dirty || line_dirty;
      end
      if (alloc && victim[w]) begin
        tag_row[w].valid = 1'b1;
        tag_row[w].dirty = line_dirty;
        tag_row[w].part  = ctx_i.part;
        tag_row[w].rrpv  = RRPV_INSERT;
        tag_row[w].tag   = tag_of(pass_i.addr);
      end
      if (y_to_llc && y_onehot[w]) tag_row[w].dirty = 1'b1;
      if (f_take && f_to_llc && f_llc_onehot[w]) tag_row[w].dirty = 1'b1;
      if (maint_taken[w]) tag_row[w] = '0;
      if (is_init) tag_row[w] = '0;
    end
  end

  // ===========================================================================
  // New SF row
  // ===========================================================================
  sf_entry_t [WAYS-1:0] sf_row;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      sf_row[w] = lookup_i.sf[w];
      if (need_bi) sf_row[w].rrpv = lookup_i.sf[w].rrpv + lookup_i.sf_age;
      if (sf_line_write && (sf_hit ? lookup_i.sf_hit[w] : lookup_i.sf_slot[w])) sf_row[w] = sf_new;
      if (f_take && f_onehot[w]) sf_row[w] = '0;
      if (is_init) sf_row[w] = '0;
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
    if (complete && is_req) begin
      effect_o.result.llc_hit           = llc_hit;
      effect_o.result.way_rsv           = wr_llc;
      effect_o.result.way               = llc_hit ? hit_way : (alloc ? victim_way : '0);
      effect_o.result.grant             = grant;
      effect_o.result.comp_only         = comp_only;
      effect_o.result.snp_sent          = need_snp;
      effect_o.result.snp_unique_holder = unique_holder;
      effect_o.result.data_src          = data_src;
      effect_o.result.wr_llc            = wr_llc;
      effect_o.result.wr_wbb            = wr_wbb;
      effect_o.result.bi_alloc          = need_bi;
      effect_o.result.bi_idx            = (need_bi && bi_entry) ? BI_W'(bi_free_idx_i) : '0;
      effect_o.result.stash_snp         = stash;
    end
    if (complete && !is_init) effect_o.result.err_fatal = lookup_i.fatal;

    // Rows
    effect_o.tag_we = complete && (is_init || hit_use || alloc || y_to_llc || (maint_taken != '0) ||
                                   (f_take && f_to_llc) || lookup_i.tag_err);
    effect_o.tag_row = tag_row;
    effect_o.sf_we = complete && (is_init || sf_line_write || f_take || lookup_i.sf_err);
    effect_o.sf_row = sf_row;

    // Bank command
    effect_o.bank_valid = complete && need_bank;
    effect_o.bank = bank;
    effect_o.bank_cmd.op = (data_src == SRC_LLC) ? BANK_READ_DBUF : BANK_READ_WBB;
    effect_o.bank_cmd.row = row_of(pass_i.set);
    effect_o.bank_cmd.way = (data_src == SRC_LLC) ? hit_way : victim_way;
    effect_o.bank_cmd.id = pass_i.id;
    effect_o.bank_cmd.quiet = is_fix;

    // Snoop request and memory read
    effect_o.snp.valid = complete && need_snp;
    effect_o.snp.id = pass_i.id;
    effect_o.snp.opcode = snp_op;
    effect_o.snp.addr = pass_i.addr;
    effect_o.snp.targets = snp_targets;
    effect_o.mem_rd.valid = complete && need_mem;
    effect_o.mem_rd.id = pass_i.id;
    effect_o.mem_rd.addr = pass_i.addr;
    effect_o.mem_rd.part = ctx_i.part;

    // WBB reservations
    effect_o.wbb_rsv[WBB_LANE_LINE].valid = complete && (wr_wbb || victim_dirty);
    effect_o.wbb_rsv[WBB_LANE_LINE].reuse = wr_wbb && ctx_i.mem.hit;
    effect_o.wbb_rsv[WBB_LANE_LINE].from_bank = victim_dirty;
    effect_o.wbb_rsv[WBB_LANE_LINE].idx = (wr_wbb && ctx_i.mem.hit) ? ctx_i.mem.idx : wbb_first_idx;
    effect_o.wbb_rsv[WBB_LANE_LINE].addr = victim_dirty ? addr_of(victim_entry.tag, pass_i.set) :
        pass_i.addr;
    effect_o.wbb_rsv[WBB_LANE_LINE].part = victim_dirty ? victim_entry.part : ctx_i.part;
    effect_o.wbb_rsv[WBB_LANE_BI].valid = complete && y_wbb;
    effect_o.wbb_rsv[WBB_LANE_BI].idx = need_wbb_line ? wbb_second_idx : wbb_first_idx;
    effect_o.wbb_rsv[WBB_LANE_BI].addr = addr_of(y_entry.tag, pass_i.set);
    effect_o.wbb_rsv[WBB_LANE_BI].part = ctx_i.part;

    // Back-invalidation
    effect_o.bi.valid = complete && need_bi;
    effect_o.bi.id = bi_free_idx_i;
    effect_o.bi.addr = addr_of(y_entry.tag, pass_i.set);
    effect_o.bi.presence = y_entry.presence;
    effect_o.bi.excl = y_entry.excl;
    effect_o.bi.to_llc = y_to_llc;
    effect_o.bi.way = y_way;

    // Occupancy and bandwidth
    effect_o.held.occ_inc = complete && alloc;
    effect_o.held.occ_inc_part = ctx_i.part;
    effect_o.held.occ_dec = (complete && victim_valid) ? victim : '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      effect_o.held.occ_dec_part[w] = lookup_i.tag[w].part;
      effect_o.drain_tag[w] = lookup_i.tag[w].tag;
    end
    effect_o.bw_rd = complete && (data_src == SRC_MEM);
    effect_o.bw_rd_part = ctx_i.part;
    effect_o.bw_wr = complete && victim_dirty;
    effect_o.bw_wr_part = victim_entry.part;

    // Events
    effect_o.rd_hit = complete && read && llc_hit;
    effect_o.rd_miss = complete && read && !llc_hit;
    effect_o.wr_hit = complete && (wb_data || write_line) && llc_hit;
    effect_o.wr_miss = complete && (wb_data || write_line) && !llc_hit;
    effect_o.evict = complete && victim_valid;

    // Error reports
    effect_o.tag_report = lookup_i.tag_report;
    effect_o.tag_report.valid = complete && !is_init && lookup_i.tag_report.valid;
    effect_o.sf_report = lookup_i.sf_report;
    effect_o.sf_report.valid = complete && !is_init && lookup_i.sf_report.valid;

    // Maintenance pass
    if (is_maint) begin
      effect_o.result.revisit = replay || ((m_left | f_left) != '0);
      effect_o.bank_valid = complete && (m_read || (d_read != '0));
      effect_o.bank_cmd.op = drain_pass ? BANK_READ_DRAIN : BANK_READ_WBB;
      effect_o.bank_cmd.way = drain_pass ? '0 : m_way;
      effect_o.drain.ways = complete ? d_read : '0;
      effect_o.drain.idx = d_idx;
      effect_o.wbb_rsv[WBB_LANE_LINE].valid = complete && m_take && m_dirty;
      effect_o.wbb_rsv[WBB_LANE_LINE].reuse = 1'b0;
      effect_o.wbb_rsv[WBB_LANE_LINE].from_bank = 1'b1;
      effect_o.wbb_rsv[WBB_LANE_LINE].idx = wbb_first_idx;
      effect_o.wbb_rsv[WBB_LANE_LINE].addr = addr_of(m_entry.tag, pass_i.set);
      effect_o.wbb_rsv[WBB_LANE_LINE].part = m_entry.part;
      effect_o.wbb_rsv[WBB_LANE_BI].valid = complete && f_take && f_wbb;
      effect_o.wbb_rsv[WBB_LANE_BI].idx = (m_take && m_dirty) ? wbb_second_idx : wbb_first_idx;
      effect_o.wbb_rsv[WBB_LANE_BI].addr = addr_of(f_entry.tag, pass_i.set);
      // A flush BI has no requester, so its write is charged to partition 0.
      effect_o.wbb_rsv[WBB_LANE_BI].part = '0;
      effect_o.bi.valid = complete && f_take;
      effect_o.bi.addr = addr_of(f_entry.tag, pass_i.set);
      effect_o.bi.presence = f_entry.presence;
      effect_o.bi.excl = f_entry.excl;
      effect_o.bi.to_llc = f_to_llc;
      effect_o.bi.way = f_llc_way;
      effect_o.held.occ_dec = complete ? maint_taken : '0;
      effect_o.bw_wr = complete && m_take && m_dirty;
      effect_o.bw_wr_part = m_entry.part;
    end

    // Scrub pass
    if (is_scrub) begin
      effect_o.result.llc_hit = complete && s_read;
      effect_o.result.way     = (complete && s_found) ? s_way : '0;
      effect_o.result.revisit = complete && s_busy;
      effect_o.bank_valid     = complete && s_read;
      effect_o.bank_cmd.op    = BANK_CHECK;
      effect_o.bank_cmd.way   = s_way;
      effect_o.scrub.valid    = complete && s_read;
      effect_o.scrub.addr     = addr_of(s_entry.tag, pass_i.set);
      effect_o.scrub.way      = s_way;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  int d_read_count, d_dirty_count, d_free_count, d_expect_count;

  assign d_read_count   = $countones(d_read);
  assign d_dirty_count  = $countones(d_dirty);
  assign d_free_count   = $countones(wbb_free_i);
  assign d_expect_count = (d_dirty_count < d_free_count) ? d_dirty_count : d_free_count;

  // Every read way has a free entry of its own.
  function automatic logic drain_entries_ok(input way_vec_t reads,
                                            input logic [WAYS-1:0][WBB_W-1:0] idx,
                                            input logic [WBB_ENTRIES-1:0] free);
    logic [WBB_ENTRIES-1:0] used;
    used = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (reads[w]) begin
        if (!free[idx[w]] || used[idx[w]]) return 1'b0;
        used[idx[w]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  `BLR_COVER(c_y_way_excluded, complete && alloc && y_resident)
  `BLR_COVER(c_bi_to_llc, complete && y_to_llc)
  `BLR_COVER(c_hit_way_busy, valid_i && !pass_i.kill && hit_busy)
  `BLR_COVER(c_quota_own_line, complete && alloc && at_quota)
  `BLR_COVER(c_quota_inc, valid_i && inc_here && (dec_count == '0))
  `BLR_COVER(c_quota_dec, valid_i && !inc_here && (dec_count != '0))
  `BLR_COVER(c_quota_multi_dec, valid_i && (dec_count > DecW'(1)))
  `BLR_COVER(c_two_wbb_entries, complete && need_wbb_line && need_wbb_bi)
  `BLR_COVER(c_overflow_tracker, complete && need_bi && !bi_entry)
  `BLR_COVER(c_maint_dirty, complete && m_take && m_dirty)
  `BLR_COVER(c_maint_busy_left, complete && is_maint && ((m_select & ctx_i.busy) != '0))
  `BLR_COVER(c_maint_wbb_short, complete && m_found && !m_take)
  `BLR_COVER(c_flush_bi_to_llc, complete && f_take && f_to_llc)
  `BLR_COVER(c_flush_bi_wbb, complete && f_take && f_wbb && m_take && m_dirty)
  `BLR_COVER(c_drain_many_reads, complete && ($countones(d_read) > 1))
  `BLR_COVER(c_drain_clean_and_dirty, complete && (d_clean != '0) && (d_read != '0))
  `BLR_COVER(c_drain_wbb_short, complete && d_bank_ok && (d_read != d_dirty))
  `BLR_COVER(c_drain_bank_short, complete && (d_dirty != '0) && !d_bank_ok)
  `BLR_COVER(c_scrub_read, complete && is_scrub && s_read)
  `BLR_COVER(c_scrub_busy_way, complete && is_scrub && s_busy)
  `BLR_COVER(c_scrub_bank_short, valid_i && is_scrub && s_read && wake == RES_BANK_Q)

  `BLR_ASSERT(a_y_onehot, !valid_i || is_init || $onehot0(y_llc))
  `BLR_ASSERT(
      a_victim_legal,
      !(complete && alloc) || ((victim & (ctx_i.busy | gated_ways_i | drain_ways_i | y_llc)) == '0))
  `BLR_ASSERT(a_maint_not_busy, !(complete && m_take) || ((m_onehot & ctx_i.busy) == '0))
  `BLR_ASSERT(a_drain_not_busy, !complete || ((d_taken & ctx_i.busy) == '0))
  `BLR_ASSERT(a_drain_not_gated, !complete || ((d_read & gated_ways_i) == '0))
  `BLR_ASSERT(a_drain_only_groups, drain_pass || (d_taken == '0))
  `BLR_ASSERT(a_drain_entries, !complete || drain_entries_ok(d_read, d_idx, wbb_free_i))
  `BLR_ASSERT(a_drain_count, !(complete && d_bank_ok) || (d_read_count == d_expect_count))
  `BLR_ASSERT(a_maint_sel_known, !(valid_i && is_maint) || (32'(maint_sel) < MAINT_SELS))
  `BLR_ASSERT(a_maint_no_request_effect,
              !(valid_i && is_maint) || !(alloc || need_bi || need_snp || need_mem))
  `BLR_ASSERT(a_scrub_no_request_effect,
              !(valid_i && is_scrub) || !(alloc || need_bi || need_snp || need_mem || sf_line_write ||
                                          m_take || f_take))
  `BLR_ASSERT(a_scrub_way_legal,
              !(complete && is_scrub && s_read) || ((s_onehot & (ctx_i.busy | gated_ways_i)) == '0))
  `BLR_ASSERT(a_scrub_from_first_way, !(complete && is_scrub && s_found) || (s_way >= scrub_first))
  `BLR_COVER(c_fix_hit, complete && fix_hit)
  `BLR_COVER(c_fix_miss, complete && is_fix && !llc_hit)
  `BLR_COVER(c_fix_busy, valid_i && !pass_i.kill && fix_hit && hit_busy)

  `BLR_ASSERT(a_fix_local,
              !(valid_i && is_fix) || !(uses_data || alloc || need_bi || need_snp || need_mem ||
                                        sf_line_write || wr_wbb || victim_valid))
  `BLR_ASSERT(a_fix_row_kept, !(complete && is_fix) || !effect_o.tag_we || lookup_i.tag_err)
  `BLR_ASSERT(a_fix_reads_hit_way,
              !(complete && fix_hit) || (effect_o.bank_valid &&
                                         effect_o.bank_cmd.op == BANK_READ_DBUF &&
                                         effect_o.bank_cmd.way == hit_way))
  `BLR_ASSERT(a_read_from_cluster,
              !(valid_i && (is_rs || is_ru || is_cu || is_wb || is_ev)) || payload.src_is_cluster)

endmodule
