// =============================================================================
// blr_maint.sv : maintenance engine and array initialization sweep
// =============================================================================

`include "blr_assert.svh"

module blr_maint
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Maintenance passes to the pick arbiter
    output logic  maint_pick_valid_o,
    output pick_t maint_pick_o,
    input  logic  maint_pick_ready_i,

    output logic init_done_o,

    // Software operations
    input  logic                    maint_start_i,
    input  maint_op_e               maint_op_i,
    input  logic       [PART_W-1:0] maint_part_i,
    input  line_addr_t              maint_addr_i,
    input  set_t                    maint_set_i,
    input  way_t                    maint_way_i,
    output logic                    maint_busy_o,
    output logic                    maint_done_o
);

  // Cycles from the pick handshake in P0 to the first cycle after P5
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);
  localparam set_t LastSet = set_t'(SETS - 1);

  // Home IDs below HOME_IDS belong to trackers and BI entries, whose owners
  // take any pass result with their ID as their own.
  localparam logic [HOME_ID_W-1:0] MaintId = HOME_ID_W'(HOME_IDS);

  typedef enum logic [1:0] {
    SWEEP_SETS  = 2'd0,
    SWEEP_DRAIN = 2'd1,
    SWEEP_DONE  = 2'd2
  } sweep_state_e;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  sweep_state_e              state_q;
  set_t                      set_q;
  logic         [DrainW-1:0] drain_q;
  logic                      init_done_q;
  logic                      pick_take;

  assign pick_take = maint_pick_valid_o && maint_pick_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SWEEP_SETS;
      set_q       <= '0;
      drain_q     <= '0;
      init_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        SWEEP_SETS: begin
          if (pick_take) begin
            if (set_q == LastSet) begin
              state_q <= SWEEP_DRAIN;
              drain_q <= DrainW'(DrainCycles - 1);
            end else begin
              set_q <= set_q + 1'b1;
            end
          end
        end
        SWEEP_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DrainW'(1)) begin
            state_q     <= SWEEP_DONE;
            init_done_q <= 1'b1;
          end
        end
        default: begin
          state_q <= SWEEP_DONE;
        end
      endcase
    end
  end

  // The address has a zero tag, so set_of() of it is the set itself
  always_comb begin
    maint_pick_o        = '0;
    maint_pick_o.valid  = state_q == SWEEP_SETS;
    maint_pick_o.kind   = PASS_INIT;
    maint_pick_o.id     = MaintId;
    maint_pick_o.addr   = addr_of(tag_t'(0), set_q);
    maint_pick_o.opcode = REQ_READ_SHARED;
  end

  assign maint_pick_valid_o = state_q == SWEEP_SETS;
  assign init_done_o        = init_done_q;

  // ===========================================================================
  // Software operations
  // ===========================================================================
  // Clean and invalidate by address, set and way or partition, the patrol
  // scrub, the way drain and the full flush are not built. A command is
  // ignored and busy reads as zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_command;
  assign unused_command = ^{maint_start_i, maint_op_i, maint_part_i, maint_addr_i, maint_set_i,
                            maint_way_i};
  /* verilator lint_on UNUSEDSIGNAL */

  assign maint_busy_o = 1'b0;
  assign maint_done_o = 1'b0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ReadyKnown, maint_pick_ready_i)
  `BLR_ASSERT(PickStable,
              maint_pick_valid_o && !maint_pick_ready_i |=> maint_pick_valid_o && $stable
              (maint_pick_o))
  `BLR_ASSERT(PickIdUnowned, maint_pick_valid_o |-> maint_pick_o.id >= HOME_ID_W'(HOME_IDS))
  `BLR_ASSERT(PickSetMatches, maint_pick_valid_o |-> set_of(maint_pick_o.addr) == set_q)
  `BLR_ASSERT(InitDoneHeld, init_done_o |=> init_done_o)
  `BLR_ASSERT(NoPickAfterSweep, init_done_o |-> !maint_pick_valid_o)
  `BLR_COVER(SweepFinished, init_done_o && !$past(init_done_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
