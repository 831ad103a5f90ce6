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
  } lookup_t;

  // Occupancy delta of the pass in P5, which the quota flags do not show yet
  typedef struct packed {
    logic              occ_inc;
    logic [PART_W-1:0] occ_inc_part;
    logic              occ_dec;
    logic [PART_W-1:0] occ_dec_part;
  } held_t;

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

  localparam int unsigned WBB_LANE_LINE = 0;
  localparam int unsigned WBB_LANE_BI = 1;

endpackage
