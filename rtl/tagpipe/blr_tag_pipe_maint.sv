// =============================================================================
// blr_tag_pipe_maint.sv : P4 maintenance, drain, flush and scrub choice
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_maint
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass in P4
    input logic                           valid_i,
    input logic                           complete_i,
    input pass_kind_e                     kind_i,
    input logic       [HOME_ID_W-1:0]     id_i,
    input line_addr_t                     addr_i,
    input set_t                           set_i,
    input way_vec_t                       busy_i,
    input tag_entry_t [     WAYS-1:0]     tag_i,
    input sf_entry_t  [     WAYS-1:0]     sf_i,
    input way_vec_t                       llc_hit_i,
    input way_vec_t                       gated_ways_i,

    // Resources, each already net of the pass in P5
    input logic [      BANKS-1:0] bankq_free_i,
    input logic [      BANKS-1:0] bank_drain_free_i,
    input logic [WBB_ENTRIES-1:0] wbb_free_i,
    input logic                   wbb_first_ok_i,
    input logic                   wbb_second_ok_i,
    input logic                   bi_free_i,

    output maint_t maint_o
);

  logic is_maint, is_scrub;
  bank_t bank;

  assign is_maint = kind_i == PASS_MAINT;
  assign is_scrub = kind_i == PASS_SCRUB;
  assign bank     = bank_of(set_i);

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

  assign maint_sel = maint_sel_e'(3'(id_i - HOME_ID_W'(HOME_IDS)));
  assign maint_arg = tag_of(addr_i);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      unique case (maint_sel)
        MSEL_LINE:   m_select[w] = llc_hit_i[w];
        MSEL_WAY:    m_select[w] = maint_arg[WAY_W-1:0] == way_t'(w);
        MSEL_PART:   m_select[w] = tag_i[w].part == maint_arg[PART_W-1:0];
        MSEL_ALL:    m_select[w] = 1'b1;
        MSEL_GROUPS: m_select[w] = maint_arg[w/(WAYS/WAY_GROUPS)];
        default:     m_select[w] = 1'b0;
      endcase
      m_select[w] = is_maint && tag_i[w].valid && m_select[w];
    end
  end

  assign m_free = m_select & ~busy_i;

  blr_prio_enc #(
      .N(WAYS)
  ) u_maint_way (
      .in_i    (m_free),
      .onehot_o(m_onehot),
      .index_o (m_way),
      .valid_o (m_found)
  );

  assign m_entry = tag_entry_at(m_onehot, tag_i);
  assign drain_pass = is_maint && (maint_sel == MSEL_GROUPS);
  assign m_dirty = m_found && m_entry.dirty;
  assign m_take = !drain_pass && m_found && (!m_dirty || (bankq_free_i[bank] && wbb_first_ok_i));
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
      d_clean[w] = drain_pass && m_free[w] && !tag_i[w].dirty;
      d_dirty[w] = drain_pass && m_free[w] && tag_i[w].dirty;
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
      f_cand[w] = flush_sf && sf_i[w].valid && !(m_found && (sf_i[w].tag == m_entry.tag));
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

  assign f_entry = sf_entry_at(f_onehot, sf_i);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      f_llc[w] = f_found && tag_i[w].valid && (tag_i[w].tag == f_entry.tag);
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
  assign f_wbb_ok = !f_wbb || ((m_take && m_dirty) ? wbb_second_ok_i : wbb_first_ok_i);
  assign f_take   = f_found && bi_free_i && f_wbb_ok;

  // The entry held back for the line taken in this pass is left too.
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      f_left[w] = flush_sf && sf_i[w].valid && !(f_take && f_onehot[w]);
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
      s_select[w] = is_scrub && tag_i[w].valid && !gated_ways_i[w] && (way_t'(w) >= scrub_first);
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

  assign s_entry = tag_entry_at(s_onehot, tag_i);
  assign s_busy  = s_found && ((s_onehot & busy_i) != '0);
  assign s_read  = s_found && !s_busy;

  // ===========================================================================
  // Output
  // ===========================================================================
  always_comb begin
    maint_o                  = '0;
    maint_o.drain_pass       = drain_pass;
    maint_o.taken            = maint_taken;
    maint_o.left             = m_left | f_left;
    maint_o.line_take        = m_take;
    maint_o.line_dirty       = m_dirty;
    maint_o.line_read        = m_read;
    maint_o.line_way         = m_way;
    maint_o.line_entry       = m_entry;
    maint_o.drain_read       = d_read;
    maint_o.drain_idx        = d_idx;
    maint_o.flush_take       = f_take;
    maint_o.flush_to_llc     = f_to_llc;
    maint_o.flush_wbb        = f_wbb;
    maint_o.flush_entry      = f_entry;
    maint_o.flush_onehot     = f_onehot;
    maint_o.flush_llc_onehot = f_llc_onehot;
    maint_o.flush_llc_way    = f_llc_way;
    maint_o.scrub_found      = s_found;
    maint_o.scrub_busy       = s_busy;
    maint_o.scrub_read       = s_read;
    maint_o.scrub_way        = s_way;
    maint_o.scrub_entry      = s_entry;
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

  `BLR_COVER(c_maint_dirty, complete_i && m_take && m_dirty)
  `BLR_COVER(c_maint_busy_left, complete_i && is_maint && ((m_select & busy_i) != '0))
  `BLR_COVER(c_maint_wbb_short, complete_i && m_found && !m_take)
  `BLR_COVER(c_flush_bi_to_llc, complete_i && f_take && f_to_llc)
  `BLR_COVER(c_flush_bi_wbb, complete_i && f_take && f_wbb && m_take && m_dirty)
  `BLR_COVER(c_drain_many_reads, complete_i && ($countones(d_read) > 1))
  `BLR_COVER(c_drain_clean_and_dirty, complete_i && (d_clean != '0) && (d_read != '0))
  `BLR_COVER(c_drain_wbb_short, complete_i && d_bank_ok && (d_read != d_dirty))
  `BLR_COVER(c_drain_bank_short, complete_i && (d_dirty != '0) && !d_bank_ok)
  `BLR_COVER(c_scrub_read, complete_i && is_scrub && s_read)
  `BLR_COVER(c_scrub_busy_way, complete_i && is_scrub && s_busy)

  `BLR_ASSERT(a_maint_not_busy, !(complete_i && m_take) || ((m_onehot & busy_i) == '0))
  `BLR_ASSERT(a_drain_not_busy, !complete_i || ((d_taken & busy_i) == '0))
  `BLR_ASSERT(a_drain_not_gated, !complete_i || ((d_read & gated_ways_i) == '0))
  `BLR_ASSERT(a_drain_only_groups, drain_pass || (d_taken == '0))
  `BLR_ASSERT(a_drain_entries, !complete_i || drain_entries_ok(d_read, d_idx, wbb_free_i))
  `BLR_ASSERT(a_drain_count, !(complete_i && d_bank_ok) || (d_read_count == d_expect_count))
  `BLR_ASSERT(a_maint_sel_known, !(valid_i && is_maint) || (32'(maint_sel) < MAINT_SELS))
  `BLR_ASSERT(a_scrub_way_legal,
              !(complete_i && is_scrub && s_read) || ((s_onehot & (busy_i | gated_ways_i)) == '0))
  `BLR_ASSERT(a_scrub_from_first_way, !(complete_i && is_scrub && s_found) || (s_way >= scrub_first))

endmodule
