// =============================================================================
// blr_ingress_rsp.sv : one inbound RSP lane
// =============================================================================

`include "blr_assert.svh"

module blr_ingress_rsp
  import blr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input logic                     run_i,
    input node_map_t [CLUSTERS-1:0] node_map_i,

    // Fabric RSP in
    input  logic       rspi_valid_i,
    input  rspi_flit_t rspi_flit_i,
    output logic       rspi_crd_o,

    output id_pulse_t   comp_ack_o,
    output snp_rsp_t    snp_rsp_o,
    output err_report_t err_o,
    output logic        busy_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(RSP_IN_SLOTS + 1);

  logic                            accept;
  logic                            queue_ready;
  logic                            queue_valid;
  rspi_flit_t                      queue_flit;
  logic                            queue_pop;
  logic        [QUEUE_COUNT_W-1:0] queue_count;
  logic                            src_is_cluster;
  logic        [    CLUSTER_W-1:0] src_cluster;
  logic                            is_snp_resp;
  logic                            is_comp_ack;
  logic                            snp_resp_ok;
  logic                            comp_ack_ok;

  id_pulse_t                       comp_ack_q;
  snp_rsp_t                        snp_rsp_q;
  err_report_t                     err_q;

  // ===========================================================================
  // Link credits and queue
  // ===========================================================================
  blr_ingress_credit #(
      .SLOTS(RSP_IN_SLOTS)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .arrive_i   (rspi_valid_i),
      .dequeue_i  (queue_pop),
      .accept_o   (accept),
      .credit_o   (rspi_crd_o)
  );

  blr_fifo #(
      .WIDTH($bits(rspi_flit_t)),
      .DEPTH(RSP_IN_SLOTS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (queue_ready),
      .in_data_i  (rspi_flit_i),
      .out_valid_o(queue_valid),
      .out_ready_i(run_i),
      .out_data_o (queue_flit),
      .count_o    (queue_count)
  );

  assign queue_pop = queue_valid && run_i;

  // ===========================================================================
  // Routing
  // ===========================================================================
  blr_ingress_node_lookup u_src_lookup (
      .node_map_i  (node_map_i),
      .node_i      (queue_flit.src_id),
      .is_cluster_o(src_is_cluster),
      .cluster_o   (src_cluster)
  );

  // A snoop answer must come from a mapped cluster; CompAck only ever goes to
  // a tracker, never to a BI entry.
  assign is_snp_resp = queue_flit.opcode == RSPI_SNP_RESP;
  assign is_comp_ack = queue_flit.opcode == RSPI_COMP_ACK;
  assign snp_resp_ok = is_snp_resp && src_is_cluster && queue_flit.txn_id < HOME_ID_W'(HOME_IDS);
  assign comp_ack_ok = is_comp_ack && queue_flit.txn_id < HOME_ID_W'(TRACKERS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_ack_q <= '0;
      snp_rsp_q  <= '0;
      err_q      <= '0;
    end else begin
      comp_ack_q <= '{valid: queue_pop && comp_ack_ok, id: queue_flit.txn_id};
      snp_rsp_q <= '{
          valid: queue_pop && snp_resp_ok,
          id: queue_flit.txn_id,
          src_is_cluster: 1'b1,
          src_cluster: src_cluster,
          resp: queue_flit.resp,
          pull: queue_flit.pull
      };
      err_q <= '0;
      if (queue_pop && !comp_ack_ok && !snp_resp_ok) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_BAD_RSP;
        err_q.syndrome <= {1'b0, queue_flit.txn_id};
      end
    end
  end

  assign comp_ack_o = comp_ack_q;
  assign snp_rsp_o  = snp_rsp_q;
  assign err_o      = err_q;
  assign busy_o     = queue_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(QueueHasRoom_A, !accept || queue_ready)
  `BLR_ASSERT(QueueWithinSlots_A, queue_count <= QUEUE_COUNT_W'(RSP_IN_SLOTS))
  `BLR_ASSERT(OneOutcome_A, $onehot0({comp_ack_q.valid, snp_rsp_q.valid, err_q.valid}))
  `BLR_ASSERT(CompAckToTracker_A, !comp_ack_q.valid || comp_ack_q.id < HOME_ID_W'(TRACKERS))
  `BLR_COVER(BadResponse_C, err_q.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
