// =============================================================================
// blr_tag_pipe_lookup.sv : P3 ECC check, tag compare, SF slot
// =============================================================================

`include "blr_assert.svh"

module blr_tag_pipe_lookup
  import blr_pkg::*;
  import blr_tag_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    valid_i,
    input pass_kind_e              kind_i,
    input line_addr_t              addr_i,
    input set_t                    set_i,
    input logic       [PART_W-1:0] part_i,
    input tag_row_t                tag_row_i,
    input sf_row_t                 sf_row_i,

    // Rows written by the completed pass ahead on the same set
    input logic                  fwd_tag_i,
    input tag_entry_t [WAYS-1:0] fwd_tag_row_i,
    input logic                  fwd_sf_i,
    input sf_entry_t  [WAYS-1:0] fwd_sf_row_i,

    output lookup_t lookup_o
);

  // ===========================================================================
  // SECDED check and correction
  // ===========================================================================
  tag_entry_t [WAYS-1:0] tag_data;
  sf_entry_t  [WAYS-1:0] sf_data;
  way_vec_t tag_ce, tag_ue, sf_ce, sf_ue;
  logic [WAYS-1:0][TAG_ECC_W-1:0] tag_syndrome;
  logic [WAYS-1:0][ SF_ECC_W-1:0] sf_syndrome;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    blr_tag_ecc_dec u_tag_dec (
        .codeword_i  (tag_row_i[w*TAG_CW+:TAG_CW]),
        .entry_o     (tag_data[w]),
        .single_err_o(tag_ce[w]),
        .double_err_o(tag_ue[w]),
        .syndrome_o  (tag_syndrome[w])
    );

    blr_sf_ecc_dec u_sf_dec (
        .codeword_i  (sf_row_i[w*SF_CW+:SF_CW]),
        .entry_o     (sf_data[w]),
        .single_err_o(sf_ce[w]),
        .double_err_o(sf_ue[w]),
        .syndrome_o  (sf_syndrome[w])
    );
  end

  // An uncorrectable way reads as invalid, and the pass writes it back clean.
  // A forwarded row replaces the decoded one after the decoders, and the
  // error flags of the row read are dropped with it, because the pass ahead
  // has already corrected and reported them.
  tag_entry_t [WAYS-1:0] tag;
  sf_entry_t  [WAYS-1:0] sf;
  way_vec_t tag_ce_seen, tag_ue_seen, sf_ce_seen, sf_ue_seen;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      tag[w] = fwd_tag_i ? fwd_tag_row_i[w] : (tag_ue[w] ? '0 : tag_data[w]);
      sf[w]  = fwd_sf_i ? fwd_sf_row_i[w] : (sf_ue[w] ? '0 : sf_data[w]);
    end
  end

  assign tag_ce_seen = fwd_tag_i ? '0 : tag_ce;
  assign tag_ue_seen = fwd_tag_i ? '0 : tag_ue;
  assign sf_ce_seen  = fwd_sf_i ? '0 : sf_ce;
  assign sf_ue_seen  = fwd_sf_i ? '0 : sf_ue;

  // ===========================================================================
  // Compare
  // ===========================================================================
  tag_t line_tag;
  way_vec_t llc_hit, own, sf_hit, sf_invalid;

  assign line_tag = tag_of(addr_i);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      llc_hit[w]    = tag[w].valid && (tag[w].tag == line_tag);
      own[w]        = tag[w].valid && (tag[w].part == part_i);
      sf_hit[w]     = sf[w].valid && (sf[w].tag == line_tag);
      sf_invalid[w] = !sf[w].valid;
    end
  end

  // ===========================================================================
  // SF slot
  // ===========================================================================
  // First invalid way, or the SRRIP victim when the set is full
  logic [WAYS-1:0][1:0] sf_rrpv;
  way_vec_t sf_slot;
  logic sf_found, sf_aged;
  logic [1:0] sf_age;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) sf_rrpv[w] = sf[w].rrpv;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The decision uses the one-hot slot only
  way_t sf_slot_way;
  /* verilator lint_on UNUSEDSIGNAL */

  blr_tag_rrip_pick u_sf_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cand_i   ('1),
      .invalid_i(sf_invalid),
      .rrpv_i   (sf_rrpv),
      .found_o  (sf_found),
      .way_o    (sf_slot),
      .index_o  (sf_slot_way),
      .aged_o   (sf_aged),
      .age_o    (sf_age)
  );

  // ===========================================================================
  // Error reports
  // ===========================================================================
  // One report per array and pass: the first uncorrectable way, else the
  // first corrected way.
  err_report_t tag_report, sf_report;
  way_vec_t tag_bad, sf_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reports use the way index only
  way_vec_t tag_pick, sf_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  way_t tag_way, sf_way;
  logic tag_any, sf_any;

  assign tag_bad = (tag_ue_seen != '0) ? tag_ue_seen : tag_ce_seen;
  assign sf_bad  = (sf_ue_seen != '0) ? sf_ue_seen : sf_ce_seen;

  blr_prio_enc #(
      .N(WAYS)
  ) u_tag_bad (
      .in_i    (tag_bad),
      .onehot_o(tag_pick),
      .index_o (tag_way),
      .valid_o (tag_any)
  );

  blr_prio_enc #(
      .N(WAYS)
  ) u_sf_bad (
      .in_i    (sf_bad),
      .onehot_o(sf_pick),
      .index_o (sf_way),
      .valid_o (sf_any)
  );

  always_comb begin
    tag_report          = '0;
    tag_report.valid    = tag_any;
    tag_report.etype    = (tag_ue_seen != '0) ? ERR_TAG_UE : ERR_TAG_CE;
    tag_report.addr     = addr_of(tag_data[tag_way].tag, set_i);
    tag_report.set      = set_i;
    tag_report.way      = tag_way;
    tag_report.syndrome = 8'(tag_syndrome[tag_way]);

    sf_report           = '0;
    sf_report.valid     = sf_any;
    sf_report.etype     = (sf_ue_seen != '0) ? ERR_SF_UE : ERR_SF_CE;
    sf_report.addr      = addr_of(sf_data[sf_way].tag, set_i);
    sf_report.set       = set_i;
    sf_report.way       = sf_way;
    sf_report.syndrome  = 8'(sf_syndrome[sf_way]);
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  always_comb begin
    lookup_o            = '0;
    lookup_o.tag        = tag;
    lookup_o.sf         = sf;
    lookup_o.llc_hit    = llc_hit;
    lookup_o.own        = own;
    lookup_o.sf_hit     = sf_hit;
    lookup_o.sf_slot    = sf_slot;
    lookup_o.sf_full    = sf_invalid == '0;
    lookup_o.sf_age     = sf_age;
    lookup_o.tag_err    = (tag_ue_seen | tag_ce_seen) != '0;
    lookup_o.sf_err     = (sf_ue_seen | sf_ce_seen) != '0;
    lookup_o.fatal      = (tag_ue_seen | sf_ue_seen) != '0;
    lookup_o.tag_report = tag_report;
    lookup_o.sf_report  = sf_report;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Rows read by an initialization pass hold power-up contents.
  logic checked;

  assign checked = valid_i && (kind_i != PASS_INIT);

  `BLR_ASSERT(a_hit_onehot, !checked || $onehot0(llc_hit))
  `BLR_ASSERT(a_sf_hit_onehot, !checked || $onehot0(sf_hit))
  `BLR_ASSERT(a_sf_slot_found, !valid_i || (sf_found && $onehot(sf_slot)))
  `BLR_ASSERT(a_sf_age_only_full, !valid_i || !sf_aged || (sf_invalid == '0))
  `BLR_ASSERT(a_ce_ue_exclusive, !valid_i || (((tag_ce & tag_ue) | (sf_ce & sf_ue)) == '0))
  `BLR_COVER(c_forward_over_tag_error, valid_i && fwd_tag_i && ((tag_ce | tag_ue) != '0))
  `BLR_COVER(c_forward_over_sf_error, valid_i && fwd_sf_i && ((sf_ce | sf_ue) != '0))

endmodule
