// =============================================================================
// blr_power_pkg.sv : power controller states and timing
// =============================================================================

package blr_power_pkg;

  // Cycles the core keeps its clock after the link front stops and the pick
  // is blocked, so that passes and bank reads in flight finish
  localparam int unsigned QUIESCE_CYCLES = 16;
  localparam int unsigned QUIESCE_W = $clog2(QUIESCE_CYCLES + 1);

  // Cycles after the drain for WAYS_REDUCED before the pick is blocked in a
  // bank that has not been empty since
  localparam int unsigned SETTLE_PATIENCE = 32;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_PATIENCE + 1);

  // Cycles between raising the array power gates and stopping the core clock
  localparam int unsigned GATE_CYCLES = 2;

  // Fewest idle cycles before the tag and SF macros sleep, longer than a pass
  localparam int unsigned ARRAY_SLEEP_MIN = 8;

  typedef enum logic [3:0] {
    CTRL_IDLE    = 4'd0,
    CTRL_DRAIN   = 4'd1,
    CTRL_SETTLE  = 4'd2,
    CTRL_FLUSH   = 4'd3,
    CTRL_DONE    = 4'd4,
    CTRL_QUIESCE = 4'd5,
    CTRL_GATE    = 4'd6,
    CTRL_WAKE    = 4'd7,
    CTRL_SWEEP   = 4'd8,
    CTRL_ANSWER  = 4'd9
  } ctrl_state_e;

endpackage
