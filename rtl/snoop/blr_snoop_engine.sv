// =============================================================================
// blr_snoop_engine.sv : snoop issue and response collection
// =============================================================================

`include "blr_assert.svh"

module blr_snoop_engine
  import blr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic        [       NODE_W-1:0]                node_id_i,
    input  node_map_t   [     CLUSTERS-1:0]                node_map_i,
    // Requests
    input  snp_req_t                                       snp_req_i,
    output logic                                           snp_q_free_o,
    output logic                                           free_snp_q_o,
    input  logic                                           trk_snp_valid_i,
    input  snp_req_t                                       trk_snp_req_i,
    output logic                                           trk_snp_ready_o,
    // SNP out
    output logic                                           snp_valid_o,
    output snp_flit_t                                      snp_flit_o,
    input  logic                                           snp_ready_i,
    // Responses
    input  snp_rsp_t    [ RSP_IN_LANES-1:0]                snp_rsp_i,
    input  snp_rsp_t                                       snp_dat_i,
    input  logic                                           snp_dat_taken_i,
    output snp_done_t                                      snp_done_o,
    // Ingress check of a SnpRespData
    input  logic        [              1:0][HOME_ID_W-1:0] dat_check_id_i,
    input  logic        [              1:0][CLUSTER_W-1:0] dat_check_cluster_i,
    output logic        [              1:0]                dat_expected_o,
    // Errors and events
    output err_report_t [SNP_ERR_PORTS-1:0]                err_o,
    output logic                                           evt_snp_sent_o,
    output logic        [    EVT_INC_W-1:0]                evt_stash_pull_o,
    output logic        [    EVT_INC_W-1:0]                evt_stash_decline_o,
    // Clock gate enable
    output logic                                           busy_o
);

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  // Every flop of the engine but the reset counter runs on the gated clock.
  // The payload of an empty response register is loaded without its valid
  // and is never read, so it may go stale while the gate is off.
  logic gated_clk;
  logic issue_held;
  logic collect_held;
  logic request_in;
  logic response_in;
  logic output_held;
  logic err_valid;

  always_comb begin
    err_valid = 1'b0;
    for (int unsigned port = 0; port < SNP_ERR_PORTS; port++) begin
      err_valid = err_valid || err_o[port].valid;
    end
  end

  assign request_in = snp_req_i.valid || trk_snp_valid_i;
  assign response_in = snp_rsp_i[0].valid || snp_rsp_i[1].valid || snp_dat_i.valid;
  assign output_held = snp_valid_o || free_snp_q_o || snp_done_o.valid || err_valid ||
                       evt_snp_sent_o || (evt_stash_pull_o != '0) || (evt_stash_decline_o != '0);

  assign busy_o = request_in || response_in || issue_held || collect_held || output_held;

  // The gate runs for two cycles after reset, so the queues leave their
  // reset values
  blr_clock_gate_warm #(
      .WARM_CYCLES(2)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (busy_o),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================
  logic     [1:0] start;
  snp_req_t [1:0] start_req;

  blr_snoop_issue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_issue (
      .clk_i          (gated_clk),
      .rst_ni         (rst_ni),
      .node_id_i      (node_id_i),
      .node_map_i     (node_map_i),
      .snp_req_i      (snp_req_i),
      .snp_q_free_o   (snp_q_free_o),
      .free_snp_q_o   (free_snp_q_o),
      .trk_snp_valid_i(trk_snp_valid_i),
      .trk_snp_req_i  (trk_snp_req_i),
      .trk_snp_ready_o(trk_snp_ready_o),
      .start_o        (start),
      .start_req_o    (start_req),
      .snp_valid_o    (snp_valid_o),
      .snp_flit_o     (snp_flit_o),
      .snp_ready_i    (snp_ready_i),
      .held_o         (issue_held)
  );

  // ===========================================================================
  // Collection
  // ===========================================================================
  blr_snoop_collect u_collect (
      .clk_i              (gated_clk),
      .rst_ni             (rst_ni),
      .start_i            (start),
      .start_req_i        (start_req),
      .snp_rsp_i          (snp_rsp_i),
      .snp_dat_i          (snp_dat_i),
      .snp_dat_taken_i    (snp_dat_taken_i),
      .dat_check_id_i     (dat_check_id_i),
      .dat_check_cluster_i(dat_check_cluster_i),
      .dat_expected_o     (dat_expected_o),
      .snp_done_o         (snp_done_o),
      .err_o              (err_o),
      .evt_stash_pull_o   (evt_stash_pull_o),
      .evt_stash_decline_o(evt_stash_decline_o),
      .held_o             (collect_held)
  );

  // ===========================================================================
  // Event
  // ===========================================================================
  logic sent_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= snp_valid_o && snp_ready_i;
    end
  end

  assign evt_snp_sent_o = sent_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(DoneKnown, !$isunknown(snp_done_o.valid))
  `BLR_ASSERT(FlitFromThisNode, snp_valid_o |-> snp_flit_o.src_id == node_id_i)
  `BLR_COVER(GateOff, !busy_o)

  // A stash event must keep the gate on until it has cleared. It follows its
  // SnpResp by two cycles, so one seen later was held by a stopped gate and
  // would be counted again.
  `BLR_ASSERT(StashEventOpensGate, (evt_stash_pull_o != '0 || evt_stash_decline_o != '0) |-> busy_o)
  `BLR_ASSERT(StashEventFollowsAnswer, (evt_stash_pull_o != '0 || evt_stash_decline_o != '0) |->
              $past(snp_rsp_i[0].valid || snp_rsp_i[1].valid, 2))
  /* verilator lint_on SYNCASYNCNET */

endmodule
