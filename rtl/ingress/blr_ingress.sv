// =============================================================================
// blr_ingress.sv : inbound link front, Retry and tracker allocation
// =============================================================================

`include "blr_assert.svh"

module blr_ingress
  import blr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [  NODE_W-1:0] node_id_i,
    input logic                     init_done_i,
    input logic                     core_on_i,
    input node_map_t [CLUSTERS-1:0] node_map_i,

    // Fabric REQ in
    input  logic                      req_valid_i,
    input  req_flit_t                 req_flit_i,
    output logic      [REQ_LANES-1:0] req_crd_o,

    // Fabric RSP in
    input  logic       [RSP_IN_LANES-1:0] rspi_valid_i,
    input  rspi_flit_t [RSP_IN_LANES-1:0] rspi_flit_i,
    output logic       [RSP_IN_LANES-1:0] rspi_crd_o,

    // Fabric DAT in
    input  logic       dati_valid_i,
    input  dati_flit_t dati_flit_i,
    output logic       dati_crd_o,

    // Tracker allocation
    output logic                   alloc_valid_o,
    output alloc_req_t             alloc_req_o,
    input  logic                   alloc_ready_i,
    input  logic       [TRK_W-1:0] free_cnt_i,
    output logic       [TRK_W-1:0] held_cnt_o,
    input  logic                   trk_wait_i,

    // RetryAck, PCrdGrant and error Comp to the egress
    output logic      ingress_rsp_valid_o,
    output rsp_flit_t ingress_rsp_flit_o,
    input  logic      ingress_rsp_ready_i,

    // Inbound responses
    output id_pulse_t [RSP_IN_LANES-1:0] comp_ack_o,
    output snp_rsp_t  [RSP_IN_LANES-1:0] snp_rsp_o,

    // Inbound data
    output logic                                    dbuf_wr_valid_o,
    output dbuf_wr_t                                dbuf_wr_o,
    input  logic                                    dbuf_wr_ready_i,
    output logic                                    wr_data_valid_o,
    output logic     [HOME_ID_W-1:0]                wr_data_id_o,
    output logic                                    wr_data_cancel_o,
    output snp_rsp_t                                snp_dat_o,
    output logic                                    snp_dat_taken_o,
    output logic     [          1:0][HOME_ID_W-1:0] dat_check_id_o,
    output logic     [          1:0][CLUSTER_W-1:0] dat_check_cluster_o,
    input  logic     [          1:0]                dat_expected_i,
    output logic     [          1:0]                wr_check_cb_o,
    output logic     [          1:0]                wr_check_epoch_o,
    input  logic     [          1:0]                wr_expected_i,
    output logic     [HOME_ID_W-1:0]                dat_arrive_id_o,
    input  logic                                    wr_epoch_i,

    // Errors, events and idle
    output err_report_t [ING_ERR_PORTS-1:0] err_o,
    output logic                            evt_retry_o,
    output logic                            evt_pcrd_grant_o,
    output logic                            evt_req_accept_o,
    output logic                            busy_o
);

  localparam int unsigned ERR_REQ = 0;
  localparam int unsigned ERR_RSP = 1;
  localparam int unsigned ERR_DAT = ERR_RSP + RSP_IN_LANES;

  if (ERR_DAT + 1 != ING_ERR_PORTS) begin : g_bad_err_ports
    $error("blr_ingress: ING_ERR_PORTS must be %0d", ERR_DAT + 1);
  end

  logic                    run;
  logic                    req_busy;
  logic [RSP_IN_LANES-1:0] rsp_busy;
  logic                    dat_busy;

  // Nothing leaves the queues while the units behind them are stopped or the
  // arrays are being initialized.
  assign run = core_on_i && init_done_i;

  // ===========================================================================
  // Requests
  // ===========================================================================
  blr_ingress_req u_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .init_done_i     (init_done_i),
      .run_i           (run),
      .node_map_i      (node_map_i),
      .req_valid_i     (req_valid_i),
      .req_flit_i      (req_flit_i),
      .req_crd_o       (req_crd_o),
      .alloc_valid_o   (alloc_valid_o),
      .alloc_req_o     (alloc_req_o),
      .alloc_ready_i   (alloc_ready_i),
      .free_cnt_i      (free_cnt_i),
      .held_cnt_o      (held_cnt_o),
      .trk_wait_i      (trk_wait_i),
      .rsp_valid_o     (ingress_rsp_valid_o),
      .rsp_flit_o      (ingress_rsp_flit_o),
      .rsp_ready_i     (ingress_rsp_ready_i),
      .err_o           (err_o[ERR_REQ]),
      .evt_retry_o     (evt_retry_o),
      .evt_pcrd_grant_o(evt_pcrd_grant_o),
      .evt_req_accept_o(evt_req_accept_o),
      .busy_o          (req_busy)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================
  for (genvar lane = 0; lane < RSP_IN_LANES; lane++) begin : g_rsp
    blr_ingress_rsp u_rsp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_i (init_done_i),
        .run_i       (run),
        .node_map_i  (node_map_i),
        .rspi_valid_i(rspi_valid_i[lane]),
        .rspi_flit_i (rspi_flit_i[lane]),
        .rspi_crd_o  (rspi_crd_o[lane]),
        .comp_ack_o  (comp_ack_o[lane]),
        .snp_rsp_o   (snp_rsp_o[lane]),
        .err_o       (err_o[ERR_RSP+lane]),
        .busy_o      (rsp_busy[lane])
    );
  end

  // ===========================================================================
  // Data
  // ===========================================================================
  blr_ingress_dat u_dat (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .run_i              (run),
      .node_map_i         (node_map_i),
      .dati_valid_i       (dati_valid_i),
      .dati_flit_i        (dati_flit_i),
      .dati_crd_o         (dati_crd_o),
      .dbuf_wr_valid_o    (dbuf_wr_valid_o),
      .dbuf_wr_o          (dbuf_wr_o),
      .dbuf_wr_ready_i    (dbuf_wr_ready_i),
      .wr_data_valid_o    (wr_data_valid_o),
      .wr_data_id_o       (wr_data_id_o),
      .wr_data_cancel_o   (wr_data_cancel_o),
      .snp_dat_o          (snp_dat_o),
      .snp_dat_taken_o    (snp_dat_taken_o),
      .dat_check_id_o     (dat_check_id_o),
      .dat_check_cluster_o(dat_check_cluster_o),
      .dat_expected_i     (dat_expected_i),
      .wr_check_cb_o      (wr_check_cb_o),
      .wr_check_epoch_o   (wr_check_epoch_o),
      .wr_expected_i      (wr_expected_i),
      .dat_arrive_id_o    (dat_arrive_id_o),
      .wr_epoch_i         (wr_epoch_i),
      .err_o              (err_o[ERR_DAT]),
      .busy_o             (dat_busy)
  );

  assign busy_o = req_busy || |rsp_busy || dat_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `BLR_ASSERT_KNOWN(RspValidKnown_A, rspi_valid_i)
  `BLR_ASSERT_KNOWN(DatValidKnown_A, dati_valid_i)
  `BLR_ASSERT_KNOWN(CoreOnKnown_A, core_on_i)
  `BLR_ASSERT(StopOnlyWhenIdle_A, !$fell(core_on_i) || !$past(busy_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
