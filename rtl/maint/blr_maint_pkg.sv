// =============================================================================
// blr_maint_pkg.sv : maintenance engine types
// =============================================================================

package blr_maint_pkg;

  import blr_pkg::*;

  // Sets in circulation: the offered pass, passes in P1 to P5 and revisits
  localparam int unsigned MAINT_SLOTS = 16;
  localparam int unsigned MAINT_SLOT_W = $clog2(MAINT_SLOTS + 1);

  // Cycles from the pick handshake to the pass result in P5
  localparam int unsigned PASS_LATENCY = 5;

  // Cycles from the end of a flush walk to the first look at the tracker
  // table's idle flag, which lags a BI created by the last pass
  localparam int unsigned FLUSH_SETTLE = 3;
  localparam int unsigned FLUSH_SETTLE_W = $clog2(FLUSH_SETTLE + 1);

  // Cycles from a scrub pass's pick to the earliest pick of the next one,
  // which the interval timer leaves out
  localparam int unsigned SCRUB_LEAD = PASS_LATENCY + 2;

  // Cycles a scrub pass waits behind job passes before it goes first
  localparam int unsigned SCRUB_PATIENCE = 32;
  localparam int unsigned SCRUB_PATIENCE_W = $clog2(SCRUB_PATIENCE + 1);

  typedef enum logic [2:0] {
    JOB_NONE  = 3'd0,
    JOB_INIT  = 3'd1,
    JOB_SW    = 3'd2,
    JOB_DRAIN = 3'd3,
    JOB_FLUSH = 3'd4
  } maint_job_e;

  typedef enum logic [2:0] {
    SCRUB_IDLE   = 3'd0,
    SCRUB_OFFER  = 3'd1,
    SCRUB_PASS   = 3'd2,
    SCRUB_CHECK  = 3'd3,
    SCRUB_REPAIR = 3'd4
  } scrub_state_e;

  // Operation 4 after its walk: the BIs live at the walk's end, then the WBB
  // entries in use when they have retired, then the write trackers busy when
  // those entries have been freed
  typedef enum logic [1:0] {
    FWAIT_WALK  = 2'd0,
    FWAIT_BI    = 2'd1,
    FWAIT_WBB   = 2'd2,
    FWAIT_WRITE = 2'd3
  } flush_wait_e;

  // A walk visits the sets from first to last with one selection
  typedef struct packed {
    maint_sel_e sel;
    tag_t       arg;
    set_t       first;
    set_t       last;
  } maint_walk_t;

endpackage
