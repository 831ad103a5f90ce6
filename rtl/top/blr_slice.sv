// =============================================================================
// blr_slice.sv : last-level cache slice top level
// =============================================================================

`include "blr_assert.svh"

module blr_slice
  import blr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_id_i,

    // Fabric REQ in, one credit return per lane
    input  logic                 req_valid_i,
    input  req_flit_t            req_flit_i,
    output logic [REQ_LANES-1:0] req_crd_o,

    // Fabric SNP out
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_crd_i,

    // Fabric RSP out
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_crd_i,

    // Fabric RSP in, two lanes
    input  logic       [RSP_IN_LANES-1:0] rspi_valid_i,
    input  rspi_flit_t [RSP_IN_LANES-1:0] rspi_flit_i,
    output logic       [RSP_IN_LANES-1:0] rspi_crd_o,

    // Fabric DAT in
    input  logic       dati_valid_i,
    input  dati_flit_t dati_flit_i,
    output logic       dati_crd_o,

    // Fabric DAT out
    output logic       dato_valid_o,
    output dato_flit_t dato_flit_o,
    input  logic       dato_crd_i,

    // AXI4 write address
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,

    // AXI4 write data
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic [AXI_USER_W-1:0] m_axi_wuser_o,

    // AXI4 write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    // AXI4 read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI4 read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic [AXI_USER_W-1:0] m_axi_ruser_i,

    // APB4 register port
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // PMU handshake
    input  logic       pmu_req_i,
    input  pwr_state_e pmu_state_i,
    output logic       pmu_accept_o,
    output logic       pmu_deny_o,
    output logic       pmu_active_o,

    output logic irq_o
);

  // ===========================================================================
  // Error report ports
  // ===========================================================================
  localparam int unsigned ErrIngress = 0;
  localparam int unsigned ErrTracker = ErrIngress + ING_ERR_PORTS;
  localparam int unsigned ErrTagPipe = ErrTracker + TRK_ERR_PORTS;
  localparam int unsigned ErrSnoop   = ErrTagPipe + 2;
  localparam int unsigned ErrData    = ErrSnoop + SNP_ERR_PORTS;
  localparam int unsigned ErrMemPort = ErrData + 1;
  localparam int unsigned ErrScrub   = ErrMemPort + MEM_ERR_PORTS;
  localparam int unsigned ErrPorts   = ErrScrub + 1;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  blr_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Nets
  // ===========================================================================
  // Configuration
  logic                                       alloc_en;
  logic                                       stash_en;
  logic                                       scrub_en;
  logic      [       PART_W-1:0]              stash_part;
  logic      [SCRUB_INTVL_W-1:0]              scrub_interval;
  logic      [   WAY_GROUPS-1:0]              gate_groups;
  logic      [ SLEEP_IDLE_W-1:0]              sleep_idle;
  node_map_t [     CLUSTERS-1:0]              node_map;
  logic      [        PARTS-1:0][   WAYS-1:0] part_mask;
  logic      [        PARTS-1:0][QUOTA_W-1:0] part_quota;

  // Maintenance and power
  logic                                       init_done;
  pwr_state_e                                 pwr_state;
  logic                                       maint_start;
  maint_op_e                                  maint_op;
  logic      [       PART_W-1:0]              maint_part;
  line_addr_t                                 maint_addr;
  set_t                                       maint_set;
  way_t                                       maint_way;
  logic                                       maint_ready;
  logic                                       maint_busy;
  logic                                       maint_done;
  logic                                       maint_pick_valid;
  pick_t                                      maint_pick;
  logic                                       maint_pick_ready;
  logic                                       maint_drain_req;
  logic      [   WAY_GROUPS-1:0]              maint_drain_groups;
  logic                                       maint_drain_done;
  logic                                       maint_flush_req;
  logic                                       maint_flush_done;
  logic                                       maint_init_req;
  logic                                       maint_sw_busy;

  // Patrol scrub
  scrub_line_t                                scrub_line;
  scrub_check_t                               scrub_check;
  logic                                       scrub_repair_valid;
  line_addr_t                                 scrub_repair_addr;
  logic                                       scrub_repair_ready;

  // Clocks, sleep and gates
  logic                                       core_clk;
  logic                                       core_clk_en;
  logic                                       link_run;
  logic                                       pick_block;
  logic      [   WAY_GROUPS-1:0]              draining_groups;
  logic      [   WAY_GROUPS-1:0]              gated_groups;
  logic      [   WAY_GROUPS-1:0]              data_group_gate;
  logic                                       array_sleep;
  logic                                       array_pgate;
  logic                                       tag_activity;
  logic                                       tag_sleep;
  logic                                       tag_block;
  logic      [        BANKS-1:0]              pick_block_bank;
  logic      [        BANKS-1:0]              settle_block;
  logic                                       maint_run;
  logic                                       snoop_busy;
  logic                                       mem_busy;

  // Allocation
  logic                                       alloc_valid;
  alloc_req_t                                 alloc_req;
  logic                                       alloc_ready;
  logic      [        TRK_W-1:0]              alloc_id;
  logic      [    TRK_CNT_W-1:0]              free_cnt;
  logic      [    TRK_CNT_W-1:0]              held_cnt;
  logic                                       trk_wait;
  id_pulse_t [              1:0]              dbuf_clear;

  // Inbound responses and data
  logic                                       ingress_rsp_valid;
  rsp_flit_t                                  ingress_rsp_flit;
  logic                                       ingress_rsp_ready;
  id_pulse_t [ RSP_IN_LANES-1:0]              comp_ack;
  snp_rsp_t  [ RSP_IN_LANES-1:0]              snp_rsp;
  snp_rsp_t                                   snp_dat;
  logic                                       snp_dat_taken;
  logic      [              1:0][HOME_ID_W-1:0] dat_check_id;
  logic      [              1:0][CLUSTER_W-1:0] dat_check_cluster;
  logic      [              1:0]              dat_expected;
  logic      [              1:0]              wr_check_cb;
  logic      [              1:0]              wr_check_epoch;
  logic      [              1:0]              wr_expected;
  logic      [    HOME_ID_W-1:0]              dat_arrive_id;
  logic                                       wr_epoch;
  logic                                       dat_wr_valid;
  dbuf_wr_t                                   dat_wr;
  logic                                       dat_wr_ready;
  logic                                       wr_data_valid;
  logic      [    HOME_ID_W-1:0]              wr_data_id;
  logic                                       wr_data_cancel;
  data_arrival_t                              data_arrival;

  // Pipeline
  pick_t                                      pick;
  payload_t                                   pick_payload;
  logic      [        BANKS-1:0]              block_bank;
  set_t                                       bw_set;
  logic      [         WAYS-1:0]              bw_mask;
  logic                                       mem_match_valid;
  line_addr_t                                 mem_match_addr;
  wbb_match_t                                 mem_match;
  logic      [       PART_W-1:0]              part_lookup;
  logic      [         WAYS-1:0]              lookup_mask;
  logic signed [QUOTA_SLACK_W-1:0]            lookup_slack;
  logic      [         WAYS-1:0]              gated_ways;
  logic      [         WAYS-1:0]              drain_ways;
  logic      [        BANKS-1:0]              bankq_free;
  logic      [        BANKS-1:0]              bank_drain_free;
  logic                                       snp_q_free;
  logic                                       free_snp_q;
  logic      [MEM_RD_FREE_W-1:0]              mem_rd_free;
  logic      [  WBB_ENTRIES-1:0]              wbb_free;
  logic                                       bi_free;
  logic      [    HOME_ID_W-1:0]              bi_free_idx;
  pass_result_t                               pass_result;
  logic      [PASS_BANK_CMDS-1:0]             pass_cmd_valid;
  bank_t                                      pass_cmd_bank;
  bank_cmd_t [PASS_BANK_CMDS-1:0]             pass_cmd;
  bank_drain_t                                pass_drain;
  snp_req_t                                   snp_req;
  mem_rd_req_t                                mem_rd;
  wbb_lane_t [    WBB_LANES-1:0]              wbb_rsv;
  logic      [    WBB_LANES-1:0][WBB_W-1:0]   wbb_rsv_idx;
  wbb_lane_t [         WAYS-1:0]              wbb_drain;
  logic      [         WAYS-1:0][WBB_W-1:0]   wbb_drain_idx;
  bi_create_t                                 bi_create;
  logic                                       occ_inc_valid;
  logic      [       PART_W-1:0]              occ_inc_part;
  logic      [         WAYS-1:0]              occ_dec_ways;
  logic      [         WAYS-1:0][PART_W-1:0]  occ_dec_part;
  logic                                       pass_bw_rd_valid;
  logic      [       PART_W-1:0]              pass_bw_rd_part;
  logic                                       pass_bw_wr_valid;
  logic      [       PART_W-1:0]              pass_bw_wr_part;
  logic                                       bw_rd_valid;
  logic      [       PART_W-1:0]              bw_rd_part;
  logic                                       bw_wr_valid;
  logic      [       PART_W-1:0]              bw_wr_part;
  logic                                       evt_rd_hit;
  logic                                       evt_rd_miss;
  logic                                       evt_wr_hit;
  logic                                       evt_wr_miss;
  logic                                       evt_evict;
  logic                                       evt_bi;
  logic                                       evt_replay;

  // Partition monitors
  logic      [        PARTS-1:0][QUOTA_W-1:0] part_occ;
  logic      [        PARTS-1:0]              part_at_quota;
  logic      [        PARTS-1:0][BW_CNT_W-1:0] part_bw_rd;
  logic      [        PARTS-1:0][BW_CNT_W-1:0] part_bw_wr;

  // Tracker table outputs
  snp_done_t                                  snp_done;
  id_pulse_t [        BANKS-1:0]              rd_done_bank;
  id_pulse_t [        BANKS-1:0]              wr_done_bank;
  mem_rd_done_t                               mem_rd_done;
  id_pulse_t                                  wbb_done_d, wbb_done_q;
  logic                                       trk_rsp_valid;
  rsp_flit_t                                  trk_rsp_flit;
  logic                                       trk_rsp_ready;
  logic                                       comp_data_valid;
  comp_data_req_t                             comp_data_req;
  logic                                       comp_data_ready;
  logic      [        BANKS-1:0]              trk_wr_valid;
  bank_cmd_t [        BANKS-1:0]              trk_wr_cmd;
  logic      [        BANKS-1:0]              trk_wr_ready;
  logic                                       wbb_copy_valid;
  wbb_copy_t                                  wbb_copy;
  logic                                       wbb_copy_ready;
  logic                                       trk_snp_valid;
  snp_req_t                                   trk_snp_req;
  logic                                       trk_snp_ready;
  logic                                       ev_retire;
  logic                                       ev_bi_create;
  logic                                       tracker_idle;
  logic      [     HOME_IDS-1:0]              tracker_bi_live;

  // Data array and data buffer
  logic                                       arr_rd_valid;
  logic      [    HOME_ID_W-1:0]              arr_rd_id;
  logic                                       arr_rd_ready;
  logic                                       arr_rd_data_valid;
  logic      [     GRANULES-1:0]              arr_rd_poison;
  logic      [       LINE_W-1:0]              arr_rd_data;
  logic                                       arr_wr_valid;
  dbuf_wr_t                                   arr_wr;
  logic                                       arr_wr_ready;
  logic                                       wbb_fill_valid;
  wbb_fill_t                                  wbb_fill;
  logic                                       wbb_fill_ready;
  logic      [        BANKS-1:0]              bank_wake;
  logic      [        BANKS-1:0]              bank_clk_en;
  logic      [        BANKS-1:0]              bank_asleep;
  dbuf_wr_done_t                              dat_wr_done;

  // Egress and memory port buffer reads
  logic                                       egr_rd_valid;
  logic      [    HOME_ID_W-1:0]              egr_rd_id;
  logic                                       egr_rd_ready;
  logic                                       egr_rd_data_valid;
  logic      [     GRANULES-1:0]              egr_rd_poison;
  logic      [       LINE_W-1:0]              egr_rd_data;
  logic                                       snp_out_valid;
  snp_flit_t                                  snp_out_flit;
  logic                                       snp_out_ready;
  logic                                       mem_dbuf_rd_valid;
  logic      [    HOME_ID_W-1:0]              mem_dbuf_rd_id;
  logic                                       mem_dbuf_rd_ready;
  logic                                       mem_dbuf_rd_data_valid;
  logic      [     GRANULES-1:0]              mem_dbuf_rd_poison;
  logic      [       LINE_W-1:0]              mem_dbuf_rd_data;
  logic                                       mem_wr_valid;
  dbuf_wr_t                                   mem_wr;
  logic                                       mem_wr_ready;
  logic                                       evt_mem_read;
  logic                                       evt_mem_write;
  logic                                       mem_idle;
  logic      [   AXI_WR_TRK-1:0]              mem_wr_live;

  // Events, errors and status
  err_report_t [ErrPorts-1:0]                 err_report;
  logic      [EVENTS-1:0][EVT_INC_W-1:0]      evt_inc;
  logic                                       evt_retry;
  logic                                       evt_pcrd_grant;
  logic                                       evt_req_accept;
  logic                                       evt_snp_sent;
  logic      [    EVT_INC_W-1:0]              evt_stash_pull;
  logic      [    EVT_INC_W-1:0]              evt_stash_decline;
  logic                                       ingress_busy;
  logic                                       egress_busy;

  // ===========================================================================
  // Registers
  // ===========================================================================
  blr_regs #(
      .ERR_PORTS(ErrPorts)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_pprot_i     (apb_pprot_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .alloc_en_o      (alloc_en),
      .stash_en_o      (stash_en),
      .scrub_en_o      (scrub_en),
      .stash_part_o    (stash_part),
      .scrub_interval_o(scrub_interval),
      .gate_groups_o   (gate_groups),
      .sleep_idle_o    (sleep_idle),
      .node_map_o      (node_map),
      .part_mask_o     (part_mask),
      .part_quota_o    (part_quota),
      .init_done_i     (init_done),
      .pwr_state_i     (pwr_state),
      .maint_start_o   (maint_start),
      .maint_op_o      (maint_op),
      .maint_part_o    (maint_part),
      .maint_addr_o    (maint_addr),
      .maint_set_o     (maint_set),
      .maint_way_o     (maint_way),
      .maint_ready_i   (maint_ready),
      .maint_busy_i    (maint_busy),
      .maint_done_i    (maint_done),
      .core_run_i      (maint_run),
      .part_occ_i      (part_occ),
      .part_bw_rd_i    (part_bw_rd),
      .part_bw_wr_i    (part_bw_wr),
      .err_i           (err_report),
      .evt_inc_i       (evt_inc),
      .irq_o           (irq_o)
  );

  // A maintenance command written from the decode of OFF to the wake is held
  // in the registers and starts after the initialization sweep.
  assign maint_run = link_run && !maint_flush_req;

  // ===========================================================================
  // Power controller
  // ===========================================================================
  blr_power_ctrl u_power_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .pmu_req_i        (pmu_req_i),
      .pmu_state_i      (pmu_state_i),
      .pmu_accept_o     (pmu_accept_o),
      .pmu_deny_o       (pmu_deny_o),
      .pmu_active_o     (pmu_active_o),
      .pwr_state_o      (pwr_state),
      .gate_groups_i    (gate_groups),
      .trackers_idle_i  (tracker_idle),
      .mem_idle_i       (mem_idle),
      .link_busy_i      (ingress_busy),
      .egress_busy_i    (egress_busy),
      .maint_busy_i     (maint_busy),
      .fabric_req_i     (req_valid_i),
      .banks_busy_i     (bank_clk_en),
      .drain_req_o      (maint_drain_req),
      .drain_groups_o   (maint_drain_groups),
      .drain_done_i     (maint_drain_done),
      .flush_req_o      (maint_flush_req),
      .flush_done_i     (maint_flush_done),
      .init_req_o       (maint_init_req),
      .sw_busy_i        (maint_sw_busy),
      .link_run_o       (link_run),
      .core_clk_en_o    (core_clk_en),
      .pick_block_o     (pick_block),
      .settle_block_o   (settle_block),
      .draining_groups_o(draining_groups),
      .gated_groups_o   (gated_groups),
      .array_sleep_o    (array_sleep),
      .array_pgate_o    (array_pgate)
  );

  // Way masks
  for (genvar way = 0; way < WAYS; way++) begin : g_way_mask
    assign gated_ways[way] = gated_groups[way/(WAYS/WAY_GROUPS)];
    assign drain_ways[way] = draining_groups[way/(WAYS/WAY_GROUPS)];
  end

  assign data_group_gate = gated_groups | {WAY_GROUPS{array_pgate}};

  // ===========================================================================
  // Core clock
  // ===========================================================================
  // Everything but the power controller, the registers and the link front
  // runs on the core clock, which stops in RETENTION and OFF.
  blr_clock_gate u_core_clock_gate (
      .clk_i    (clk_i),
      .enable_i (core_clk_en),
      .test_en_i(1'b0),
      .clk_o    (core_clk)
  );

  // ===========================================================================
  // Tag and SF light sleep
  // ===========================================================================
  assign tag_activity = ingress_busy || !tracker_idle || maint_pick_valid || pick.valid;

  blr_power_sleep u_tag_sleep (
      .clk_i       (core_clk),
      .rst_ni      (rst_n),
      .sleep_idle_i(sleep_idle),
      .activity_i  (tag_activity),
      .force_i     (array_sleep),
      .sleep_o     (tag_sleep),
      .block_o     (tag_block)
  );

  assign pick_block_bank = block_bank | settle_block | {BANKS{tag_block || pick_block}};

  // ===========================================================================
  // Maintenance engine
  // ===========================================================================
  blr_maint u_maint (
      .clk_i             (core_clk),
      .rst_ni            (rst_n),
      .maint_pick_valid_o(maint_pick_valid),
      .maint_pick_o      (maint_pick),
      .maint_pick_ready_i(maint_pick_ready),
      .pass_result_i     (pass_result),
      .tracker_idle_i    (tracker_idle),
      .bi_live_i         (tracker_bi_live),
      .wbb_free_i        (wbb_free),
      .wr_live_i         (mem_wr_live),
      .init_done_o       (init_done),
      .maint_start_i     (maint_start),
      .maint_op_i        (maint_op),
      .maint_part_i      (maint_part),
      .maint_addr_i      (maint_addr),
      .maint_set_i       (maint_set),
      .maint_way_i       (maint_way),
      .maint_ready_o     (maint_ready),
      .maint_busy_o      (maint_busy),
      .maint_done_o      (maint_done),
      .sw_busy_o         (maint_sw_busy),
      .drain_req_i       (maint_drain_req),
      .drain_groups_i    (maint_drain_groups),
      .drain_done_o      (maint_drain_done),
      .flush_req_i       (maint_flush_req),
      .flush_done_o      (maint_flush_done),
      .init_req_i        (maint_init_req),
      .scrub_en_i        (scrub_en),
      .scrub_interval_i  (scrub_interval),
      .scrub_hold_i      (pick_block),
      .scrub_line_i      (scrub_line),
      .scrub_check_i     (scrub_check),
      .scrub_err_o       (err_report[ErrScrub]),
      .repair_valid_o    (scrub_repair_valid),
      .repair_addr_o     (scrub_repair_addr),
      .repair_ready_i    (scrub_repair_ready)
  );

  // ===========================================================================
  // Ingress
  // ===========================================================================
  blr_ingress u_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .node_id_i          (node_id_i),
      .init_done_i        (init_done),
      .core_on_i          (link_run),
      .node_map_i         (node_map),
      .req_valid_i        (req_valid_i),
      .req_flit_i         (req_flit_i),
      .req_crd_o          (req_crd_o),
      .rspi_valid_i       (rspi_valid_i),
      .rspi_flit_i        (rspi_flit_i),
      .rspi_crd_o         (rspi_crd_o),
      .dati_valid_i       (dati_valid_i),
      .dati_flit_i        (dati_flit_i),
      .dati_crd_o         (dati_crd_o),
      .alloc_valid_o      (alloc_valid),
      .alloc_req_o        (alloc_req),
      .alloc_ready_i      (alloc_ready),
      .free_cnt_i         (free_cnt),
      .held_cnt_o         (held_cnt),
      .trk_wait_i         (trk_wait),
      .ingress_rsp_valid_o(ingress_rsp_valid),
      .ingress_rsp_flit_o (ingress_rsp_flit),
      .ingress_rsp_ready_i(ingress_rsp_ready),
      .comp_ack_o         (comp_ack),
      .snp_rsp_o          (snp_rsp),
      .dbuf_wr_valid_o    (dat_wr_valid),
      .dbuf_wr_o          (dat_wr),
      .dbuf_wr_ready_i    (dat_wr_ready),
      .wr_data_valid_o    (wr_data_valid),
      .wr_data_id_o       (wr_data_id),
      .wr_data_cancel_o   (wr_data_cancel),
      .snp_dat_o          (snp_dat),
      .snp_dat_taken_o    (snp_dat_taken),
      .dat_check_id_o     (dat_check_id),
      .dat_check_cluster_o(dat_check_cluster),
      .dat_expected_i     (dat_expected),
      .wr_check_cb_o      (wr_check_cb),
      .wr_check_epoch_o   (wr_check_epoch),
      .wr_expected_i      (wr_expected),
      .dat_arrive_id_o    (dat_arrive_id),
      .wr_epoch_i         (wr_epoch),
      .err_o              (err_report[ErrIngress+:ING_ERR_PORTS]),
      .evt_retry_o        (evt_retry),
      .evt_pcrd_grant_o   (evt_pcrd_grant),
      .evt_req_accept_o   (evt_req_accept),
      .busy_o             (ingress_busy)
  );

  assign data_arrival.valid  = wr_data_valid;
  assign data_arrival.id     = wr_data_id;
  assign data_arrival.cancel = wr_data_cancel;

  // ===========================================================================
  // Tracker table
  // ===========================================================================
  blr_tracker_table u_tracker_table (
      .clk_i             (core_clk),
      .rst_ni            (rst_n),
      .node_id_i         (node_id_i),
      .alloc_valid_i     (alloc_valid),
      .alloc_req_i       (alloc_req),
      .alloc_ready_o     (alloc_ready),
      .alloc_id_o        (alloc_id),
      .free_cnt_o        (free_cnt),
      .held_cnt_i        (held_cnt),
      .trk_wait_o        (trk_wait),
      .dbuf_clear_o      (dbuf_clear),
      .repair_valid_i    (scrub_repair_valid),
      .repair_addr_i     (scrub_repair_addr),
      .repair_ready_o    (scrub_repair_ready),
      .block_bank_i      (pick_block_bank),
      .pick_o            (pick),
      .pick_payload_o    (pick_payload),
      .maint_pick_valid_i(maint_pick_valid),
      .maint_pick_i      (maint_pick),
      .maint_pick_ready_o(maint_pick_ready),
      .bw_set_i          (bw_set),
      .bw_mask_o         (bw_mask),
      .pass_result_i     (pass_result),
      .bi_create_i       (bi_create),
      .bi_free_o         (bi_free),
      .bi_free_idx_o     (bi_free_idx),
      .comp_ack_i        (comp_ack),
      .data_arrival_i    (data_arrival),
      .snp_done_i        (snp_done),
      .rd_done_i         (rd_done_bank),
      .wr_done_i         (wr_done_bank),
      .mem_rd_done_i     (mem_rd_done),
      .wbb_done_i        (wbb_done_q),
      .dat_check_id_i    (dat_check_id),
      .wr_check_cb_i     (wr_check_cb),
      .wr_check_epoch_i  (wr_check_epoch),
      .wr_expected_o     (wr_expected),
      .dat_arrive_id_i   (dat_arrive_id),
      .wr_epoch_o        (wr_epoch),
      .free_snp_q_i      (free_snp_q),
      .free_mem_rd_i     (|mem_rd_free),
      .free_wbb_i        (|wbb_free),
      .rsp_valid_o       (trk_rsp_valid),
      .rsp_flit_o        (trk_rsp_flit),
      .rsp_ready_i       (trk_rsp_ready),
      .dat_valid_o       (comp_data_valid),
      .dat_req_o         (comp_data_req),
      .dat_ready_i       (comp_data_ready),
      .wr_cmd_valid_o    (trk_wr_valid),
      .wr_cmd_o          (trk_wr_cmd),
      .wr_cmd_ready_i    (trk_wr_ready),
      .wbb_cmd_valid_o   (wbb_copy_valid),
      .wbb_cmd_o         (wbb_copy),
      .wbb_cmd_ready_i   (wbb_copy_ready),
      .trk_snp_valid_o   (trk_snp_valid),
      .trk_snp_req_o     (trk_snp_req),
      .trk_snp_ready_i   (trk_snp_ready),
      .ev_retire_o       (ev_retire),
      .ev_bi_create_o    (ev_bi_create),
      .idle_o            (tracker_idle),
      .bi_live_o         (tracker_bi_live),
      .err_report_o      (err_report[ErrTracker+:TRK_ERR_PORTS])
  );

  // A WBB copy is performed once the memory port has taken it: the buffer
  // line is read in that cycle. A release carries no data and is complete
  // when granted, so it gets no completion.
  always_comb begin
    wbb_done_d.valid = wbb_copy_valid && wbb_copy_ready && !wbb_copy.no_data;
    wbb_done_d.id    = wbb_copy.id;
  end

  always_ff @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_done_q <= '0;
    end else begin
      wbb_done_q <= wbb_done_d;
    end
  end

  // ===========================================================================
  // Tag pipeline and partition unit
  // ===========================================================================
  blr_tag_pipe u_tag_pipe (
      .clk_i              (core_clk),
      .rst_ni             (rst_n),
      .pick_i             (pick),
      .pick_payload_i     (pick_payload),
      .block_bank_o       (block_bank),
      .bw_set_o           (bw_set),
      .bw_mask_i          (bw_mask),
      .mem_match_valid_o  (mem_match_valid),
      .mem_match_addr_o   (mem_match_addr),
      .mem_match_i        (mem_match),
      .part_lookup_o      (part_lookup),
      .part_mask_i        (lookup_mask),
      .part_slack_i       (lookup_slack),
      .alloc_en_i         (alloc_en),
      .stash_en_i         (stash_en),
      .stash_part_i       (stash_part),
      .gated_ways_i       (gated_ways),
      .drain_ways_i       (drain_ways),
      .bankq_free_i       (bankq_free),
      .bank_drain_free_i  (bank_drain_free),
      .snp_q_free_i       (snp_q_free),
      .mem_rd_free_i      (mem_rd_free),
      .wbb_free_i         (wbb_free),
      .bi_free_i          (bi_free),
      .bi_free_idx_i      (bi_free_idx),
      .pass_result_o      (pass_result),
      .bank_cmd_valid_o   (pass_cmd_valid),
      .bank_cmd_bank_o    (pass_cmd_bank),
      .bank_cmd_o         (pass_cmd),
      .bank_drain_o       (pass_drain),
      .snp_req_o          (snp_req),
      .mem_rd_o           (mem_rd),
      .wbb_rsv_o          (wbb_rsv),
      .wbb_rsv_idx_i      (wbb_rsv_idx),
      .wbb_drain_o        (wbb_drain),
      .wbb_drain_idx_i    (wbb_drain_idx),
      .bi_create_o        (bi_create),
      .scrub_line_o       (scrub_line),
      .occ_inc_valid_o    (occ_inc_valid),
      .occ_inc_part_o     (occ_inc_part),
      .occ_dec_ways_o     (occ_dec_ways),
      .occ_dec_part_o     (occ_dec_part),
      .bw_rd_valid_o      (pass_bw_rd_valid),
      .bw_rd_part_o       (pass_bw_rd_part),
      .bw_wr_valid_o      (pass_bw_wr_valid),
      .bw_wr_part_o       (pass_bw_wr_part),
      .evt_rd_hit_o       (evt_rd_hit),
      .evt_rd_miss_o      (evt_rd_miss),
      .evt_wr_hit_o       (evt_wr_hit),
      .evt_wr_miss_o      (evt_wr_miss),
      .evt_evict_o        (evt_evict),
      .evt_bi_o           (evt_bi),
      .evt_replay_o       (evt_replay),
      .tag_err_o          (err_report[ErrTagPipe]),
      .sf_err_o           (err_report[ErrTagPipe+1]),
      .tag_sleep_i        ({BANKS{tag_sleep}}),
      .tag_pgate_i        ({BANKS{array_pgate}}),
      .sf_sleep_i         ({BANKS{tag_sleep}}),
      .sf_pgate_i         ({BANKS{array_pgate}})
  );

  blr_partition u_partition (
      .clk_i              (core_clk),
      .rst_ni             (rst_n),
      .part_mask_i        (part_mask),
      .part_quota_i       (part_quota),
      .occ_inc_valid_i    (occ_inc_valid),
      .occ_inc_part_i     (occ_inc_part),
      .occ_dec_ways_i     (occ_dec_ways),
      .occ_dec_part_i     (occ_dec_part),
      .bw_rd_valid_i      (bw_rd_valid),
      .bw_rd_part_i       (bw_rd_part),
      .bw_wr_valid_i      (bw_wr_valid),
      .bw_wr_part_i       (bw_wr_part),
      .lookup_part_i      (part_lookup),
      .lookup_mask_o      (lookup_mask),
      .lookup_slack_o     (lookup_slack),
      .occ_o              (part_occ),
      .at_quota_o         (part_at_quota),
      .bw_rd_cnt_o        (part_bw_rd),
      .bw_wr_cnt_o        (part_bw_wr)
  );

  // The data bank of a picked pass is woken in P1, four cycles before its
  // read is queued in P5.
  always_comb begin
    bank_wake = '0;
    if (pick.valid) begin
      bank_wake[bank_of(set_of(pick.addr))] = 1'b1;
    end
  end

  // ===========================================================================
  // Snoop engine
  // ===========================================================================
  blr_snoop_engine u_snoop_engine (
      .clk_i              (core_clk),
      .rst_ni             (rst_n),
      .node_id_i          (node_id_i),
      .node_map_i         (node_map),
      .snp_req_i          (snp_req),
      .snp_q_free_o       (snp_q_free),
      .free_snp_q_o       (free_snp_q),
      .trk_snp_valid_i    (trk_snp_valid),
      .trk_snp_req_i      (trk_snp_req),
      .trk_snp_ready_o    (trk_snp_ready),
      .snp_valid_o        (snp_out_valid),
      .snp_flit_o         (snp_out_flit),
      .snp_ready_i        (snp_out_ready),
      .snp_rsp_i          (snp_rsp),
      .snp_dat_i          (snp_dat),
      .snp_dat_taken_i    (snp_dat_taken),
      .dat_check_id_i     (dat_check_id),
      .dat_check_cluster_i(dat_check_cluster),
      .dat_expected_o     (dat_expected),
      .snp_done_o         (snp_done),
      .err_o              (err_report[ErrSnoop+:SNP_ERR_PORTS]),
      .evt_snp_sent_o     (evt_snp_sent),
      .evt_stash_pull_o   (evt_stash_pull),
      .evt_stash_decline_o(evt_stash_decline),
      .busy_o             (snoop_busy)
  );

  // ===========================================================================
  // Data array
  // ===========================================================================
  blr_data_array u_data_array (
      .clk_i               (core_clk),
      .rst_ni              (rst_n),
      .pass_cmd_valid_i    (pass_cmd_valid),
      .pass_cmd_bank_i     (pass_cmd_bank),
      .pass_cmd_i          (pass_cmd),
      .pass_drain_i        (pass_drain),
      .bankq_free_o        (bankq_free),
      .bank_drain_free_o   (bank_drain_free),
      .wr_cmd_valid_i      (trk_wr_valid),
      .wr_cmd_i            (trk_wr_cmd),
      .wr_cmd_ready_o      (trk_wr_ready),
      .dbuf_rd_valid_o     (arr_rd_valid),
      .dbuf_rd_id_o        (arr_rd_id),
      .dbuf_rd_ready_i     (arr_rd_ready),
      .dbuf_rd_data_valid_i(arr_rd_data_valid),
      .dbuf_rd_poison_i    (arr_rd_poison),
      .dbuf_rd_data_i      (arr_rd_data),
      .dbuf_wr_valid_o     (arr_wr_valid),
      .dbuf_wr_o           (arr_wr),
      .dbuf_wr_ready_i     (arr_wr_ready),
      .wbb_fill_valid_o    (wbb_fill_valid),
      .wbb_fill_o          (wbb_fill),
      .wbb_fill_ready_i    (wbb_fill_ready),
      .rd_done_o           (rd_done_bank),
      .wr_done_o           (wr_done_bank),
      .err_o               (err_report[ErrData]),
      .check_o             (scrub_check),
      .sleep_idle_i        (sleep_idle),
      .bank_wake_i         (bank_wake),
      .group_gate_i        (data_group_gate),
      .bank_clk_en_o       (bank_clk_en),
      .bank_asleep_o       (bank_asleep)
  );

  // ===========================================================================
  // Data buffer
  // ===========================================================================
  blr_dbuf u_dbuf (
      .clk_i              (core_clk),
      .rst_ni             (rst_n),
      .clear_i            (dbuf_clear),
      .dat_wr_valid_i     (dat_wr_valid),
      .dat_wr_i           (dat_wr),
      .dat_wr_ready_o     (dat_wr_ready),
      .dat_wr_done_o      (dat_wr_done),
      .array_wr_valid_i    (arr_wr_valid),
      .array_wr_i         (arr_wr),
      .array_wr_ready_o    (arr_wr_ready),
      .mem_wr_valid_i     (mem_wr_valid),
      .mem_wr_i           (mem_wr),
      .mem_wr_ready_o     (mem_wr_ready),
      .egress_rd_valid_i  (egr_rd_valid),
      .egress_rd_id_i     (egr_rd_id),
      .egress_rd_ready_o  (egr_rd_ready),
      .egress_rd_data_valid_o(egr_rd_data_valid),
      .egress_rd_poison_o (egr_rd_poison),
      .egress_rd_data_o   (egr_rd_data),
      .array_rd_valid_i   (arr_rd_valid),
      .array_rd_id_i      (arr_rd_id),
      .array_rd_ready_o   (arr_rd_ready),
      .array_rd_data_valid_o(arr_rd_data_valid),
      .array_rd_poison_o  (arr_rd_poison),
      .array_rd_data_o    (arr_rd_data),
      .mem_rd_valid_i     (mem_dbuf_rd_valid),
      .mem_rd_id_i        (mem_dbuf_rd_id),
      .mem_rd_ready_o     (mem_dbuf_rd_ready),
      .mem_rd_data_valid_o(mem_dbuf_rd_data_valid),
      .mem_rd_poison_o    (mem_dbuf_rd_poison),
      .mem_rd_data_o      (mem_dbuf_rd_data)
  );

  // ===========================================================================
  // Memory port
  // ===========================================================================
  blr_mem_port u_mem_port (
      .clk_i           (core_clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .match_valid_i   (mem_match_valid),
      .match_addr_i    (mem_match_addr),
      .match_o         (mem_match),
      .rd_free_o       (mem_rd_free),
      .wbb_free_o      (wbb_free),
      .mem_rd_i        (mem_rd),
      .wbb_rsv_i       (wbb_rsv),
      .wbb_rsv_idx_o   (wbb_rsv_idx),
      .wbb_drain_i     (wbb_drain),
      .wbb_drain_idx_o (wbb_drain_idx),
      .wbb_fill_valid_i(wbb_fill_valid),
      .wbb_fill_i      (wbb_fill),
      .wbb_fill_ready_o(wbb_fill_ready),
      .wbb_copy_valid_i(wbb_copy_valid),
      .wbb_copy_i      (wbb_copy),
      .wbb_copy_ready_o(wbb_copy_ready),
      .dbuf_rd_valid_o (mem_dbuf_rd_valid),
      .dbuf_rd_id_o    (mem_dbuf_rd_id),
      .dbuf_rd_ready_i (mem_dbuf_rd_ready),
      .dbuf_rd_data_i  (mem_dbuf_rd_data),
      .dbuf_rd_poison_i(mem_dbuf_rd_poison),
      .dbuf_wr_valid_o (mem_wr_valid),
      .dbuf_wr_o       (mem_wr),
      .dbuf_wr_ready_i (mem_wr_ready),
      .mem_rd_done_o   (mem_rd_done),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wuser_o   (m_axi_wuser_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_ruser_i   (m_axi_ruser_i),
      .err_o           (err_report[ErrMemPort+:MEM_ERR_PORTS]),
      .evt_mem_read_o  (evt_mem_read),
      .evt_mem_write_o (evt_mem_write),
      .idle_o          (mem_idle),
      .wr_live_o       (mem_wr_live),
      .busy_o          (mem_busy),
      .bw_rd_valid_o   (bw_rd_valid),
      .bw_rd_part_o    (bw_rd_part),
      .bw_wr_valid_o   (bw_wr_valid),
      .bw_wr_part_o    (bw_wr_part)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================
  blr_egress u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .core_on_i          (link_run),
      .snp_valid_i        (snp_out_valid),
      .snp_flit_i         (snp_out_flit),
      .snp_ready_o        (snp_out_ready),
      .ingress_rsp_valid_i(ingress_rsp_valid),
      .ingress_rsp_flit_i (ingress_rsp_flit),
      .ingress_rsp_ready_o(ingress_rsp_ready),
      .tracker_rsp_valid_i(trk_rsp_valid),
      .tracker_rsp_flit_i (trk_rsp_flit),
      .tracker_rsp_ready_o(trk_rsp_ready),
      .comp_data_valid_i  (comp_data_valid),
      .comp_data_req_i    (comp_data_req),
      .comp_data_ready_o  (comp_data_ready),
      .dbuf_rd_valid_o    (egr_rd_valid),
      .dbuf_rd_id_o       (egr_rd_id),
      .dbuf_rd_ready_i    (egr_rd_ready),
      .dbuf_rd_data_i     (egr_rd_data),
      .dbuf_rd_poison_i   (egr_rd_poison),
      .snp_valid_o        (snp_valid_o),
      .snp_flit_o         (snp_flit_o),
      .snp_crd_i          (snp_crd_i),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_flit_o         (rsp_flit_o),
      .rsp_crd_i          (rsp_crd_i),
      .dato_valid_o       (dato_valid_o),
      .dato_flit_o        (dato_flit_o),
      .dato_crd_i         (dato_crd_i),
      .busy_o             (egress_busy)
  );

  // ===========================================================================
  // Event counters
  // ===========================================================================
  always_comb begin
    evt_inc                    = '0;
    evt_inc[EVT_READ_HIT]      = EVT_INC_W'(evt_rd_hit);
    evt_inc[EVT_READ_MISS]     = EVT_INC_W'(evt_rd_miss);
    evt_inc[EVT_SNOOP]         = EVT_INC_W'(evt_snp_sent);
    evt_inc[EVT_BACK_INVAL]    = EVT_INC_W'(evt_bi);
    evt_inc[EVT_RETRY_ACK]     = EVT_INC_W'(evt_retry);
    evt_inc[EVT_LLC_EVICT]     = EVT_INC_W'(evt_evict);
    evt_inc[EVT_MEM_READ]      = EVT_INC_W'(evt_mem_read);
    evt_inc[EVT_MEM_WRITE]     = EVT_INC_W'(evt_mem_write);
    evt_inc[EVT_REQ_ACCEPT]    = EVT_INC_W'(evt_req_accept);
    evt_inc[EVT_WRITE_HIT]     = EVT_INC_W'(evt_wr_hit);
    evt_inc[EVT_WRITE_MISS]    = EVT_INC_W'(evt_wr_miss);
    evt_inc[EVT_STASH_PULL]    = evt_stash_pull;
    evt_inc[EVT_STASH_DECLINE] = evt_stash_decline;
    evt_inc[EVT_PCRD_GRANT]    = EVT_INC_W'(evt_pcrd_grant);
    evt_inc[EVT_REPLAY]        = EVT_INC_W'(evt_replay);
  end

  // ===========================================================================
  // Unused status
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_status;
  assign unused_status = ^{alloc_id, part_at_quota, ev_retire,
                           ev_bi_create, bank_asleep, dat_wr_done, egr_rd_data_valid,
                           mem_dbuf_rd_data_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // The memory port charges the bandwidth monitors when a transfer is issued.
  // The pass strobes are left unused, because a pass cannot tell whether its
  // read is served from the WBB or its WBB entry is overwritten before it
  // drains.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pass_bw;
  assign unused_pass_bw = ^{pass_bw_rd_valid, pass_bw_rd_part, pass_bw_wr_valid, pass_bw_wr_part};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `BLR_ASSERT(egress_read_aligned, $past(egr_rd_valid && egr_rd_ready, 2) == egr_rd_data_valid,
              clk_i, rst_n)
  `BLR_ASSERT(core_clock_off_idle, !core_clk_en |->
              tracker_idle && mem_idle && bank_clk_en == '0 && !pick.valid, clk_i, rst_n)
  `BLR_ASSERT(core_clock_off_link_stopped, !core_clk_en |-> !link_run && !alloc_valid, clk_i, rst_n)
  `BLR_ASSERT(core_clock_off_units_quiet, !core_clk_en |-> !snoop_busy && !mem_busy, clk_i, rst_n)
  `BLR_ASSERT(maint_start_taken, maint_start |=> maint_sw_busy, core_clk, rst_n)
  for (genvar lane = 0; lane < PASS_BANK_CMDS; lane++) begin : g_pass_cmd_check
    `BLR_ASSERT(pass_cmd_not_gated, !(pass_cmd_valid[lane] && gated_ways[pass_cmd[lane].way]),
                core_clk, rst_n)
  end
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write_cmd_check
    `BLR_ASSERT(write_cmd_not_gated, !(trk_wr_valid[bank] && gated_ways[trk_wr_cmd[bank].way]),
                core_clk, rst_n)
  end

endmodule
