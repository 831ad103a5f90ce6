// =============================================================================
// blr_tag_pipe_pkg.sv : tag pipeline stage types
// =============================================================================

package blr_tag_pipe_pkg;

  import blr_pkg::*;

  typedef logic [WAYS-1:0] way_vec_t;

  // ===========================================================================
  // Stage contents
  // ===========================================================================
  // Pass fields carried from P1
  typedef struct packed {
    logic                 kill;
    pass_kind_e           kind;
    logic [HOME_ID_W-1:0] id;
    line_addr_t           addr;
    req_op_e              opcode;
    set_t                 set;
  } pass_t;

  // Per-pass context captured in P2
  typedef struct packed {
    payload_t          payload;
    logic [PART_W-1:0] part;
    way_vec_t          busy;
    wbb_match_t        mem;
  } pass_ctx_t;

  // Lookup results from P3
  typedef struct packed {
    tag_entry_t [WAYS-1:0] tag;
    sf_entry_t [WAYS-1:0]  sf;
    way_vec_t              llc_hit;
    way_vec_t              own;
    way_vec_t              sf_hit;
    way_vec_t              sf_slot;
    logic                  sf_full;
    logic [1:0]            sf_age;
    logic                  tag_err;
    logic                  sf_err;
    logic                  fatal;
    err_report_t           tag_report;
    err_report_t           sf_report;
    logic                  removed;
  } lookup_t;

  // Rows and reserved ways of a completed pass for the pass two or three
  // cycles behind it on the same set, and whether that pass's line was
  // removed by it
  typedef struct packed {
    logic                  tag_we;
    tag_entry_t [WAYS-1:0] tag_row;
    logic                  sf_we;
    sf_entry_t [WAYS-1:0]  sf_row;
    way_vec_t              rsv;
    logic                  removed;
  } fwd_t;

  // Occupancy delta of a completed pass. occ_dec_part holds the PartID of
  // every way, evicted or not.
  typedef struct packed {
    logic                        occ_inc;
    logic [PART_W-1:0]           occ_inc_part;
    way_vec_t                    occ_dec;
    logic [WAYS-1:0][PART_W-1:0] occ_dec_part;
  } held_t;

  // Part of the P5 pass's delta that falls in the partition of the pass in
  // P4, which the quota slack does not show yet
  typedef struct packed {
    logic     inc;
    way_vec_t dec;
  } quota_delta_t;

  // Request side of the P4 decision
  typedef struct packed {
    logic                is_req;
    logic                is_init;
    logic                is_maint;
    logic                is_scrub;
    logic                is_later;
    logic                is_fix;
    logic                read;
    logic                comp_only;
    logic                write_line;
    logic                wb_data;
    logic                stash;
    logic                uses_data;
    logic                need_fill;
    logic                line_dirty;
    logic                unique_holder;
    snp_op_e             snp_op;
    logic [CLUSTERS-1:0] snp_targets;
    line_state_e         grant;
    logic                sf_hit;
    logic                sf_line_write;
    sf_entry_t           sf_new;
    logic                need_bi;
    sf_entry_t           y_entry;
    way_vec_t            y_onehot;
    way_t                y_way;
    logic                y_to_llc;
    logic                y_wbb;
    logic                llc_hit;
    way_vec_t            hit_onehot;
    way_t                hit_way;
    logic                hit_use;
    logic                miss;
    logic                hit_busy;
    logic                fix_hit;
    data_src_e           data_src;
    way_vec_t            cand;
    way_vec_t            victim;
    way_t                victim_way;
    tag_entry_t          victim_entry;
    logic                aged;
    logic [1:0]          age;
    logic                alloc;
    logic                victim_valid;
    logic                victim_dirty;
    logic                wr_llc;
    logic                wr_wbb;
  } request_t;

  // Maintenance, drain, flush and scrub side of the P4 decision
  typedef struct packed {
    logic                       drain_pass;
    way_vec_t                   taken;
    way_vec_t                   left;
    logic                       line_take;
    logic                       line_dirty;
    logic                       line_read;
    way_t                       line_way;
    tag_entry_t                 line_entry;
    way_vec_t                   drain_read;
    logic [WAYS-1:0][WBB_W-1:0] drain_idx;
    logic                       flush_take;
    logic                       flush_to_llc;
    logic                       flush_wbb;
    sf_entry_t                  flush_entry;
    way_vec_t                   flush_onehot;
    way_vec_t                   flush_llc_onehot;
    way_t                       flush_llc_way;
    logic                       scrub_found;
    logic                       scrub_busy;
    logic                       scrub_read;
    way_t                       scrub_way;
    tag_entry_t                 scrub_entry;
  } maint_t;

  // Decision of P4, applied in P5. WBB indices in the bank command, BI and
  // result are replaced in P5 by the entries that the memory port gives.
  typedef struct packed {
    logic                      complete;
    pass_result_t              result;
    logic                      tag_we;
    tag_entry_t [WAYS-1:0]     tag_row;
    logic                      sf_we;
    sf_entry_t [WAYS-1:0]      sf_row;
    logic                      bank_valid;
    bank_t                     bank;
    bank_cmd_t                 bank_cmd;
    bank_drain_t               drain;
    tag_t [WAYS-1:0]           drain_tag;
    snp_req_t                  snp;
    mem_rd_req_t               mem_rd;
    wbb_lane_t [WBB_LANES-1:0] wbb_rsv;
    bi_create_t                bi;
    held_t                     held;
    logic                      bw_rd;
    logic [PART_W-1:0]         bw_rd_part;
    logic                      bw_wr;
    logic [PART_W-1:0]         bw_wr_part;
    logic                      rd_hit;
    logic                      rd_miss;
    logic                      wr_hit;
    logic                      wr_miss;
    logic                      evict;
    err_report_t               tag_report;
    err_report_t               sf_report;
    scrub_line_t               scrub;
  } effect_t;

  // ===========================================================================
  // Effect field classes
  // ===========================================================================
  // Flags of an effect: valid bits, write enables, pulses and the pass result
  function automatic effect_t effect_flags();
    effect_t mask;
    mask                  = '0;
    mask.complete         = 1'b1;
    mask.result           = '1;
    mask.tag_we           = 1'b1;
    mask.sf_we            = 1'b1;
    mask.bank_valid       = 1'b1;
    mask.drain.ways       = '1;
    mask.snp.valid        = 1'b1;
    mask.mem_rd.valid     = 1'b1;
    for (int unsigned lane = 0; lane < WBB_LANES; lane++) mask.wbb_rsv[lane].valid = 1'b1;
    mask.bi.valid         = 1'b1;
    mask.held.occ_inc     = 1'b1;
    mask.held.occ_dec     = '1;
    mask.bw_rd            = 1'b1;
    mask.bw_wr            = 1'b1;
    mask.rd_hit           = 1'b1;
    mask.rd_miss          = 1'b1;
    mask.wr_hit           = 1'b1;
    mask.wr_miss          = 1'b1;
    mask.evict            = 1'b1;
    mask.tag_report.valid = 1'b1;
    mask.sf_report.valid  = 1'b1;
    mask.scrub.valid      = 1'b1;
    return mask;
  endfunction

  // Payload that every reader qualifies with a flag, so it may keep the
  // value of an earlier pass while P5 is empty
  function automatic effect_t effect_qualified();
    effect_t mask;
    mask           = '0;
    mask.tag_row   = '1;
    mask.sf_row    = '1;
    mask.drain_tag = '1;
    mask.bank      = '1;
    mask.bank_cmd  = '1;
    mask.drain.idx = '1;
    for (int unsigned lane = 0; lane < WBB_LANES; lane++) begin
      mask.wbb_rsv[lane].reuse = 1'b1;
      mask.wbb_rsv[lane].idx   = '1;
    end
    mask.bi.id     = '1;
    return mask;
  endfunction

  // ===========================================================================
  // Row selects
  // ===========================================================================
  function automatic tag_entry_t tag_entry_at(input way_vec_t onehot,
                                              input tag_entry_t [WAYS-1:0] row);
    tag_entry_t entry;
    entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) entry = entry | row[w];
    end
    return entry;
  endfunction

  function automatic sf_entry_t sf_entry_at(input way_vec_t onehot,
                                            input sf_entry_t [WAYS-1:0] row);
    sf_entry_t entry;
    entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) entry = entry | row[w];
    end
    return entry;
  endfunction

  // ===========================================================================
  // Same-set forward
  // ===========================================================================
  // The line of a tracker pass behind the completed pass counts as removed
  // when the pass ahead evicted or invalidated it in the LLC row or freed its
  // SF entry with a BI. Both passes are on one set, so the tags decide.
  /* verilator lint_off UNUSEDSIGNAL */
  // The effect's commands, reports and the line's set are not forwarded
  function automatic fwd_t forward_of(input effect_t effect, input pass_kind_e kind,
                                      input line_addr_t addr);
  /* verilator lint_on UNUSEDSIGNAL */
    fwd_t fwd;
    logic removed;
    fwd.tag_we  = effect.tag_we;
    fwd.tag_row = effect.tag_row;
    fwd.sf_we   = effect.sf_we;
    fwd.sf_row  = effect.sf_row;

    fwd.rsv = '0;
    if (effect.result.way_rsv) fwd.rsv[effect.result.way] = 1'b1;
    if (effect.bi.valid && effect.bi.to_llc) fwd.rsv[effect.bi.way] = 1'b1;

    removed = effect.bi.valid && (tag_of(effect.bi.addr) == tag_of(addr));
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (effect.held.occ_dec[w] && (effect.drain_tag[w] == tag_of(addr))) removed = 1'b1;
    end
    fwd.removed = removed && ((kind == PASS_REQ) || (kind == PASS_STASH_CLEAR));
    return fwd;
  endfunction

  localparam int unsigned WBB_LANE_LINE = 0;
  localparam int unsigned WBB_LANE_BI = 1;

endpackage
