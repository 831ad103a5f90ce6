// =============================================================================
// blr_tracker_pkg.sv : tracker table internal types
// =============================================================================

package blr_tracker_pkg;

  import blr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NODES = HOME_IDS;
  localparam int unsigned OVF_SLOTS = RSVD_TRACKERS;
  localparam int unsigned OVF_W = $clog2(OVF_SLOTS);
  localparam int unsigned RES_KINDS = 8;

  // Payload RAM rows: the macro depth, so the wrapper maps the array to a
  // register-file macro rather than to flops
  localparam int unsigned PAYLOAD_ROWS = 128;

  // Free pulses seen this many cycles back still wake a replayed pass
  localparam int unsigned WAKE_WINDOW = 4;

  // ===========================================================================
  // Hazard CAM key
  // ===========================================================================
  // The set is kept apart from the tag so that the busy-way CAM and the bank
  // of a node come straight from flops.
  typedef struct packed {
    tag_t tag;
    set_t set;
  } line_t;

  function automatic line_t line_of(input line_addr_t addr);
    line_t line;
    line.tag = tag_of(addr);
    line.set = set_of(addr);
    return line;
  endfunction

  function automatic line_addr_t addr_of_line(input line_t line);
    return addr_of(line.tag, line.set);
  endfunction

  // ===========================================================================
  // Entry states
  // ===========================================================================
  typedef enum logic [3:0] {
    TRK_FREE       = 4'd0,
    TRK_ALLOC      = 4'd1,
    TRK_PRE        = 4'd2,
    TRK_SLEEP      = 4'd3,
    TRK_PASS       = 4'd4,
    TRK_GATHER     = 4'd5,
    TRK_RESPOND    = 4'd6,
    TRK_STASH_SNP  = 4'd7,
    TRK_STASH_WAIT = 4'd8,
    TRK_STASH_DATA = 4'd9,
    TRK_DONE       = 4'd10,
    TRK_BI_WAIT    = 4'd11,
    TRK_BI_SNP     = 4'd12
  } trk_state_e;

  typedef enum logic [2:0] {
    BI_FREE   = 3'd0,
    BI_WAIT   = 3'd1,
    BI_SNP    = 3'd2,
    BI_GATHER = 3'd3,
    BI_DONE   = 3'd4
  } bi_state_e;

  // Where the line goes once complete
  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_LLC  = 2'd1,
    DEST_WBB  = 2'd2
  } dest_e;

  // Write command raised when the line is complete
  typedef enum logic [1:0] {
    WR_NONE    = 2'd0,
    WR_LLC     = 2'd1,
    WR_WBB     = 2'd2,
    WR_RELEASE = 2'd3
  } write_e;

  // A BI writes only dirty snoop data. A tracker always writes a fill or its
  // own write data, and sends possibly dirty snoop data to the WBB only when
  // it came. A read that hit rewrites its way only when dirty snoop data came,
  // so a clean hit enables no data macro after its read.
  function automatic write_e write_kind(input dest_e dest, input logic dirty, input logic is_bi,
                                        input logic own_data, input logic from_llc);
    unique case (dest)
      DEST_LLC: return (dirty || (!is_bi && (own_data || !from_llc))) ? WR_LLC : WR_NONE;
      DEST_WBB: return (dirty || (!is_bi && own_data)) ? WR_WBB : WR_RELEASE;
      default:  return WR_NONE;
    endcase
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================
  // Completion strobes of one node, decoded from the home IDs at the top
  typedef struct packed {
    logic result;
    logic snp_done;
    logic ack;
    logic data;
    logic mem_done;
    logic rd_done;
    logic wr_done;
    logic wbb_done;
  } node_hit_t;

  // Fields shared by every node
  typedef struct packed {
    logic pass_wake;
    logic snp_dirty;
    logic snp_pull;
    logic data_cancel;
    logic mem_err;
  } event_info_t;

  // Request opcode helpers
  function automatic logic op_has_data(input req_op_e op);
    return op inside {REQ_WRITE_BACK, REQ_WRITE_UNIQUE, REQ_STASH_WRITE};
  endfunction

  function automatic logic op_is_read(input req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
  endfunction

  function automatic logic op_is_eviction(input req_op_e op);
    return op inside {REQ_WRITE_BACK, REQ_EVICT};
  endfunction

endpackage
