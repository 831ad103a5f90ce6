// =============================================================================
// blr_power_ctrl.sv : PMU handshake and power-state sequencing
// =============================================================================

`include "blr_assert.svh"

module blr_power_ctrl
  import blr_pkg::*;
  import blr_power_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // PMU handshake
    input  logic       pmu_req_i,
    input  pwr_state_e pmu_state_i,
    output logic       pmu_accept_o,
    output logic       pmu_deny_o,
    output logic       pmu_active_o,
    output pwr_state_e pwr_state_o,

    // Configuration
    input logic [WAY_GROUPS-1:0] gate_groups_i,

    // Slice status
    input logic             trackers_idle_i,
    input logic             mem_idle_i,
    input logic             link_busy_i,
    input logic             egress_busy_i,
    input logic             maint_busy_i,
    input logic             fabric_req_i,
    input logic [BANKS-1:0] banks_busy_i,

    // Maintenance engine
    output logic                  drain_req_o,
    output logic [WAY_GROUPS-1:0] drain_groups_o,
    input  logic                  drain_done_i,
    output logic                  flush_req_o,
    input  logic                  flush_done_i,
    output logic                  init_req_o,
    input  logic                  sw_busy_i,

    // Clocks, arrays and ways
    output logic                  link_run_o,
    output logic                  core_clk_en_o,
    output logic                  pick_block_o,
    output logic [     BANKS-1:0] settle_block_o,
    output logic [WAY_GROUPS-1:0] draining_groups_o,
    output logic [WAY_GROUPS-1:0] gated_groups_o,
    output logic                  array_sleep_o,
    output logic                  array_pgate_o
);

  // ===========================================================================
  // State
  // ===========================================================================
  ctrl_state_e ctrl_d, ctrl_q;
  pwr_state_e pwr_state_d, pwr_state_q;
  pwr_state_e ret_from_d, ret_from_q;
  pwr_state_e target_d, target_q;
  logic [WAY_GROUPS-1:0] drain_groups_d, drain_groups_q;
  logic [WAY_GROUPS-1:0] gated_groups_d, gated_groups_q;
  logic [BANKS-1:0] quiet_seen_d, quiet_seen_q;
  logic [QUIESCE_W-1:0] count_d, count_q;
  logic [SETTLE_W-1:0] settle_d, settle_q;
  logic accept_d, accept_q;
  logic deny_d, deny_q;
  logic link_run_d, link_run_q;
  logic core_clk_en_d, core_clk_en_q;
  logic pick_block_d, pick_block_q;
  logic sleep_d, sleep_q;
  logic pgate_d, pgate_q;
  logic init_req_d, init_req_q;
  logic init_low_d, init_low_q;
  logic active_q;

  logic idle;
  logic request;
  logic banks_quiet;

  assign idle = trackers_idle_i && mem_idle_i && !link_busy_i && !egress_busy_i &&
                !maint_busy_i && !sw_busy_i;

  assign request = pmu_req_i && !accept_q && !deny_q;
  assign banks_quiet = (banks_busy_i == '0);

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_comb begin
    ctrl_d         = ctrl_q;
    pwr_state_d    = pwr_state_q;
    ret_from_d     = ret_from_q;
    target_d       = target_q;
    drain_groups_d = drain_groups_q;
    gated_groups_d = gated_groups_q;
    quiet_seen_d   = quiet_seen_q | ~banks_busy_i;
    count_d        = count_q;
    settle_d       = settle_q;
    accept_d       = accept_q;
    deny_d         = deny_q;
    link_run_d     = link_run_q;
    core_clk_en_d  = core_clk_en_q;
    pick_block_d   = pick_block_q;
    sleep_d        = sleep_q;
    pgate_d        = pgate_q;
    init_req_d     = 1'b0;
    init_low_d     = init_low_q;

    unique case (ctrl_q)
      // Request decode
      CTRL_IDLE: begin
        if (request && init_done_i) begin
          ctrl_d = CTRL_ANSWER;
          deny_d = 1'b1;
          if (pmu_state_i == pwr_state_q) begin
            accept_d = 1'b1;
            deny_d   = 1'b0;
          end else begin
            unique case (pwr_state_q)
              PWR_ON, PWR_WAYS_REDUCED: begin
                if (pmu_state_i == PWR_WAYS_REDUCED && !sw_busy_i) begin
                  ctrl_d         = CTRL_DRAIN;
                  deny_d         = 1'b0;
                  drain_groups_d = gate_groups_i;
                end else if (pmu_state_i == PWR_ON) begin
                  pwr_state_d    = PWR_ON;
                  gated_groups_d = '0;
                  accept_d       = 1'b1;
                  deny_d         = 1'b0;
                end else if (pmu_state_i == PWR_RETENTION && idle) begin
                  ctrl_d       = CTRL_QUIESCE;
                  deny_d       = 1'b0;
                  target_d     = PWR_RETENTION;
                  ret_from_d   = pwr_state_q;
                  link_run_d   = 1'b0;
                  pick_block_d = 1'b1;
                  count_d      = QUIESCE_W'(QUIESCE_CYCLES);
                end else if (pmu_state_i == PWR_OFF && idle) begin
                  ctrl_d   = CTRL_FLUSH;
                  deny_d   = 1'b0;
                  target_d = PWR_OFF;
                end
              end
              PWR_RETENTION: begin
                if (pmu_state_i == ret_from_q) begin
                  pwr_state_d   = ret_from_q;
                  link_run_d    = 1'b1;
                  core_clk_en_d = 1'b1;
                  pick_block_d  = 1'b0;
                  sleep_d       = 1'b0;
                  accept_d      = 1'b1;
                  deny_d        = 1'b0;
                end
              end
              PWR_OFF: begin
                if (pmu_state_i == PWR_ON) begin
                  ctrl_d         = CTRL_WAKE;
                  deny_d         = 1'b0;
                  core_clk_en_d  = 1'b1;
                  pgate_d        = 1'b0;
                  gated_groups_d = '0;
                end
              end
              default: ;
            endcase
          end
        end
      end

      // Way drain, then every bank empties once before the gate. A bank that
      // has not been empty after SETTLE_PATIENCE cycles gets its pick blocked
      // until it is, so hits that keep it busy cannot hold up the accept.
      CTRL_DRAIN: begin
        quiet_seen_d = '0;
        if (drain_done_i) begin
          ctrl_d   = CTRL_SETTLE;
          settle_d = SETTLE_W'(SETTLE_PATIENCE);
        end
      end

      CTRL_SETTLE: begin
        if (settle_q != '0) settle_d = settle_q - 1'b1;
        if (quiet_seen_q == '1) begin
          ctrl_d         = CTRL_ANSWER;
          pwr_state_d    = PWR_WAYS_REDUCED;
          gated_groups_d = drain_groups_q;
          accept_d       = 1'b1;
        end
      end

      // Full flush for OFF, stopped by an arriving request. The request stays
      // up until the pick is blocked, which keeps new scrub passes off the
      // pick port meanwhile.
      CTRL_FLUSH: begin
        if (fabric_req_i) begin
          ctrl_d = CTRL_ANSWER;
          deny_d = 1'b1;
        end else if (flush_done_i) begin
          ctrl_d = CTRL_DONE;
        end
      end

      CTRL_DONE: begin
        if (fabric_req_i) begin
          ctrl_d = CTRL_ANSWER;
          deny_d = 1'b1;
        end else if (idle && banks_quiet) begin
          ctrl_d       = CTRL_QUIESCE;
          link_run_d   = 1'b0;
          pick_block_d = 1'b1;
          count_d      = QUIESCE_W'(QUIESCE_CYCLES);
        end
      end

      // Link front stopped and pick blocked until the core is empty
      CTRL_QUIESCE: begin
        if (count_q != '0) begin
          count_d = count_q - 1'b1;
        end else if (!trackers_idle_i || !mem_idle_i) begin
          // A pass that was in flight at the decode (a scrub repair) took a
          // tracker, so the slice is no longer idle.
          ctrl_d       = CTRL_ANSWER;
          deny_d       = 1'b1;
          link_run_d   = 1'b1;
          pick_block_d = 1'b0;
        end else if (banks_quiet) begin
          ctrl_d = CTRL_GATE;
          if (target_q == PWR_OFF) begin
            pgate_d = 1'b1;
            count_d = QUIESCE_W'(GATE_CYCLES);
          end else begin
            sleep_d = 1'b1;
            count_d = '0;
          end
        end
      end

      CTRL_GATE: begin
        if (count_q != '0) begin
          count_d = count_q - 1'b1;
        end else begin
          ctrl_d        = CTRL_ANSWER;
          pwr_state_d   = target_q;
          core_clk_en_d = 1'b0;
          accept_d      = 1'b1;
          if (target_q == PWR_OFF) begin
            gated_groups_d = '1;
          end
        end
      end

      // OFF to ON through the initialization sweep
      // The sweep's passes need the pick, and the link front stays stopped
      // until the accept, so no request can reach a tracker before then.
      CTRL_WAKE: begin
        ctrl_d       = CTRL_SWEEP;
        init_req_d   = 1'b1;
        init_low_d   = 1'b0;
        pick_block_d = 1'b0;
      end

      CTRL_SWEEP: begin
        if (!init_done_i) begin
          init_low_d = 1'b1;
        end else if (init_low_q) begin
          ctrl_d      = CTRL_ANSWER;
          pwr_state_d = PWR_ON;
          link_run_d  = 1'b1;
          accept_d    = 1'b1;
        end
      end

      // Answer held until the request drops
      CTRL_ANSWER: begin
        if (!pmu_req_i) begin
          ctrl_d   = CTRL_IDLE;
          accept_d = 1'b0;
          deny_d   = 1'b0;
        end
      end

      default: ctrl_d = CTRL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= CTRL_IDLE;
      pwr_state_q    <= PWR_ON;
      ret_from_q     <= PWR_ON;
      target_q       <= PWR_ON;
      drain_groups_q <= '0;
      gated_groups_q <= '0;
      quiet_seen_q   <= '0;
      count_q        <= '0;
      settle_q       <= '0;
      accept_q       <= 1'b0;
      deny_q         <= 1'b0;
      link_run_q     <= 1'b1;
      core_clk_en_q  <= 1'b1;
      pick_block_q   <= 1'b0;
      sleep_q        <= 1'b0;
      pgate_q        <= 1'b0;
      init_req_q     <= 1'b0;
      init_low_q     <= 1'b0;
      active_q       <= 1'b0;
    end else begin
      ctrl_q         <= ctrl_d;
      pwr_state_q    <= pwr_state_d;
      ret_from_q     <= ret_from_d;
      target_q       <= target_d;
      drain_groups_q <= drain_groups_d;
      gated_groups_q <= gated_groups_d;
      quiet_seen_q   <= quiet_seen_d;
      count_q        <= count_d;
      settle_q       <= settle_d;
      accept_q       <= accept_d;
      deny_q         <= deny_d;
      link_run_q     <= link_run_d;
      core_clk_en_q  <= core_clk_en_d;
      pick_block_q   <= pick_block_d;
      sleep_q        <= sleep_d;
      pgate_q        <= pgate_d;
      init_req_q     <= init_req_d;
      init_low_q     <= init_low_d;
      active_q       <= (pwr_state_q == PWR_RETENTION || pwr_state_q == PWR_OFF) && link_busy_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign pmu_accept_o      = accept_q;
  assign pmu_deny_o        = deny_q;
  assign pmu_active_o      = active_q;
  assign pwr_state_o       = pwr_state_q;
  assign drain_req_o       = (ctrl_q == CTRL_DRAIN);
  assign drain_groups_o    = drain_groups_q;
  assign flush_req_o       = (ctrl_q == CTRL_FLUSH) || (ctrl_q == CTRL_DONE);
  assign init_req_o        = init_req_q;
  assign link_run_o        = link_run_q;
  assign core_clk_en_o     = core_clk_en_q;
  assign pick_block_o      = pick_block_q;
  assign settle_block_o    = (ctrl_q == CTRL_SETTLE && settle_q == '0) ? ~quiet_seen_q : '0;
  assign draining_groups_o = (ctrl_q == CTRL_DRAIN || ctrl_q == CTRL_SETTLE) ? drain_groups_q : '0;
  assign gated_groups_o    = gated_groups_q;
  assign array_sleep_o     = sleep_q;
  assign array_pgate_o     = pgate_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ReqKnown, pmu_req_i)
  `BLR_ASSERT_KNOWN(StateKnown, pmu_req_i ? pmu_state_i : PWR_ON)
  `BLR_ASSERT(ReqHeldUntilAnswer, $fell(pmu_req_i) |-> pmu_accept_o || pmu_deny_o)
  `BLR_ASSERT(AnswerExclusive, !(pmu_accept_o && pmu_deny_o))
  `BLR_ASSERT(AnswerNeedsRequest, $rose(pmu_accept_o) || $rose(pmu_deny_o) |-> $past(pmu_req_i))
  `BLR_ASSERT(AnswerHeld, (pmu_accept_o || pmu_deny_o) && pmu_req_i |=> $stable(pmu_accept_o)
                          && $stable(pmu_deny_o))
  `BLR_ASSERT(AnswerDrops,
              (pmu_accept_o || pmu_deny_o) && !pmu_req_i |=> !pmu_accept_o && !pmu_deny_o)
  `BLR_ASSERT(StateOnAccept, $changed(pwr_state_o) |-> $rose(pmu_accept_o))
  `BLR_ASSERT(ClockOffOnlyResting,
              !core_clk_en_o |-> pwr_state_o == PWR_RETENTION || pwr_state_o == PWR_OFF)
  `BLR_ASSERT(LinkStopsWithClock, !core_clk_en_o |-> !link_run_o && pick_block_o)
  `BLR_ASSERT(ClockStopsIdle, $fell(core_clk_en_o) |-> $past
                              (trackers_idle_i && mem_idle_i && banks_quiet && !egress_busy_i))
  `BLR_ASSERT(GatesOnlyReduced, gated_groups_o != '0 |-> pwr_state_o != PWR_ON)
  `BLR_ASSERT(PgateOnlyOff, array_pgate_o |-> pwr_state_o == PWR_OFF || ctrl_q == CTRL_GATE)
  `BLR_ASSERT(SleepOnlyRetention,
              array_sleep_o |-> pwr_state_o == PWR_RETENTION || ctrl_q == CTRL_GATE)
  `BLR_ASSERT(DrainGroupsStable, drain_req_o && $past(drain_req_o) |-> $stable(drain_groups_o))
  `BLR_ASSERT(FlushFromActive,
              flush_req_o |-> pwr_state_o == PWR_ON || pwr_state_o == PWR_WAYS_REDUCED)
  `BLR_ASSERT(InitPulse, init_req_o |=> !init_req_o)
  `BLR_ASSERT(SettleBlockOnlySettle, settle_block_o != '0 |-> ctrl_q == CTRL_SETTLE)
  `BLR_ASSERT(ActiveOnlyResting, pmu_active_o |-> $past
                                 (pwr_state_o == PWR_RETENTION || pwr_state_o == PWR_OFF))
  `BLR_COVER(DrainAccepted, ctrl_q == CTRL_SETTLE && ctrl_d == CTRL_ANSWER)
  `BLR_COVER(SettleBlocked, settle_block_o != '0)
  `BLR_COVER(FlushAborted, ctrl_q == CTRL_FLUSH && fabric_req_i)
  `BLR_COVER(SweepAccepted, ctrl_q == CTRL_SWEEP && ctrl_d == CTRL_ANSWER)
  /* verilator lint_on SYNCASYNCNET */

endmodule
