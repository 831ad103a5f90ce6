// =============================================================================
// blr_pkg.sv : slice parameters, opcodes, flits and entry types
// =============================================================================

`ifndef BLR_SETS
`define BLR_SETS 2048
`endif

// Smaller node, home ID, AXI slot, WBB entry and partition counts for unit proofs
// and for the reduced layouts of large units. The slice is built with the
// defaults. The partition count must stay a power of two of at most 32, because
// the partition ID keeps its five bits.
`ifndef BLR_NODE_W
`define BLR_NODE_W 6
`endif
`ifndef BLR_TRACKERS
`define BLR_TRACKERS 96
`endif
`ifndef BLR_BI_ENTRIES
`define BLR_BI_ENTRIES 16
`endif
`ifndef BLR_WBB_ENTRIES
`define BLR_WBB_ENTRIES 16
`endif
`ifndef BLR_AXI_RD_TRK
`define BLR_AXI_RD_TRK 64
`endif
`ifndef BLR_AXI_WR_TRK
`define BLR_AXI_WR_TRK 48
`endif
`ifndef BLR_PARTS
`define BLR_PARTS 32
`endif

package blr_pkg;

  // Shared constants: not every build or unit uses each of them.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned SETS       = `BLR_SETS;
  localparam int unsigned SET_W      = $clog2(SETS);
  localparam int unsigned WAYS       = 16;
  localparam int unsigned WAY_W      = 4;
  localparam int unsigned WAY_GROUPS = 4;
  localparam int unsigned BANKS      = 4;
  localparam int unsigned BANK_W     = 2;
  localparam int unsigned ROWS       = SETS / BANKS;
  localparam int unsigned ROW_W      = SET_W - BANK_W;

  localparam int unsigned PA_W       = 48;
  localparam int unsigned OFFSET_W   = 6;
  localparam int unsigned LA_W       = PA_W - OFFSET_W;
  localparam int unsigned TAG_W      = LA_W - SET_W;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W     = 512;
  localparam int unsigned GRANULES   = 8;
  localparam int unsigned GRAN_W     = 64;
  localparam int unsigned GRAN_CW    = 72;
  localparam int unsigned LINE_CW    = GRANULES * GRAN_CW;

  // ===========================================================================
  // Agents and transactions
  // ===========================================================================
  localparam int unsigned NODE_W        = `BLR_NODE_W;
  localparam int unsigned CLUSTERS      = 16;
  localparam int unsigned CLUSTER_W     = 4;
  localparam int unsigned TXN_W         = 8;
  localparam int unsigned PARTS         = `BLR_PARTS;
  localparam int unsigned PART_W        = 5;

  localparam int unsigned TRACKERS      = `BLR_TRACKERS;
  localparam int unsigned TRK_W         = 7;
  localparam int unsigned RSVD_TRACKERS = 4;
  localparam int unsigned RETRY_WAIT    = 32;
  localparam int unsigned BI_ENTRIES    = `BLR_BI_ENTRIES;
  localparam int unsigned BI_W          = 4;
  localparam int unsigned HOME_IDS      = TRACKERS + BI_ENTRIES;
  localparam int unsigned HOME_ID_W     = 7;

  // ===========================================================================
  // Link buffers (credits returned after reset, one per slot)
  // ===========================================================================
  localparam int unsigned REQ_LANES          = 2;
  localparam int unsigned REQ_NEW_SLOTS      = 16;
  localparam int unsigned REQ_PRIORITY_SLOTS = 8;
  localparam int unsigned RSP_IN_LANES       = 2;
  localparam int unsigned RSP_IN_SLOTS       = 8;
  localparam int unsigned DAT_IN_SLOTS       = 8;
  localparam int unsigned CREDIT_W           = 5;

  // ===========================================================================
  // Memory port
  // ===========================================================================
  localparam int unsigned AXI_ADDR_W    = PA_W;
  localparam int unsigned AXI_DATA_W    = LINE_W;
  localparam int unsigned AXI_STRB_W    = LINE_BYTES;
  localparam int unsigned AXI_USER_W    = GRANULES;
  localparam int unsigned AXI_RD_TRK    = `BLR_AXI_RD_TRK;
  localparam int unsigned AXI_WR_TRK    = `BLR_AXI_WR_TRK;
  // One ID per outstanding transfer, so the ID covers the larger slot count
  localparam int unsigned AXI_ID_W      = $clog2(AXI_RD_TRK > AXI_WR_TRK ? AXI_RD_TRK : AXI_WR_TRK);
  localparam int unsigned WBB_ENTRIES   = `BLR_WBB_ENTRIES;
  localparam int unsigned WBB_W         = $clog2(WBB_ENTRIES);

  // ===========================================================================
  // Register port
  // ===========================================================================
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ===========================================================================
  // SECDED check widths
  // ===========================================================================
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // ===========================================================================
  // Address helpers
  // ===========================================================================
  typedef logic [LA_W-1:0]   line_addr_t;
  typedef logic [SET_W-1:0]  set_t;
  typedef logic [TAG_W-1:0]  tag_t;
  typedef logic [ROW_W-1:0]  row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [WAY_W-1:0]  way_t;

  // Field selectors read only part of their argument.
  /* verilator lint_off UNUSEDSIGNAL */

  // The upper index bits are folded in twice, the second time shifted by one,
  // because a plain fold cancels against XOR-chunk slice hashes and leaves a
  // slice a quarter or half of its sets.
  function automatic set_t set_fold(input set_t upper);
    return upper ^ (upper >> 1);
  endfunction

  function automatic set_t set_of(input line_addr_t addr);
    return addr[SET_W-1:0] ^ set_fold(addr[2*SET_W-1:SET_W]);
  endfunction

  function automatic tag_t tag_of(input line_addr_t addr);
    return addr[LA_W-1:SET_W];
  endfunction

  function automatic line_addr_t addr_of(input tag_t tag, input set_t set);
    return {tag, set ^ set_fold(tag[SET_W-1:0])};
  endfunction

  function automatic bank_t bank_of(input set_t set);
    return set[BANK_W-1:0];
  endfunction

  function automatic row_t row_of(input set_t set);
    return set[SET_W-1:BANK_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Fabric opcodes
  // ===========================================================================
  typedef enum logic [3:0] {
    REQ_READ_SHARED  = 4'd0,
    REQ_READ_UNIQUE  = 4'd1,
    REQ_CLEAN_UNIQUE = 4'd2,
    REQ_WRITE_BACK   = 4'd3,
    REQ_EVICT        = 4'd4,
    REQ_WRITE_UNIQUE = 4'd5,
    REQ_STASH_WRITE  = 4'd6,
    // Scrub repair, made inside the slice and never taken from the fabric
    REQ_SCRUB_FIX    = 4'd7
  } req_op_e;

  typedef enum logic [1:0] {
    SNP_SHARED = 2'd0,
    SNP_UNIQUE = 2'd1,
    SNP_STASH  = 2'd2
  } snp_op_e;

  typedef enum logic [2:0] {
    RSP_COMP       = 3'd0,
    RSP_COMP_DBID  = 3'd1,
    RSP_DBID       = 3'd2,
    RSP_RETRY_ACK  = 3'd3,
    RSP_PCRD_GRANT = 3'd4
  } rsp_op_e;

  typedef enum logic [1:0] {
    RSPI_SNP_RESP = 2'd0,
    RSPI_COMP_ACK = 2'd1
  } rspi_op_e;

  typedef enum logic [1:0] {
    DATO_COMP_DATA = 2'd0
  } dato_op_e;

  typedef enum logic [1:0] {
    DATI_CB_WRITE_DATA  = 2'd0,
    DATI_WRITE_DATA     = 2'd1,
    DATI_SNP_RESP_DATA  = 2'd2
  } dati_op_e;

  typedef enum logic [1:0] {
    RESP_OK    = 2'd0,
    RESP_DERR  = 2'd2,
    RESP_NDERR = 2'd3
  } resp_err_e;

  // Cache state carried in CompData grants and snoop responses
  typedef enum logic [1:0] {
    ST_I = 2'd0,
    ST_S = 2'd1,
    ST_E = 2'd2,
    ST_M = 2'd3
  } line_state_e;

  typedef enum logic {
    CLASS_NORMAL   = 1'b0,
    CLASS_EVICTION = 1'b1
  } req_class_e;

  // REQ lane, also the bit of req_crd_o that returns its credits
  typedef enum logic {
    REQ_LANE_NEW      = 1'b0,
    REQ_LANE_PRIORITY = 1'b1
  } req_lane_e;

  // ===========================================================================
  // Flits
  // ===========================================================================
  typedef struct packed {
    req_op_e              opcode;
    logic [NODE_W-1:0]    src_id;
    logic [TXN_W-1:0]     txn_id;
    line_addr_t           addr;
    logic [PART_W-1:0]    part_id;
    logic                 allow_retry;
    logic [NODE_W-1:0]    stash_tgt;
    logic                 partial;
  } req_flit_t;

  typedef struct packed {
    snp_op_e              opcode;
    logic [NODE_W-1:0]    tgt_id;
    logic [NODE_W-1:0]    src_id;
    logic [HOME_ID_W-1:0] txn_id;
    line_addr_t           addr;
  } snp_flit_t;

  typedef struct packed {
    rsp_op_e              opcode;
    logic [NODE_W-1:0]    tgt_id;
    logic [NODE_W-1:0]    src_id;
    logic [TXN_W-1:0]     txn_id;
    logic [HOME_ID_W-1:0] dbid;
    resp_err_e            resp_err;
    req_class_e           pcrd_class;
  } rsp_flit_t;

  typedef struct packed {
    rspi_op_e             opcode;
    logic [NODE_W-1:0]    src_id;
    logic [HOME_ID_W-1:0] txn_id;
    line_state_e          resp;
    logic                 pull;
  } rspi_flit_t;

  typedef struct packed {
    dato_op_e             opcode;
    logic [NODE_W-1:0]    tgt_id;
    logic [NODE_W-1:0]    src_id;
    logic [TXN_W-1:0]     txn_id;
    logic [HOME_ID_W-1:0] dbid;
    line_state_e          grant;
    resp_err_e            resp_err;
    logic [GRANULES-1:0]  poison;
    logic [LINE_W-1:0]    data;
  } dato_flit_t;

  typedef struct packed {
    dati_op_e             opcode;
    logic [NODE_W-1:0]    src_id;
    logic [HOME_ID_W-1:0] txn_id;
    line_state_e          resp;
    logic                 cancel;
    logic [LINE_BYTES-1:0] be;
    logic [GRANULES-1:0]  poison;
    logic [LINE_W-1:0]    data;
  } dati_flit_t;

  // ===========================================================================
  // Tag and snoop-filter entries
  // ===========================================================================
  typedef struct packed {
    logic              valid;
    logic              dirty;
    logic [PART_W-1:0] part;
    logic [1:0]        rrpv;
    tag_t              tag;
  } tag_entry_t;

  typedef struct packed {
    logic                valid;
    logic                excl;
    logic [CLUSTERS-1:0] presence;
    logic [1:0]          rrpv;
    tag_t                tag;
  } sf_entry_t;

  localparam int unsigned TAG_ENTRY_W = $bits(tag_entry_t);
  localparam int unsigned SF_ENTRY_W  = $bits(sf_entry_t);
  localparam int unsigned TAG_ECC_W   = secded_check_w(TAG_ENTRY_W);
  localparam int unsigned SF_ECC_W    = secded_check_w(SF_ENTRY_W);
  localparam int unsigned TAG_CW      = TAG_ENTRY_W + TAG_ECC_W;
  localparam int unsigned SF_CW       = SF_ENTRY_W + SF_ECC_W;
  localparam int unsigned TAG_ROW_W   = WAYS * TAG_CW;
  localparam int unsigned SF_ROW_W    = WAYS * SF_CW;

  typedef logic [TAG_CW-1:0]    tag_cw_t;
  typedef logic [SF_CW-1:0]     sf_cw_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [SF_ROW_W-1:0]  sf_row_t;

  localparam logic [1:0] RRPV_INSERT = 2'd2;
  localparam logic [1:0] RRPV_HIT    = 2'd0;
  localparam logic [1:0] RRPV_MAX    = 2'd3;

  // ===========================================================================
  // Tag pipeline interface
  // ===========================================================================
  typedef enum logic [2:0] {
    PASS_REQ         = 3'd0,
    PASS_STASH_CLEAR = 3'd1,
    PASS_INIT        = 3'd2,
    PASS_MAINT       = 3'd3,
    PASS_SCRUB       = 3'd4
  } pass_kind_e;

  // Pick from the tracker table, valid in P1
  typedef struct packed {
    logic                 valid;
    pass_kind_e           kind;
    logic [HOME_ID_W-1:0] id;
    line_addr_t           addr;
    req_op_e              opcode;
  } pick_t;

  // Tracker payload, read at the pick and valid in P2
  typedef struct packed {
    logic [NODE_W-1:0]    src_id;
    logic                 src_is_cluster;
    logic [CLUSTER_W-1:0] src_cluster;
    logic [TXN_W-1:0]     txn_id;
    logic [PART_W-1:0]    part_id;
    logic [NODE_W-1:0]    stash_tgt;
    logic                 tgt_is_cluster;
    logic [CLUSTER_W-1:0] tgt_cluster;
    logic                 partial;
    logic                 data_cancel;
  } payload_t;

  // Request offered by the ingress for allocation
  typedef struct packed {
    req_flit_t            flit;
    logic                 src_is_cluster;
    logic [CLUSTER_W-1:0] src_cluster;
    logic                 tgt_is_cluster;
    logic [CLUSTER_W-1:0] tgt_cluster;
    req_class_e           cls;
    logic                 held;
  } alloc_req_t;

  // Resources that a pass reserves at P4
  typedef enum logic [2:0] {
    RES_NONE     = 3'd0,
    RES_BANK_Q   = 3'd1,
    RES_SNP_Q    = 3'd2,
    RES_MEM_RD   = 3'd3,
    RES_WBB      = 3'd4,
    RES_BI       = 3'd5,
    RES_TRACKER  = 3'd6,
    RES_SET_BUSY = 3'd7
  } res_e;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_LLC  = 2'd1,
    SRC_MEM  = 2'd2,
    SRC_WBB  = 2'd3
  } data_src_e;

  // Pass outcome to the tracker table, valid in P5
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    logic                 replay;
    res_e                 wake_res;
    logic                 llc_hit;
    logic                 way_rsv;
    way_t                 way;
    line_state_e          grant;
    logic                 comp_only;
    logic                 snp_sent;
    logic                 snp_unique_holder;
    data_src_e            data_src;
    logic                 wr_llc;
    logic                 wr_wbb;
    logic [WBB_W-1:0]     wbb_idx;
    logic                 bi_alloc;
    logic [BI_W-1:0]      bi_idx;
    logic                 stash_snp;
    logic                 err_fatal;
    logic                 revisit;
  } pass_result_t;

  // Back-invalidation created in P5 for an SF victim
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    line_addr_t           addr;
    logic [CLUSTERS-1:0]  presence;
    logic                 excl;
    logic                 to_llc;
    way_t                 way;
    logic [WBB_W-1:0]     wbb_idx;
  } bi_create_t;

  // Snoop request from P5 to the snoop engine
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    snp_op_e              opcode;
    line_addr_t           addr;
    logic [CLUSTERS-1:0]  targets;
  } snp_req_t;

  // Snoop completion to the owner of the home ID
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    logic                 dirty;
    logic                 kept_shared;
    logic                 pull;
  } snp_done_t;

  // ===========================================================================
  // Data array and data buffer
  // ===========================================================================
  typedef enum logic [2:0] {
    BANK_READ_DBUF  = 3'd0,
    BANK_READ_WBB   = 3'd1,
    BANK_WRITE      = 3'd2,
    BANK_READ_DRAIN = 3'd3,
    BANK_CHECK      = 3'd4
  } bank_op_e;

  typedef struct packed {
    bank_op_e             op;
    row_t                 row;
    way_t                 way;
    logic [HOME_ID_W-1:0] id;
    logic [WBB_W-1:0]     wbb_idx;
    logic                 quiet;
  } bank_cmd_t;

  // Ways of a BANK_READ_DRAIN command and the WBB entry of each. The bank
  // holds one such command at a time and reads its ways lowest first.
  typedef struct packed {
    logic [WAYS-1:0]             ways;
    logic [WAYS-1:0][WBB_W-1:0] idx;
  } bank_drain_t;

  // Data buffer fill sources in priority order, highest first
  typedef enum logic [1:0] {
    FILL_WRITE = 2'd0,
    FILL_SNOOP = 2'd1,
    FILL_ARRAY = 2'd2,
    FILL_MEM   = 2'd3
  } fill_src_e;

  // ===========================================================================
  // Power
  // ===========================================================================
  typedef enum logic [1:0] {
    PWR_ON           = 2'd0,
    PWR_WAYS_REDUCED = 2'd1,
    PWR_RETENTION    = 2'd2,
    PWR_OFF          = 2'd3
  } pwr_state_e;

  // ===========================================================================
  // Errors
  // ===========================================================================
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_TAG_CE      = 4'd1,
    ERR_TAG_UE      = 4'd2,
    ERR_SF_CE       = 4'd3,
    ERR_SF_UE       = 4'd4,
    ERR_DATA_CE     = 4'd5,
    ERR_DATA_UE     = 4'd6,
    ERR_AXI_RRESP   = 4'd7,
    ERR_AXI_BRESP   = 4'd8,
    ERR_AXI_BAD_ID  = 4'd9,
    ERR_BAD_REQ     = 4'd10,
    ERR_BAD_RSP     = 4'd11,
    ERR_BAD_DAT     = 4'd12,
    ERR_POISON_IN   = 4'd13
  } err_type_e;

  typedef struct packed {
    logic                 valid;
    err_type_e            etype;
    line_addr_t           addr;
    set_t                 set;
    way_t                 way;
    logic [7:0]           syndrome;
  } err_report_t;

  // ===========================================================================
  // Snoop engine, data array and data buffer
  // ===========================================================================
  localparam int unsigned SNP_ERR_PORTS = RSP_IN_LANES + 1;

  // Snoop answer from the ingress: SnpResp per RSP lane, or SnpRespData once
  // its data has been written to the buffer
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    logic                 src_is_cluster;
    logic [CLUSTER_W-1:0] src_cluster;
    line_state_e          resp;
    logic                 pull;
  } snp_rsp_t;

  // Home ID pulse (dbuf_clear, rd_done, wr_done)
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
  } id_pulse_t;

  // Data buffer write
  typedef struct packed {
    logic [HOME_ID_W-1:0]  id;
    fill_src_e             src;
    logic [LINE_BYTES-1:0] be;
    logic [GRANULES-1:0]   poison;
    logic [LINE_W-1:0]     data;
  } dbuf_wr_t;

  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    fill_src_e            src;
  } dbuf_wr_done_t;

  // Data array line to a WBB entry
  typedef struct packed {
    logic [WBB_W-1:0]    idx;
    logic [GRANULES-1:0] poison;
    logic [LINE_W-1:0]   data;
  } wbb_fill_t;

  // Bank commands that one pass can queue in P5
  localparam int unsigned PASS_BANK_CMDS = 2;

  // ===========================================================================
  // Ingress
  // ===========================================================================
  // Error report ports: REQ, RSP lane 0, RSP lane 1, DAT
  localparam int unsigned ING_ERR_PORTS = 4;

  // ===========================================================================
  // Egress
  // ===========================================================================
  // CompData header from the tracker table; the data-buffer line read is dbid
  typedef struct packed {
    logic [NODE_W-1:0]    tgt_id;
    logic [NODE_W-1:0]    src_id;
    logic [TXN_W-1:0]     txn_id;
    logic [HOME_ID_W-1:0] dbid;
    line_state_e          grant;
    resp_err_e            resp_err;
  } comp_data_req_t;

  // ===========================================================================
  // Registers
  // ===========================================================================
  typedef struct packed {
    logic              valid;
    logic [NODE_W-1:0] node;
  } node_map_t;

  typedef enum logic [2:0] {
    MAINT_NONE     = 3'd0,
    MAINT_ADDR     = 3'd1,
    MAINT_SET_WAY  = 3'd2,
    MAINT_PART     = 3'd3,
    MAINT_FLUSH    = 3'd4
  } maint_op_e;

  // Line selection of a maintenance pass. Each selection has its own home ID
  // above the tracker and BI range (HOME_IDS + selection), and the tag field
  // of the pass address carries its argument: the way, the PartID or the way
  // groups.
  typedef enum logic [2:0] {
    MSEL_INIT   = 3'd0,
    MSEL_LINE   = 3'd1,
    MSEL_WAY    = 3'd2,
    MSEL_PART   = 3'd3,
    MSEL_ALL    = 3'd4,
    MSEL_GROUPS = 3'd5
  } maint_sel_e;

  localparam int unsigned MAINT_SELS = 6;

  function automatic logic [HOME_ID_W-1:0] maint_id(input maint_sel_e sel);
    return HOME_ID_W'(HOME_IDS) + HOME_ID_W'(sel);
  endfunction

  // Patrol scrub. Its passes take the home ID after the maintenance
  // selections, and the tag field of the pass address holds the first way
  // that the pass may read.
  localparam logic [HOME_ID_W-1:0] SCRUB_ID = HOME_ID_W'(HOME_IDS + MAINT_SELS);

  // Line whose check read a scrub pass queued, from P5
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    way_t       way;
  } scrub_line_t;

  // Outcome of a check read, from the data array's decoders
  typedef struct packed {
    logic       valid;
    set_t       set;
    way_t       way;
    logic       corrected;
    logic       uncorrectable;
    logic [7:0] syndrome;
  } scrub_check_t;

  localparam int unsigned QUOTA_W       = 17;
  // Occupancy minus quota, clamped to -2 .. WAYS, for the pipeline's quota test
  localparam int unsigned QUOTA_SLACK_W = 6;
  localparam int unsigned SCRUB_INTVL_W = 24;
  localparam int unsigned SLEEP_IDLE_W  = 8;
  localparam int unsigned BW_CNT_W      = 32;

  // Event counters; each source gives a count per cycle
  localparam int unsigned EVENTS    = 16;
  localparam int unsigned EVT_INC_W = 4;

  localparam int unsigned EVT_READ_HIT      = 0;
  localparam int unsigned EVT_READ_MISS     = 1;
  localparam int unsigned EVT_SNOOP         = 2;
  localparam int unsigned EVT_BACK_INVAL    = 3;
  localparam int unsigned EVT_RETRY_ACK     = 4;
  localparam int unsigned EVT_LLC_EVICT     = 5;
  localparam int unsigned EVT_MEM_READ      = 6;
  localparam int unsigned EVT_MEM_WRITE     = 7;
  localparam int unsigned EVT_ERROR         = 8;
  localparam int unsigned EVT_REQ_ACCEPT    = 9;
  localparam int unsigned EVT_WRITE_HIT     = 10;
  localparam int unsigned EVT_WRITE_MISS    = 11;
  localparam int unsigned EVT_STASH_PULL    = 12;
  localparam int unsigned EVT_STASH_DECLINE = 13;
  localparam int unsigned EVT_PCRD_GRANT    = 14;
  localparam int unsigned EVT_REPLAY        = 15;

  // ===========================================================================
  // Memory port
  // ===========================================================================
  // WBB reservation lanes in P5: lane 0 for the line or its LLC victim, lane 1
  // for the SF victim of a back-invalidation
  localparam int unsigned WBB_LANES     = 2;
  localparam int unsigned MEM_RD_FREE_W = $clog2(AXI_RD_TRK + 1);

  // Error report ports: read side, write side
  localparam int unsigned MEM_ERR_PORTS = 2;

  // Memory read issued in P5, served from the WBB when the line is there.
  // part is charged in PART_BW_RD when the AXI read is issued.
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    line_addr_t           addr;
    logic [PART_W-1:0]    part;
  } mem_rd_req_t;

  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    logic                 err;
  } mem_rd_done_t;

  // WBB reservation in P5. idx is the free entry proposed in P4, unless reuse
  // names the line's own entry from the P2 match. part is charged in
  // PART_BW_WR when the entry's write is issued.
  typedef struct packed {
    logic              valid;
    logic              reuse;
    logic              from_bank;
    logic [WBB_W-1:0]  idx;
    line_addr_t        addr;
    logic [PART_W-1:0] part;
  } wbb_lane_t;

  // WBB and write-tracker match of the P1 line, registered in P2
  typedef struct packed {
    logic             hit;
    logic [WBB_W-1:0] idx;
    logic             data;
    logic             inflight;
  } wbb_match_t;

  // Tracker line copied into a reserved WBB entry, or a release with no data
  typedef struct packed {
    logic [HOME_ID_W-1:0] id;
    logic [WBB_W-1:0]     idx;
    logic                 no_data;
  } wbb_copy_t;

  // ===========================================================================
  // Tracker table
  // ===========================================================================
  localparam int unsigned TRK_CNT_W     = 7;
  localparam int unsigned TRK_ERR_PORTS = RSP_IN_LANES;

  // WriteData or CBWriteData written to the data buffer
  typedef struct packed {
    logic                 valid;
    logic [HOME_ID_W-1:0] id;
    logic                 cancel;
  } data_arrival_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
