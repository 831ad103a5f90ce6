// =============================================================================
// tracker_tb_if.sv : tracker table testbench signals
// =============================================================================

interface tracker_tb_if
  import blr_pkg::*;
(
    input logic clk
);

  logic                               rst_n;
  logic           [       NODE_W-1:0] node_id;

  // Allocation
  logic                               alloc_valid;
  alloc_req_t                         alloc_req;
  logic                               alloc_ready;
  logic           [        TRK_W-1:0] alloc_id;
  logic           [    TRK_CNT_W-1:0] free_cnt;
  logic           [    TRK_CNT_W-1:0] held_cnt;
  logic                               trk_wait;
  id_pulse_t      [              1:0] dbuf_clear;

  // Scrub repair
  logic                               repair_valid;
  line_addr_t                         repair_addr;
  logic                               repair_ready;

  // Pipeline
  logic           [        BANKS-1:0] block_bank;
  pick_t                              pick;
  payload_t                           pick_payload;
  logic                               maint_valid;
  pick_t                              maint_pick;
  logic                               maint_ready;
  set_t                               bw_set;
  logic           [         WAYS-1:0] bw_mask;
  pass_result_t                       pass_result;
  bi_create_t                         bi_create;
  logic                               bi_free;
  logic           [    HOME_ID_W-1:0] bi_free_idx;

  // Completions
  id_pulse_t      [ RSP_IN_LANES-1:0] comp_ack;
  data_arrival_t                      data_arrival;
  snp_done_t                          snp_done;
  id_pulse_t      [        BANKS-1:0] rd_done;
  id_pulse_t      [        BANKS-1:0] wr_done;
  mem_rd_done_t                       mem_rd_done;
  id_pulse_t                          wbb_done;
  logic                               free_snp_q;
  logic                               free_mem_rd;
  logic                               free_wbb;

  // Ingress lookups of the write-data bit
  logic           [              1:0][HOME_ID_W-1:0] dat_check_id;
  logic           [              1:0]                wr_check_cb;
  logic           [              1:0]                wr_check_epoch;
  logic           [              1:0]                wr_expected;
  logic           [    HOME_ID_W-1:0]                dat_arrive_id;
  logic                                              wr_epoch;

  // Outputs with back-pressure
  logic                               rsp_valid;
  rsp_flit_t                          rsp_flit;
  logic                               rsp_ready;
  logic                               dat_valid;
  comp_data_req_t                     dat_req;
  logic                               dat_ready;
  logic           [        BANKS-1:0] wr_valid;
  bank_cmd_t      [        BANKS-1:0] wr_cmd;
  logic           [        BANKS-1:0] wr_ready;
  logic                               wbb_valid;
  wbb_copy_t                          wbb_cmd;
  logic                               wbb_ready;
  logic                               snp_valid;
  snp_req_t                           snp_req;
  logic                               snp_ready;

  // Status
  logic                               ev_retire;
  logic                               ev_bi_create;
  logic                               idle;
  err_report_t    [TRK_ERR_PORTS-1:0] err_report;

  // Probes of the design, read for coverage and retire timing only
  logic           [     HOME_IDS-1:0] probe_retire;
  logic                               probe_join_bi;
  logic                               probe_pick_drop;
  logic                               probe_handoff;

endinterface
