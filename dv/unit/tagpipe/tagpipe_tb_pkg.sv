// =============================================================================
// tagpipe_tb_pkg.sv : tag pipeline reference model and checker types
// =============================================================================

package tagpipe_tb_pkg;

  import blr_pkg::*;

  typedef logic [WAYS-1:0] ways_t;

  // ===========================================================================
  // SECDED code
  // ===========================================================================
  // Hsiao code written from its definition: data bit i has the i-th column
  // of odd weight three or more, in order of weight then value, and check
  // bit k has the column with only bit k set. Codeword = {check, data}.
  class secded_code;
    int unsigned data_w;
    int unsigned check_w;
    int unsigned column  [];

    function new(int unsigned data_w, int unsigned check_w);
      int unsigned count;
      this.data_w  = data_w;
      this.check_w = check_w;
      column       = new[data_w];
      count        = 0;
      for (int unsigned weight = 3; weight <= check_w && count < data_w; weight += 2) begin
        for (int unsigned value = 0; value < (1 << check_w) && count < data_w; value++) begin
          if ($countones(value) == weight) begin
            column[count] = value;
            count++;
          end
        end
      end
    endfunction

    // Syndrome of a codeword or of an error pattern
    function int unsigned syndrome(logic [127:0] word);
      int unsigned result;
      result = 0;
      for (int unsigned i = 0; i < data_w; i++) if (word[i]) result ^= column[i];
      for (int unsigned k = 0; k < check_w; k++) if (word[data_w+k]) result ^= (1 << k);
      return result;
    endfunction
  endclass

  // ===========================================================================
  // Pass record
  // ===========================================================================
  // Everything the pipeline saw for one pass, by stage
  typedef struct {
    int                     p1_cycle;
    pick_t                  pick;
    bit                     killed;
    payload_t               payload;
    logic [PART_W-1:0]      part;
    ways_t                  busy;
    wbb_match_t             mem;
    bit                     alloc_en;
    bit                     stash_en;
    ways_t                  gated;
    ways_t                  drain;
    ways_t                  mask;
    int unsigned            quota;
    bit                     bankq_free[BANKS];
    bit                     bank_drain_free[BANKS];
    bit                     snp_q_free;
    int unsigned            mem_rd_free;
    logic [WBB_ENTRIES-1:0] wbb_free;
    bit                     bi_free;
    logic [HOME_ID_W-1:0]   bi_free_idx;
    logic [WBB_W-1:0]       given_idx[2];
    logic [WBB_W-1:0]       drain_given[WAYS];
  } pass_rec_t;

  // ===========================================================================
  // Expected P5 outputs
  // ===========================================================================
  typedef struct {
    pass_result_t      result;
    bit                tag_we;
    tag_entry_t        tag_row[WAYS];
    bit                sf_we;
    sf_entry_t         sf_row[WAYS];
    logic [BANKS-1:0]  bank_valid;
    bank_cmd_t         bank_cmd;
    snp_req_t          snp;
    bit                mem_rd;
    wbb_lane_t         wbb[2];
    bi_create_t        bi;
    bit                occ_inc;
    logic [PART_W-1:0] occ_inc_part;
    bit                occ_dec;
    logic [PART_W-1:0] occ_dec_part;
    ways_t             occ_dec_ways;
    logic [PART_W-1:0] occ_dec_parts[WAYS];
    ways_t             drain_ways;
    logic [WBB_W-1:0]  drain_idx[WAYS];
    wbb_lane_t         wbb_drain[WAYS];
    bit                bw_rd;
    logic [PART_W-1:0] bw_rd_part;
    bit                bw_wr;
    logic [PART_W-1:0] bw_wr_part;
    bit                rd_hit,          rd_miss, wr_hit, wr_miss, evict, replay;
    err_report_t       tag_err;
    err_report_t       sf_err;
    scrub_line_t       scrub;
    bit                y_way_excluded;
    bit                lost_valid_line;
    int                fwd_distance;
    ways_t             fwd_busy;
    bit                fwd_removed;
    ways_t             removed_ways;
    tag_t              removed_tag[WAYS];
    bit                removed_sf;
    tag_t              removed_sf_tag;
  } expect_t;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The last completed pass of a set is kept for the passes two or three
  // cycles behind it, which take its reserved ways and replay on its lines.
  typedef struct {
    bit                init;
    tag_entry_t        tag[WAYS];
    sf_entry_t         sf[WAYS];
    logic [TAG_CW-1:0] tag_flip[WAYS];
    logic [SF_CW-1:0]  sf_flip[WAYS];
    bit                last_valid;
    int                last_p1;
    ways_t             last_rsv;
    ways_t             last_removed;
    tag_t              last_removed_tag[WAYS];
    bit                last_removed_sf;
    tag_t              last_removed_sf_tag;
  } set_state_t;

  class tagpipe_model;
    set_state_t sets[int];
    int unsigned occ[PARTS];
    secded_code tag_code;
    secded_code sf_code;

    function new();
      tag_code = new(TAG_ENTRY_W, TAG_ECC_W);
      sf_code  = new(SF_ENTRY_W, SF_ECC_W);
      foreach (occ[p]) occ[p] = 0;
    endfunction

    function void add_set(int s);
      set_state_t st;
      st.init                = 0;
      st.last_valid          = 0;
      st.last_p1             = 0;
      st.last_rsv            = '0;
      st.last_removed        = '0;
      st.last_removed_sf     = 0;
      st.last_removed_sf_tag = '0;
      foreach (st.tag[w]) begin
        st.last_removed_tag[w] = '0;
        st.tag[w]      = '0;
        st.sf[w]       = '0;
        st.tag_flip[w] = '0;
        st.sf_flip[w]  = '0;
      end
      sets[s] = st;
    endfunction

    // A reset clears the counters and the pass held after P5. The rows stay
    // until the initialization passes rewrite them.
    function void reset();
      foreach (occ[p]) occ[p] = 0;
      foreach (sets[s]) sets[s].last_valid = 0;
    endfunction

    // Valid LLC lines of a partition over the modelled sets
    function int unsigned valid_lines(int p);
      int unsigned count;
      count = 0;
      foreach (sets[s])
      if (sets[s].init)
        foreach (sets[s].tag[w]) if (sets[s].tag[w].valid && sets[s].tag[w].part == p) count++;
      return count;
    endfunction

    // First set bit, or -1
    static function int lowest(logic [63:0] vec, int n);
      for (int i = 0; i < n; i++) if (vec[i]) return i;
      return -1;
    endfunction

    // SRRIP choice: first invalid candidate, else first candidate at the
    // highest level after aging every candidate to RRPV_MAX.
    static function int rrip_choose(ways_t cand, ways_t valid, logic [1:0] rrpv[WAYS],
                                    output int age);
      int top;
      age = 0;
      for (int w = 0; w < WAYS; w++) if (cand[w] && !valid[w]) return w;
      top = -1;
      for (int w = 0; w < WAYS; w++) if (cand[w] && int'(rrpv[w]) > top) top = int'(rrpv[w]);
      if (top < 0) return -1;
      age = 3 - top;
      for (int w = 0; w < WAYS; w++) if (cand[w] && int'(rrpv[w]) == top) return w;
      return -1;
    endfunction

    // -------------------------------------------------------------------------
    // Predict the P5 outputs of one pass
    // -------------------------------------------------------------------------
    function expect_t predict(pass_rec_t p);
      expect_t e;
      set_state_t st;
      int s;
      tag_entry_t tag[WAYS];
      sf_entry_t sf[WAYS];
      bit tag_ce[WAYS], tag_ue[WAYS], sf_ce[WAYS], sf_ue[WAYS];
      bit any_tag_err, any_sf_err, any_ue;
      bit is_req, is_init, is_clear, later;
      bit rs, ru, cu, wb, ev, wu, sw, fx, fix_hit;
      logic [CLUSTERS-1:0] rvec, tvec, pres, others;
      int sf_way, hit_way, victim, y_slot, y_way, free_slot, age, sf_age;
      bit sf_hit, llc_hit, comp_only, read, read_unique, write_line, wb_data, stash;
      bit uses_data, need_fill, unique_holder, sf_adds, sf_write, need_bi;
      bit y_res, y_to_llc, y_wbb, alloc, wr_llc, wr_wbb, hit_write, line_dirty;
      bit vict_valid, vict_dirty;
      logic [CLUSTERS-1:0] snp_targets;
      snp_op_e snp_op;
      line_state_e grant;
      sf_entry_t new_sf;
      data_src_e src;
      ways_t cand, base, valid_vec, y_llc_vec;
      logic [1:0] rrpv[WAYS];
      bit at_quota;
      int need_wbb_line, need_wbb_bi, first, second;
      bit   bi_entry;
      res_e wake;
      bit   replay;
      int   bank;
      bit is_maint, m_dirty, m_take, f_take, f_to_llc, f_wbb;
      maint_sel_e msel;
      tag_t marg;
      ways_t m_vec, f_vec;
      int m_way, f_slot, f_way;
      bit is_drain, drain_bank_ok;
      ways_t d_clean, d_read;
      int d_entry[WAYS];
      logic [WBB_ENTRIES-1:0] d_avail;
      bit is_scrub, s_busy, s_read;
      int s_way;
      int distance;
      bit removed;
      ways_t busy;

      e = '{default: '0};
      foreach (e.tag_row[w]) begin
        e.tag_row[w]       = '0;
        e.sf_row[w]        = '0;
        e.occ_dec_parts[w] = '0;
        e.drain_idx[w]     = '0;
        e.wbb_drain[w]     = '0;
        e.removed_tag[w]   = '0;
      end
      s           = int'(set_of(p.pick.addr));
      st          = sets[s];

      // Decode what P3 reads
      any_tag_err = 0;
      any_sf_err  = 0;
      any_ue      = 0;
      for (int w = 0; w < WAYS; w++) begin
        int nt, ns;
        nt = $countones(st.tag_flip[w]);
        ns = $countones(st.sf_flip[w]);
        tag_ce[w] = (nt == 1);
        tag_ue[w] = (nt == 2);
        sf_ce[w] = (ns == 1);
        sf_ue[w] = (ns == 2);
        tag[w] = tag_ue[w] ? tag_entry_t'('0) : st.tag[w];
        sf[w] = sf_ue[w] ? sf_entry_t'('0) : st.sf[w];
        if (nt != 0) any_tag_err = 1;
        if (ns != 0) any_sf_err = 1;
        if (nt == 2 || ns == 2) any_ue = 1;
        if (nt == 2 && st.tag[w].valid) e.lost_valid_line = 1;
      end

      is_req   = p.pick.kind == PASS_REQ;
      is_init  = p.pick.kind == PASS_INIT;
      is_clear = p.pick.kind == PASS_STASH_CLEAR;
      is_maint = p.pick.kind == PASS_MAINT;
      is_scrub = p.pick.kind == PASS_SCRUB;
      later    = !(is_req || is_init || is_clear || is_maint || is_scrub);
      rs = is_req && p.pick.opcode == REQ_READ_SHARED;
      ru = is_req && p.pick.opcode == REQ_READ_UNIQUE;
      cu = is_req && p.pick.opcode == REQ_CLEAN_UNIQUE;
      wb = is_req && p.pick.opcode == REQ_WRITE_BACK;
      ev = is_req && p.pick.opcode == REQ_EVICT;
      wu = is_req && p.pick.opcode == REQ_WRITE_UNIQUE;
      sw = is_req && p.pick.opcode == REQ_STASH_WRITE;
      fx = is_req && p.pick.opcode == REQ_SCRUB_FIX;
      rvec = p.payload.src_is_cluster ? (CLUSTERS'(1) << p.payload.src_cluster) : '0;
      tvec = p.payload.tgt_is_cluster ? (CLUSTERS'(1) << p.payload.tgt_cluster) : '0;

      // Pass ahead on the set, two or three cycles: its rows are already in
      // the model, and its reserved ways are added to the mask captured in P2.
      // A request or stash-clear pass for a line that it removed from either
      // array replays.
      distance = p.p1_cycle - st.last_p1;
      busy     = p.busy;
      removed  = 0;
      if (st.last_valid && (distance == 2 || distance == 3)) begin
        e.fwd_distance = distance;
        e.fwd_busy     = st.last_rsv & ~p.busy;
        busy           = p.busy | st.last_rsv;
        if (is_req || is_clear) begin
          for (int w = 0; w < WAYS; w++)
          if (st.last_removed[w] && st.last_removed_tag[w] == tag_of(p.pick.addr)) removed = 1;
          if (st.last_removed_sf && st.last_removed_sf_tag == tag_of(p.pick.addr)) removed = 1;
        end
        e.fwd_removed = removed;
      end

      // SF lookup
      sf_way = -1;
      for (int w = 0; w < WAYS; w++)
      if (sf[w].valid && sf[w].tag == tag_of(p.pick.addr)) sf_way = w;
      sf_hit = sf_way >= 0;
      pres = sf_hit ? sf[sf_way].presence : '0;
      others = pres & ~rvec;

      // LLC lookup
      hit_way = -1;
      for (int w = 0; w < WAYS; w++)
      if (tag[w].valid && tag[w].tag == tag_of(p.pick.addr)) hit_way = w;
      llc_hit       = hit_way >= 0;

      // A scrub repair that hits reads its way and writes it back. It touches
      // neither row, no snoop, no counter and no memory.
      fix_hit       = fx && llc_hit;

      comp_only     = cu && ((pres & rvec) != 0);
      read_unique   = ru || (cu && !comp_only);
      read          = rs || read_unique;
      write_line    = wu || sw;
      wb_data       = wb && !p.payload.data_cancel;
      stash         = sw && p.stash_en && p.payload.tgt_is_cluster;
      uses_data     = read || wb_data || write_line;
      need_fill     = read || (write_line && p.payload.partial);

      // Flows: snoops, grant, SF entry
      snp_targets   = '0;
      snp_op        = SNP_UNIQUE;
      unique_holder = 0;
      grant         = ST_I;
      sf_adds       = 0;
      sf_write      = 0;
      new_sf        = sf_hit ? sf[sf_way] : sf_entry_t'('0);
      new_sf.tag    = tag_of(p.pick.addr);
      if (rs) begin
        bit held_by_other;
        held_by_other = others != 0;
        unique_holder = sf_hit && sf[sf_way].excl && held_by_other;
        if (unique_holder) snp_targets = others;
        snp_op = SNP_SHARED;
        grant = held_by_other ? ST_S : ST_E;
        sf_adds = 1;
        new_sf.presence = held_by_other ? (pres | rvec) : rvec;
        new_sf.excl = !held_by_other;
      end else if (read_unique || comp_only) begin
        unique_holder = sf_hit && sf[sf_way].excl && others != 0;
        snp_targets = others;
        grant = ST_E;
        sf_adds = 1;
        new_sf.presence = rvec;
        new_sf.excl = 1;
      end else if (write_line) begin
        unique_holder = sf_hit && sf[sf_way].excl && pres != 0;
        snp_targets   = pres;
        if (stash) begin
          sf_adds = 1;
          new_sf.presence = tvec;
          new_sf.excl = 1;
        end else begin
          sf_write = sf_hit;
          new_sf   = '0;
        end
      end else if (wb || ev || is_clear) begin
        logic [CLUSTERS-1:0] drop;
        drop = is_clear ? tvec : rvec;
        if ((pres & drop) != 0) begin
          sf_write = 1;
          new_sf.presence = pres & ~drop;
          new_sf.excl = 0;
          new_sf.valid = (pres & ~drop) != 0;
        end
      end
      if (sf_adds) begin
        sf_write = 1;
        new_sf.valid = 1;
        new_sf.rrpv = sf_hit ? RRPV_HIT : RRPV_INSERT;
      end

      // SF slot and victim Y
      free_slot = -1;
      for (int w = WAYS - 1; w >= 0; w--) if (!sf[w].valid) free_slot = w;
      need_bi = sf_adds && !sf_hit && free_slot < 0;
      y_slot  = -1;
      sf_age  = 0;
      if (need_bi) begin
        logic [1:0] sr[WAYS];
        foreach (sr[w]) sr[w] = sf[w].rrpv;
        y_slot = rrip_choose('1, '1, sr, sf_age);
      end
      y_llc_vec = '0;
      y_way = -1;
      if (need_bi) begin
        for (int w = 0; w < WAYS; w++)
        if (tag[w].valid && tag[w].tag == sf[y_slot].tag) begin
          y_llc_vec[w] = 1;
          if (y_way < 0) y_way = w;
        end
      end
      y_res    = y_way >= 0;
      y_to_llc = y_res && sf[y_slot].excl;
      y_wbb    = need_bi && sf[y_slot].excl && !y_res;

      // Hit handling
      line_dirty = wb_data || write_line || unique_holder;
      hit_write  = llc_hit && uses_data && line_dirty;

      // Data source
      src = SRC_NONE;
      if (need_fill && llc_hit) src = SRC_LLC;
      else if (need_fill && !llc_hit && uses_data)
        src = (p.mem.hit && p.mem.data) ? SRC_WBB : SRC_MEM;
      if (fix_hit) src = SRC_LLC;

      // Quota and candidates
      at_quota = occ[p.part] >= p.quota;
      for (int w = 0; w < WAYS; w++) begin
        valid_vec[w] = tag[w].valid;
        rrpv[w] = tag[w].rrpv;
        base[w] = at_quota ? (tag[w].valid && tag[w].part == p.part) : p.mask[w];
      end
      cand = base & ~p.gated & ~p.drain & ~busy & ~y_llc_vec;
      victim = -1;
      age = 0;
      alloc = 0;
      if (uses_data && !llc_hit && p.alloc_en) begin
        victim = rrip_choose(cand, valid_vec, rrpv, age);
        alloc  = victim >= 0;
      end
      vict_valid = alloc && tag[victim].valid;
      vict_dirty = vict_valid && tag[victim].dirty;
      wr_llc = hit_write || alloc || fix_hit;
      wr_wbb = uses_data && !llc_hit && !alloc && line_dirty;

      // Scrub: the first valid way that is not gated, from the way in the
      // address's tag field; a busy way is left for the revisit
      s_way = -1;
      if (is_scrub) begin
        for (int w = WAYS - 1; w >= int'(tag_of(p.pick.addr) % WAYS); w--)
        if (tag[w].valid && !p.gated[w]) s_way = w;
      end
      s_busy = s_way >= 0 && busy[s_way];
      s_read = s_way >= 0 && !s_busy;

      // Resources, as offered net of the pass in P5
      bank = int'(bank_of(set_t'(s)));
      need_wbb_line = ((wr_wbb && !p.mem.hit) || vict_dirty) ? 1 : 0;
      need_wbb_bi = y_wbb ? 1 : 0;
      first = lowest(64'(p.wbb_free), WBB_ENTRIES);
      second = (first >= 0) ? lowest(64'(p.wbb_free & ~(WBB_ENTRIES'(1) << first)), WBB_ENTRIES) :
          -1;
      bi_entry = p.bi_free_idx >= HOME_ID_W'(TRACKERS);

      replay = 1;
      wake = RES_NONE;
      if (p.killed || removed || ((hit_write || fix_hit) && busy[hit_way])) wake = RES_SET_BUSY;
      else if (later) wake = RES_NONE;
      else if (((src == SRC_LLC) || vict_dirty || s_read) && !p.bankq_free[bank]) wake = RES_BANK_Q;
      else if (snp_targets != 0 && !p.snp_q_free) wake = RES_SNP_Q;
      else if ((src == SRC_MEM || src == SRC_WBB) && p.mem_rd_free == 0) wake = RES_MEM_RD;
      else if ((need_wbb_line + need_wbb_bi == 2 && second < 0) ||
               (need_wbb_line + need_wbb_bi == 1 && first < 0))
        wake = RES_WBB;
      else if (need_bi && !p.bi_free) wake = RES_BI;
      else replay = 0;

      // Maintenance: the lowest selected way that no live transaction holds
      // is cleaned and invalidated; a dirty one needs a bank slot and a WBB
      // entry. A full flush also frees the lowest valid SF entry of another
      // line through a BI.
      msel = maint_sel_e'(3'(int'(p.pick.id) - HOME_IDS));
      marg = tag_of(p.pick.addr);
      m_vec = '0;
      f_vec = '0;
      m_way = -1;
      f_slot = -1;
      f_way = -1;
      for (int w = 0; w < WAYS; w++) begin
        bit chosen;
        case (msel)
          MSEL_LINE: chosen = tag[w].tag == marg;
          MSEL_WAY: chosen = w == int'(marg[WAY_W-1:0]);
          MSEL_PART: chosen = tag[w].part == marg[PART_W-1:0];
          MSEL_ALL: chosen = 1;
          MSEL_GROUPS: chosen = marg[w/4];
          default: chosen = 0;
        endcase
        m_vec[w] = is_maint && tag[w].valid && chosen;
      end
      for (int w = WAYS - 1; w >= 0; w--) if (m_vec[w] && !busy[w]) m_way = w;
      m_dirty = m_way >= 0 && tag[m_way].dirty;
      is_drain = is_maint && msel == MSEL_GROUPS;
      m_take = !is_drain && m_way >= 0 && (!m_dirty || (p.bankq_free[bank] && first >= 0));
      if (m_take) m_vec[m_way] = 0;

      // Drain: every clean selected way that is not busy, and dirty ones in
      // way order while free WBB entries last, each taking the lowest entry
      // still free. All reads share one bank command and the bank's drain
      // register.
      d_clean = '0;
      d_read = '0;
      d_avail = p.wbb_free;
      drain_bank_ok = p.bankq_free[bank] && p.bank_drain_free[bank];
      foreach (d_entry[w]) d_entry[w] = -1;
      if (is_drain) begin
        for (int w = 0; w < WAYS; w++) begin
          if (m_vec[w] && !busy[w]) begin
            if (!tag[w].dirty) d_clean[w] = 1;
            else if (drain_bank_ok) begin
              d_entry[w] = lowest(64'(d_avail), WBB_ENTRIES);
              if (d_entry[w] >= 0) begin
                d_read[w] = 1;
                d_avail[d_entry[w]] = 0;
              end
            end
          end
        end
        m_vec = m_vec & ~d_clean & ~d_read;
      end
      if (is_maint && msel == MSEL_ALL) begin
        for (int w = 0; w < WAYS; w++)
        f_vec[w] = sf[w].valid && !(m_way >= 0 && sf[w].tag == tag[m_way].tag);
      end
      for (int w = WAYS - 1; w >= 0; w--) if (f_vec[w]) f_slot = w;
      if (f_slot >= 0) begin
        for (int w = WAYS - 1; w >= 0; w--)
        if (tag[w].valid && tag[w].tag == sf[f_slot].tag) f_way = w;
      end
      f_to_llc = f_way >= 0 && sf[f_slot].excl;
      f_wbb = f_slot >= 0 && sf[f_slot].excl && f_way < 0;
      f_take = f_slot >= 0 && p.bi_free &&
          (!f_wbb || ((m_take && m_dirty) ? second >= 0 : first >= 0));
      // Every valid SF entry that this pass does not free is left for later,
      // including the entry of the line taken in the same pass.
      if (is_maint && msel == MSEL_ALL) for (int w = 0; w < WAYS; w++) f_vec[w] = sf[w].valid;
      if (f_take) f_vec[f_slot] = 0;

      // Result
      e.result.valid    = 1;
      e.result.id       = p.pick.id;
      e.result.replay   = replay;
      e.result.wake_res = replay ? wake : RES_NONE;
      e.replay          = replay;
      e.result.revisit  = is_maint && (replay || m_vec != 0 || f_vec != 0);
      if (replay) return e;

      if (is_req) begin
        e.result.llc_hit           = llc_hit;
        e.result.way_rsv           = wr_llc;
        e.result.way               = llc_hit ? way_t'(hit_way) : (alloc ? way_t'(victim) : '0);
        e.result.grant             = grant;
        e.result.comp_only         = comp_only;
        e.result.snp_sent          = snp_targets != 0;
        e.result.snp_unique_holder = unique_holder;
        e.result.data_src          = src;
        e.result.wr_llc            = wr_llc;
        e.result.wr_wbb            = wr_wbb;
        e.result.wbb_idx           = wr_wbb ? p.given_idx[0] : '0;
        e.result.bi_alloc          = need_bi;
        e.result.bi_idx            = (need_bi && bi_entry) ? BI_W'(p.bi_free_idx) : '0;
        e.result.stash_snp         = stash;
      end
      if (!is_init) e.result.err_fatal = any_ue;
      if (is_scrub) begin
        e.result.llc_hit = s_read;
        e.result.way     = (s_way >= 0) ? way_t'(s_way) : '0;
        e.result.revisit = s_busy;
      end

      // Tag row
      for (int w = 0; w < WAYS; w++) begin
        e.tag_row[w] = tag[w];
        if (alloc && tag[victim].valid && cand[w]) e.tag_row[w].rrpv = tag[w].rrpv + 2'(age);
      end
      if (llc_hit && uses_data) begin
        e.tag_row[hit_way].rrpv = RRPV_HIT;
        if (line_dirty) e.tag_row[hit_way].dirty = 1;
      end
      if (alloc) begin
        e.tag_row[victim].valid = 1;
        e.tag_row[victim].dirty = line_dirty;
        e.tag_row[victim].part  = p.part;
        e.tag_row[victim].rrpv  = RRPV_INSERT;
        e.tag_row[victim].tag   = tag_of(p.pick.addr);
      end
      if (y_to_llc) e.tag_row[y_way].dirty = 1;
      if (f_take && f_to_llc) e.tag_row[f_way].dirty = 1;
      if (m_take) e.tag_row[m_way] = '0;
      for (int w = 0; w < WAYS; w++) if (d_clean[w] || d_read[w]) e.tag_row[w] = '0;
      e.tag_we = is_init || (llc_hit && uses_data) || alloc || y_to_llc || any_tag_err || m_take ||
          (f_take && f_to_llc) || (d_clean != 0) || (d_read != 0);

      // SF row
      for (int w = 0; w < WAYS; w++) begin
        e.sf_row[w] = sf[w];
        if (need_bi) e.sf_row[w].rrpv = sf[w].rrpv + 2'(sf_age);
      end
      if (sf_write) begin
        if (sf_hit) e.sf_row[sf_way] = new_sf;
        else if (need_bi) e.sf_row[y_slot] = new_sf;
        else e.sf_row[free_slot] = new_sf;
      end
      if (f_take) e.sf_row[f_slot] = '0;
      e.sf_we = is_init || sf_write || any_sf_err || f_take;
      if (is_init) begin
        foreach (e.tag_row[w]) begin
          e.tag_row[w] = '0;
          e.sf_row[w]  = '0;
        end
      end

      // Bank command
      if (src == SRC_LLC || vict_dirty) begin
        e.bank_valid       = BANKS'(1) << bank;
        e.bank_cmd.op      = (src == SRC_LLC) ? BANK_READ_DBUF : BANK_READ_WBB;
        e.bank_cmd.row     = row_of(set_t'(s));
        e.bank_cmd.way     = (src == SRC_LLC) ? way_t'(hit_way) : way_t'(victim);
        e.bank_cmd.id      = p.pick.id;
        e.bank_cmd.wbb_idx = (src == SRC_LLC) ? '0 : p.given_idx[0];
        e.bank_cmd.quiet   = fx;
      end

      if (s_read) begin
        e.bank_valid       = BANKS'(1) << bank;
        e.bank_cmd.op      = BANK_CHECK;
        e.bank_cmd.row     = row_of(set_t'(s));
        e.bank_cmd.way     = way_t'(s_way);
        e.bank_cmd.id      = p.pick.id;
        e.bank_cmd.quiet   = 1'b0;
        e.bank_cmd.wbb_idx = '0;
        e.scrub.valid      = 1;
        e.scrub.addr       = addr_of(tag[s_way].tag, set_t'(s));
        e.scrub.way        = way_t'(s_way);
      end

      if (m_take && m_dirty) begin
        e.bank_valid       = BANKS'(1) << bank;
        e.bank_cmd.op      = BANK_READ_WBB;
        e.bank_cmd.row     = row_of(set_t'(s));
        e.bank_cmd.way     = way_t'(m_way);
        e.bank_cmd.id      = p.pick.id;
        e.bank_cmd.quiet   = 1'b0;
        e.bank_cmd.wbb_idx = p.given_idx[0];
        e.wbb[0].valid     = 1;
        e.wbb[0].from_bank = 1;
        e.wbb[0].idx       = WBB_W'(first);
        e.wbb[0].addr      = addr_of(tag[m_way].tag, set_t'(s));
        e.wbb[0].part      = tag[m_way].part;
      end

      if (d_read != 0) begin
        e.bank_valid       = BANKS'(1) << bank;
        e.bank_cmd.op      = BANK_READ_DRAIN;
        e.bank_cmd.row     = row_of(set_t'(s));
        e.bank_cmd.way     = '0;
        e.bank_cmd.id      = p.pick.id;
        e.bank_cmd.quiet   = 1'b0;
        e.bank_cmd.wbb_idx = '0;
        e.drain_ways       = d_read;
        for (int w = 0; w < WAYS; w++) begin
          if (d_read[w]) begin
            e.drain_idx[w]           = p.drain_given[w];
            e.wbb_drain[w].valid     = 1;
            e.wbb_drain[w].from_bank = 1;
            e.wbb_drain[w].idx       = WBB_W'(d_entry[w]);
            e.wbb_drain[w].addr      = addr_of(tag[w].tag, set_t'(s));
            e.wbb_drain[w].part      = tag[w].part;
          end
        end
      end

      // Snoop
      if (snp_targets != 0) begin
        e.snp.valid   = 1;
        e.snp.id      = p.pick.id;
        e.snp.opcode  = snp_op;
        e.snp.addr    = p.pick.addr;
        e.snp.targets = snp_targets;
      end

      e.mem_rd = src == SRC_MEM || src == SRC_WBB;

      // WBB reservations
      if (wr_wbb || vict_dirty) begin
        e.wbb[0].valid     = 1;
        e.wbb[0].reuse     = wr_wbb && p.mem.hit;
        e.wbb[0].from_bank = vict_dirty;
        e.wbb[0].idx       = (wr_wbb && p.mem.hit) ? p.mem.idx : WBB_W'(first);
        e.wbb[0].addr      = vict_dirty ? addr_of(tag[victim].tag, set_t'(s)) : p.pick.addr;
        e.wbb[0].part      = vict_dirty ? tag[victim].part : p.part;
      end
      if (y_wbb) begin
        e.wbb[1].valid = 1;
        e.wbb[1].idx   = WBB_W'(need_wbb_line ? second : first);
        e.wbb[1].addr  = addr_of(sf[y_slot].tag, set_t'(s));
        e.wbb[1].part  = p.part;
      end

      // Back-invalidation
      if (need_bi) begin
        e.bi.valid       = 1;
        e.bi.id          = p.bi_free_idx;
        e.bi.addr        = addr_of(sf[y_slot].tag, set_t'(s));
        e.bi.presence    = sf[y_slot].presence;
        e.bi.excl        = sf[y_slot].excl;
        e.bi.to_llc      = y_to_llc;
        e.bi.way         = y_res ? way_t'(y_way) : '0;
        e.bi.wbb_idx     = y_wbb ? p.given_idx[1] : '0;
        e.y_way_excluded = y_res;
      end

      if (f_take) begin
        e.bi.valid    = 1;
        e.bi.id       = p.bi_free_idx;
        e.bi.addr     = addr_of(sf[f_slot].tag, set_t'(s));
        e.bi.presence = sf[f_slot].presence;
        e.bi.excl     = sf[f_slot].excl;
        e.bi.to_llc   = f_to_llc;
        e.bi.way      = (f_way >= 0) ? way_t'(f_way) : '0;
        e.bi.wbb_idx  = f_wbb ? p.given_idx[1] : '0;
        if (f_wbb) begin
          e.wbb[1].valid = 1;
          e.wbb[1].idx   = WBB_W'((m_take && m_dirty) ? second : first);
          e.wbb[1].addr  = addr_of(sf[f_slot].tag, set_t'(s));
        end
      end

      // Occupancy, bandwidth, events
      e.occ_inc      = alloc;
      e.occ_inc_part = p.part;
      e.occ_dec      = vict_valid;
      e.occ_dec_part = vict_valid ? tag[victim].part : '0;
      e.bw_rd        = src == SRC_MEM;
      e.bw_rd_part   = p.part;
      e.bw_wr        = vict_dirty;
      e.bw_wr_part   = vict_dirty ? tag[victim].part : '0;
      e.rd_hit       = read && llc_hit;
      e.rd_miss      = read && !llc_hit;
      e.wr_hit       = (wb_data || write_line) && llc_hit;
      e.wr_miss      = (wb_data || write_line) && !llc_hit;
      e.evict        = vict_valid;
      if (m_take) begin
        e.occ_dec      = 1;
        e.occ_dec_part = tag[m_way].part;
        e.bw_wr        = m_dirty;
        e.bw_wr_part   = m_dirty ? tag[m_way].part : '0;
      end
      e.occ_dec_ways = d_clean | d_read;
      if (vict_valid) e.occ_dec_ways[victim] = 1;
      if (m_take) e.occ_dec_ways[m_way] = 1;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (e.occ_dec_ways[w]) begin
          e.occ_dec_parts[w] = tag[w].part;
          e.occ_dec          = 1;
          e.occ_dec_part     = tag[w].part;
        end
      end

      // Lines that leave the LLC row or the SF row
      e.removed_ways = e.occ_dec_ways;
      for (int w = 0; w < WAYS; w++) if (e.removed_ways[w]) e.removed_tag[w] = tag[w].tag;
      if (need_bi) begin
        e.removed_sf     = 1;
        e.removed_sf_tag = sf[y_slot].tag;
      end
      if (f_take) begin
        e.removed_sf     = 1;
        e.removed_sf_tag = sf[f_slot].tag;
      end

      // Error reports: first uncorrectable way, else first corrected way
      if (!is_init) begin
        e.tag_err = report(s, 1'b1, st, tag_ce, tag_ue);
        e.sf_err  = report(s, 1'b0, st, sf_ce, sf_ue);
      end
      return e;
    endfunction

    function err_report_t report(int s, bit is_tag, set_state_t st, bit ce[WAYS], bit ue[WAYS]);
      err_report_t r;
      int way;
      bit uncorrectable;
      r   = '0;
      way = -1;
      for (int w = WAYS - 1; w >= 0; w--) if (ue[w]) way = w;
      uncorrectable = way >= 0;
      if (!uncorrectable) for (int w = WAYS - 1; w >= 0; w--) if (ce[w]) way = w;
      if (way < 0) return r;
      r.valid = 1;
      r.set   = set_t'(s);
      r.way   = way_t'(way);
      if (is_tag) begin
        tag_entry_t raw;
        // A double error leaves the stored bits as read; a single error
        // is reported with the corrected tag.
        raw = uncorrectable ? (st.tag[way] ^ st.tag_flip[way][TAG_ENTRY_W-1:0]) : st.tag[way];
        r.etype = uncorrectable ? ERR_TAG_UE : ERR_TAG_CE;
        r.addr = addr_of(raw.tag, set_t'(s));
        r.syndrome = 8'(tag_code.syndrome(128'(st.tag_flip[way])));
      end else begin
        sf_entry_t raw;
        raw = uncorrectable ? (st.sf[way] ^ st.sf_flip[way][SF_ENTRY_W-1:0]) : st.sf[way];
        r.etype = uncorrectable ? ERR_SF_UE : ERR_SF_CE;
        r.addr = addr_of(raw.tag, set_t'(s));
        r.syndrome = 8'(sf_code.syndrome(128'(st.sf_flip[way])));
      end
      return r;
    endfunction

    // -------------------------------------------------------------------------
    // Apply a completed pass
    // -------------------------------------------------------------------------
    function void apply(pass_rec_t p, expect_t e);
      int s;
      s = int'(set_of(p.pick.addr));
      if (e.replay) return;
      if (e.tag_we) begin
        foreach (e.tag_row[w]) begin
          sets[s].tag[w]      = e.tag_row[w];
          sets[s].tag_flip[w] = '0;
        end
      end
      if (e.sf_we) begin
        foreach (e.sf_row[w]) begin
          sets[s].sf[w]      = e.sf_row[w];
          sets[s].sf_flip[w] = '0;
        end
      end
      if (p.pick.kind == PASS_INIT) sets[s].init = 1;
      sets[s].last_valid          = 1;
      sets[s].last_p1             = p.p1_cycle;
      sets[s].last_rsv            = '0;
      sets[s].last_removed        = e.removed_ways;
      foreach (e.removed_tag[w]) sets[s].last_removed_tag[w] = e.removed_tag[w];
      sets[s].last_removed_sf     = e.removed_sf;
      sets[s].last_removed_sf_tag = e.removed_sf_tag;
      if (e.result.way_rsv) sets[s].last_rsv[e.result.way] = 1;
      if (e.bi.valid && e.bi.to_llc) sets[s].last_rsv[e.bi.way] = 1;
      if (e.occ_inc) occ[e.occ_inc_part]++;
      for (int w = 0; w < WAYS; w++) if (e.occ_dec_ways[w]) occ[e.occ_dec_parts[w]]--;
    endfunction
  endclass

endpackage
