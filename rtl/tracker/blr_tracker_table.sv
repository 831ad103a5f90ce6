// =============================================================================
// blr_tracker_table.sv : tracker table top
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_table
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_id_i,

    // Allocation
    input  logic                       alloc_valid_i,
    input  alloc_req_t                 alloc_req_i,
    output logic                       alloc_ready_o,
    output logic       [    TRK_W-1:0] alloc_id_o,
    output logic       [TRK_CNT_W-1:0] free_cnt_o,
    input  logic       [TRK_CNT_W-1:0] held_cnt_i,
    output logic                       trk_wait_o,
    output id_pulse_t  [          1:0] dbuf_clear_o,

    // Scrub repair
    input  logic       repair_valid_i,
    input  line_addr_t repair_addr_i,
    output logic       repair_ready_o,

    // Pick
    input  logic     [BANKS-1:0] block_bank_i,
    output pick_t                pick_o,
    output payload_t             pick_payload_o,
    input  logic                 maint_pick_valid_i,
    input  pick_t                maint_pick_i,
    output logic                 maint_pick_ready_o,

    // Busy-way CAM
    input  set_t            bw_set_i,
    output logic [WAYS-1:0] bw_mask_o,

    // Pass outcome
    input  pass_result_t                 pass_result_i,
    input  bi_create_t                   bi_create_i,
    output logic                         bi_free_o,
    output logic         [HOME_ID_W-1:0] bi_free_idx_o,

    // Completions
    input id_pulse_t     [RSP_IN_LANES-1:0] comp_ack_i,
    input data_arrival_t                    data_arrival_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // kept_shared was already applied by the pass
    input snp_done_t                        snp_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input id_pulse_t     [       BANKS-1:0] rd_done_i,
    input id_pulse_t     [       BANKS-1:0] wr_done_i,
    input mem_rd_done_t                     mem_rd_done_i,
    input id_pulse_t                        wbb_done_i,

    // Write-data lookups of the ingress
    input  logic [          1:0][HOME_ID_W-1:0] dat_check_id_i,
    input  logic [          1:0]                wr_check_cb_i,
    input  logic [          1:0]                wr_check_epoch_i,
    output logic [          1:0]                wr_expected_o,
    input  logic [HOME_ID_W-1:0]                dat_arrive_id_i,
    output logic                                wr_epoch_o,

    // Resource free pulses
    input logic free_snp_q_i,
    input logic free_mem_rd_i,
    input logic free_wbb_i,

    // Comp, CompDBIDResp and DBIDResp
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // CompData
    output logic           dat_valid_o,
    output comp_data_req_t dat_req_o,
    input  logic           dat_ready_i,

    // Data-array writes
    output logic      [BANKS-1:0] wr_cmd_valid_o,
    output bank_cmd_t [BANKS-1:0] wr_cmd_o,
    input  logic      [BANKS-1:0] wr_cmd_ready_i,

    // WBB copy or release
    output logic      wbb_cmd_valid_o,
    output wbb_copy_t wbb_cmd_o,
    input  logic      wbb_cmd_ready_i,

    // Snoop requests
    output logic     trk_snp_valid_o,
    output snp_req_t trk_snp_req_o,
    input  logic     trk_snp_ready_i,

    // Events and errors
    output logic                            ev_retire_o,
    output logic                            ev_bi_create_o,
    output logic                            idle_o,
    output logic        [     HOME_IDS-1:0] bi_live_o,
    output err_report_t [TRK_ERR_PORTS-1:0] err_report_o
);

  // ===========================================================================
  // Entry and node vectors
  // ===========================================================================
  logic        [   TRACKERS-1:0]               trk_free;
  logic        [   TRACKERS-1:0]               trk_ready;
  logic        [   TRACKERS-1:0]               trk_evict;
  logic        [   TRACKERS-1:0]               trk_second;
  req_op_e     [   TRACKERS-1:0]               trk_op;
  logic        [   TRACKERS-1:0]               trk_wait_bi;
  logic        [   TRACKERS-1:0]               trk_expect_ack;
  logic        [   TRACKERS-1:0]               trk_expect_data;
  logic        [   TRACKERS-1:0]               trk_expect_next;
  logic        [   TRACKERS-1:0]               trk_epoch;
  logic        [   TRACKERS-1:0]               trk_epoch_next;
  logic        [   TRACKERS-1:0]               trk_back;
  logic        [   TRACKERS-1:0]               dbid_out;
  logic        [   TRACKERS-1:0]               trk_cancel;
  logic        [   TRACKERS-1:0]               trk_rsp_req;
  rsp_op_e     [   TRACKERS-1:0]               trk_rsp_op;
  logic        [   TRACKERS-1:0]               trk_dat_req;
  logic        [   TRACKERS-1:0]               trk_dat_stash;
  line_state_e [   TRACKERS-1:0]               trk_dat_state;
  logic        [   TRACKERS-1:0]               trk_dat_err;
  logic        [   TRACKERS-1:0]               trk_lent;
  logic        [   TRACKERS-1:0]               take;
  logic        [   TRACKERS-1:0]               pick_grant;
  logic        [   TRACKERS-1:0]               rsp_grant;
  logic        [   TRACKERS-1:0]               dat_grant;

  logic        [      NODES-1:0]               node_passed;
  logic        [      NODES-1:0]               node_done;
  logic        [      NODES-1:0]               node_live;
  logic        [      NODES-1:0]               node_active;
  logic        [      NODES-1:0]               node_retire;
  logic        [   TRACKERS-1:0]               trk_bi_match;
  line_t       [      NODES-1:0]               node_line;
  logic        [      NODES-1:0]               node_snp_req;
  logic        [      NODES-1:0]               node_wr_req;
  logic        [      NODES-1:0]               node_wbb_req;
  logic        [      NODES-1:0]               node_wbb_release;
  logic        [      NODES-1:0]               node_way_rsv;
  way_t        [      NODES-1:0]               node_way;
  logic        [      NODES-1:0][   WBB_W-1:0] node_wbb_idx;
  logic        [      NODES-1:0]               snp_grant;
  logic        [      NODES-1:0]               wr_grant;
  logic        [      NODES-1:0]               wbb_grant;

  logic        [ BI_ENTRIES-1:0]               bi_entry_free;
  logic        [ BI_ENTRIES-1:0][CLUSTERS-1:0] bi_presence;
  logic        [  OVF_SLOTS-1:0]               ovf_valid;
  logic        [  OVF_SLOTS-1:0][   TRK_W-1:0] ovf_id;
  logic        [  OVF_SLOTS-1:0][CLUSTERS-1:0] ovf_presence;
  line_t       [  OVF_SLOTS-1:0]               ovf_line;
  logic        [        OVF_W:0]               ovf_free_cnt;

  // ===========================================================================
  // Wake-up
  // ===========================================================================
  // A free pulse may come between the P4 decision and the replay in P5, so a
  // replay also wakes on a pulse seen in the last WAKE_WINDOW cycles. An
  // extra wake costs one more replay.
  logic        [  RES_KINDS-1:0]               wake;
  logic        [  RES_KINDS-1:0]               recent;
  logic        [WAKE_WINDOW-2:0]               snp_q_seen_q;
  logic        [WAKE_WINDOW-2:0]               mem_rd_seen_q;
  logic        [WAKE_WINDOW-2:0]               wbb_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_q_seen_q  <= '0;
      mem_rd_seen_q <= '0;
      wbb_seen_q    <= '0;
    end else begin
      snp_q_seen_q  <= (snp_q_seen_q << 1) | (WAKE_WINDOW - 1)'(free_snp_q_i);
      mem_rd_seen_q <= (mem_rd_seen_q << 1) | (WAKE_WINDOW - 1)'(free_mem_rd_i);
      wbb_seen_q    <= (wbb_seen_q << 1) | (WAKE_WINDOW - 1)'(free_wbb_i);
    end
  end

  always_comb begin
    wake               = '0;
    wake[RES_NONE]     = 1'b1;
    wake[RES_BANK_Q]   = 1'b1;
    wake[RES_SET_BUSY] = 1'b1;
    wake[RES_SNP_Q]    = free_snp_q_i;
    wake[RES_MEM_RD]   = free_mem_rd_i;
    wake[RES_WBB]      = free_wbb_i;
    wake[RES_BI]       = bi_free_o;
    wake[RES_TRACKER]  = bi_free_o;

    recent             = wake;
    recent[RES_SNP_Q]  = free_snp_q_i || (snp_q_seen_q != '0);
    recent[RES_MEM_RD] = free_mem_rd_i || (mem_rd_seen_q != '0);
    recent[RES_WBB]    = free_wbb_i || (wbb_seen_q != '0);
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  // Each completion port is decoded once into a strobe per home ID.
  logic        [    TRACKERS-1:0]            result_hit;
  logic        [       NODES-1:0]            snp_hit;
  logic        [    TRACKERS-1:0]            ack_hit;
  logic        [    TRACKERS-1:0]            data_hit;
  logic        [    TRACKERS-1:0]            mem_hit;
  logic        [    TRACKERS-1:0]            rd_hit;
  logic        [       NODES-1:0]            wr_hit;
  logic        [       NODES-1:0]            wbb_hit;
  logic        [       NODES-1:0]            create_hit;
  event_info_t                               info;

  logic        [RSP_IN_LANES-1:0][NODES-1:0] ack_lane;
  logic        [       BANKS-1:0][NODES-1:0] rd_bank;
  logic        [       BANKS-1:0][NODES-1:0] wr_bank;

  blr_tracker_id_decode #(
      .N(TRACKERS)
  ) u_result_decode (
      .valid_i (pass_result_i.valid),
      .id_i    (pass_result_i.id),
      .onehot_o(result_hit)
  );

  blr_tracker_id_decode u_snp_decode (
      .valid_i (snp_done_i.valid),
      .id_i    (snp_done_i.id),
      .onehot_o(snp_hit)
  );

  blr_tracker_id_decode #(
      .N(TRACKERS)
  ) u_data_decode (
      .valid_i (data_arrival_i.valid),
      .id_i    (data_arrival_i.id),
      .onehot_o(data_hit)
  );

  blr_tracker_id_decode #(
      .N(TRACKERS)
  ) u_mem_decode (
      .valid_i (mem_rd_done_i.valid),
      .id_i    (mem_rd_done_i.id),
      .onehot_o(mem_hit)
  );

  blr_tracker_id_decode u_wbb_decode (
      .valid_i (wbb_done_i.valid),
      .id_i    (wbb_done_i.id),
      .onehot_o(wbb_hit)
  );

  blr_tracker_id_decode u_create_decode (
      .valid_i (bi_create_i.valid),
      .id_i    (bi_create_i.id),
      .onehot_o(create_hit)
  );

  for (genvar lane = 0; lane < RSP_IN_LANES; lane++) begin : g_ack_decode
    blr_tracker_id_decode u_decode (
        .valid_i (comp_ack_i[lane].valid),
        .id_i    (comp_ack_i[lane].id),
        .onehot_o(ack_lane[lane])
    );
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_decode
    blr_tracker_id_decode u_rd_decode (
        .valid_i (rd_done_i[bank].valid),
        .id_i    (rd_done_i[bank].id),
        .onehot_o(rd_bank[bank])
    );

    blr_tracker_id_decode u_wr_decode (
        .valid_i (wr_done_i[bank].valid),
        .id_i    (wr_done_i[bank].id),
        .onehot_o(wr_bank[bank])
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // BI entries never make a pass, take data or CompAck, or read the array
  logic [NODES-1:0] ack_all;
  logic [NODES-1:0] rd_all;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ack_all = '0;
    for (int lane = 0; lane < RSP_IN_LANES; lane++) begin
      ack_all |= ack_lane[lane];
    end
    rd_all = '0;
    wr_hit = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      rd_all |= rd_bank[bank];
      wr_hit |= wr_bank[bank];
    end
  end

  assign ack_hit = ack_all[TRACKERS-1:0];
  assign rd_hit  = rd_all[TRACKERS-1:0];

  always_comb begin
    info.pass_wake   = recent[pass_result_i.wake_res];
    info.snp_dirty   = snp_done_i.dirty;
    info.snp_pull    = snp_done_i.pull;
    info.data_cancel = data_arrival_i.cancel;
    info.mem_err     = mem_rd_done_i.err;
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================
  logic                   trk_wait_q;
  logic                   trk_wait_d;
  logic                   join_valid;
  logic       [TRK_W-1:0] join_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // Class and held are the ingress's; the trackers derive the class from the
  // opcode
  alloc_req_t             join_req;
  /* verilator lint_on UNUSEDSIGNAL */
  payload_t               join_payload;

  blr_tracker_alloc u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_req_i    (alloc_req_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_id_o     (alloc_id_o),
      .held_cnt_i     (held_cnt_i),
      .free_cnt_o     (free_cnt_o),
      .trk_wait_i     (trk_wait_q),
      .trk_wait_next_i(trk_wait_d),
      .repair_valid_i (repair_valid_i),
      .repair_addr_i  (repair_addr_i),
      .repair_ready_o (repair_ready_o),
      .free_i         (trk_free),
      .retire_i       (node_retire[TRACKERS-1:0]),
      .take_o         (take),
      .join_valid_o   (join_valid),
      .join_id_o      (join_id),
      .join_req_o     (join_req),
      .bi_entry_free_i(bi_entry_free),
      .ovf_free_cnt_i (ovf_free_cnt),
      .bi_create_i    (bi_create_i),
      .bi_free_o      (bi_free_o),
      .bi_free_idx_o  (bi_free_idx_o)
  );

  always_comb begin
    join_payload.src_id         = join_req.flit.src_id;
    join_payload.src_is_cluster = join_req.src_is_cluster;
    join_payload.src_cluster    = join_req.src_cluster;
    join_payload.txn_id         = join_req.flit.txn_id;
    join_payload.part_id        = join_req.flit.part_id;
    join_payload.stash_tgt      = join_req.flit.stash_tgt;
    join_payload.tgt_is_cluster = join_req.tgt_is_cluster;
    join_payload.tgt_cluster    = join_req.tgt_cluster;
    join_payload.partial        = join_req.flit.partial;
    join_payload.data_cancel    = 1'b0;
  end

  // ===========================================================================
  // Hazard CAM and chains
  // ===========================================================================
  blr_tracker_chain u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .join_valid_i(join_valid),
      .join_id_i   (join_id),
      .join_line_i (line_of(join_req.flit.addr)),
      .bi_valid_i  (bi_create_i.valid),
      .bi_id_i     (bi_create_i.id),
      .bi_line_i   (line_of(bi_create_i.addr)),
      .passed_i    (node_passed),
      .done_i      (node_done),
      .live_o      (node_live),
      .active_o    (node_active),
      .retire_o    (node_retire),
      .bi_match_o  (trk_bi_match),
      .line_o      (node_line)
  );

  // ===========================================================================
  // Trackers
  // ===========================================================================
  for (genvar k = 0; k < TRACKERS; k++) begin : g_trk
    node_hit_t hit;

    assign hit.result   = result_hit[k];
    assign hit.snp_done = snp_hit[k];
    assign hit.ack      = ack_hit[k];
    assign hit.data     = data_hit[k];
    assign hit.mem_done = mem_hit[k];
    assign hit.rd_done  = rd_hit[k];
    assign hit.wr_done  = wr_hit[k];
    assign hit.wbb_done = wbb_hit[k];

    blr_tracker_entry u_entry (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .take_i            (take[k]),
        .join_i            (join_valid && (join_id == TRK_W'(k))),
        .join_op_i         (join_req.flit.opcode),
        .lend_i            (create_hit[k]),
        .bi_create_i       (bi_create_i),
        .active_i          (node_active[k]),
        .retire_i          (node_retire[k]),
        .hit_i             (hit),
        .info_i            (info),
        .pass_i            (pass_result_i),
        .wake_i            (wake),
        .pick_i            (pick_grant[k]),
        .rsp_grant_i       (rsp_grant[k]),
        .dat_grant_i       (dat_grant[k]),
        .snp_grant_i       (snp_grant[k]),
        .wr_grant_i        (wr_grant[k]),
        .wbb_grant_i       (wbb_grant[k]),
        .dbid_out_i        (dbid_out[k]),
        .free_o            (trk_free[k]),
        .ready_o           (trk_ready[k]),
        .evict_class_o     (trk_evict[k]),
        .second_o          (trk_second[k]),
        .op_o              (trk_op[k]),
        .passed_o          (node_passed[k]),
        .done_o            (node_done[k]),
        .wait_bi_o         (trk_wait_bi[k]),
        .expect_ack_o      (trk_expect_ack[k]),
        .expect_data_o     (trk_expect_data[k]),
        .expect_data_next_o(trk_expect_next[k]),
        .epoch_o           (trk_epoch[k]),
        .epoch_next_o      (trk_epoch_next[k]),
        .cancel_o          (trk_cancel[k]),
        .rsp_req_o         (trk_rsp_req[k]),
        .rsp_op_o          (trk_rsp_op[k]),
        .dat_req_o         (trk_dat_req[k]),
        .dat_stash_o       (trk_dat_stash[k]),
        .dat_grant_o       (trk_dat_state[k]),
        .dat_err_o         (trk_dat_err[k]),
        .snp_req_o         (node_snp_req[k]),
        .snp_bi_o          (trk_lent[k]),
        .wr_req_o          (node_wr_req[k]),
        .wbb_req_o         (node_wbb_req[k]),
        .wbb_release_o     (node_wbb_release[k]),
        .way_rsv_o         (node_way_rsv[k]),
        .way_o             (node_way[k]),
        .wbb_idx_o         (node_wbb_idx[k])
    );
  end

  // ===========================================================================
  // BI table
  // ===========================================================================
  assign node_passed[NODES-1:TRACKERS] = '1;

  blr_tracker_bi_table u_bi_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bi_create_i   (bi_create_i),
      .create_i      (create_hit[NODES-1:TRACKERS]),
      .snp_done_i    (snp_hit[NODES-1:TRACKERS]),
      .snp_dirty_i   (snp_done_i.dirty),
      .wr_done_i     (wr_hit[NODES-1:TRACKERS]),
      .wbb_done_i    (wbb_hit[NODES-1:TRACKERS]),
      .active_i      (node_active[NODES-1:TRACKERS]),
      .retire_i      (node_retire[NODES-1:TRACKERS]),
      .trk_retire_i  (node_retire[TRACKERS-1:0]),
      .snp_grant_i   (snp_grant[NODES-1:TRACKERS]),
      .wr_grant_i    (wr_grant[NODES-1:TRACKERS]),
      .wbb_grant_i   (wbb_grant[NODES-1:TRACKERS]),
      .free_o        (bi_entry_free),
      .done_o        (node_done[NODES-1:TRACKERS]),
      .snp_req_o     (node_snp_req[NODES-1:TRACKERS]),
      .presence_o    (bi_presence),
      .wr_req_o      (node_wr_req[NODES-1:TRACKERS]),
      .wbb_req_o     (node_wbb_req[NODES-1:TRACKERS]),
      .wbb_release_o (node_wbb_release[NODES-1:TRACKERS]),
      .way_rsv_o     (node_way_rsv[NODES-1:TRACKERS]),
      .way_o         (node_way[NODES-1:TRACKERS]),
      .wbb_idx_o     (node_wbb_idx[NODES-1:TRACKERS]),
      .ovf_valid_o   (ovf_valid),
      .ovf_id_o      (ovf_id),
      .ovf_presence_o(ovf_presence),
      .ovf_line_o    (ovf_line),
      .ovf_free_cnt_o(ovf_free_cnt)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================
  blr_tracker_pick u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (trk_ready),
      .evict_i      (trk_evict),
      .second_i     (trk_second),
      .op_i         (trk_op),
      .line_i       (node_line[TRACKERS-1:0]),
      .cancel_i     (trk_cancel),
      .block_bank_i (block_bank_i),
      .maint_valid_i(maint_pick_valid_i),
      .maint_pick_i (maint_pick_i),
      .maint_ready_o(maint_pick_ready_o),
      .bi_match_i   (trk_bi_match),
      .pay_we_i     (join_valid),
      .pay_waddr_i  (join_id),
      .pay_wdata_i  (join_payload),
      .grant_o      (pick_grant),
      .pick_o       (pick_o),
      .payload_o    (pick_payload_o)
  );

  // ===========================================================================
  // Busy-way CAM
  // ===========================================================================
  blr_tracker_busy_way u_busy_way (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rsv_i    (node_way_rsv),
      .way_i    (node_way),
      .line_i   (node_line),
      .bw_set_i (bw_set_i),
      .bw_mask_o(bw_mask_o)
  );

  // ===========================================================================
  // Responses and snoop requests
  // ===========================================================================
  blr_tracker_resp u_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .pay_we_i      (join_valid),
      .pay_waddr_i   (join_id),
      .pay_wdata_i   (join_payload),
      .pay_addr_i    (join_req.flit.addr),
      .rsp_req_i     (trk_rsp_req),
      .rsp_op_i      (trk_rsp_op),
      .rsp_grant_o   (rsp_grant),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_flit_o    (rsp_flit_o),
      .rsp_ready_i   (rsp_ready_i),
      .dat_req_i     (trk_dat_req),
      .dat_stash_i   (trk_dat_stash),
      .dat_state_i   (trk_dat_state),
      .dat_err_i     (trk_dat_err),
      .dat_grant_o   (dat_grant),
      .dat_valid_o   (dat_valid_o),
      .dat_req_o     (dat_req_o),
      .dat_ready_i   (dat_ready_i),
      .snp_req_i     (node_snp_req),
      .snp_lent_i    (trk_lent),
      .bi_presence_i (bi_presence),
      .bi_line_i     (node_line[NODES-1:TRACKERS]),
      .ovf_valid_i   (ovf_valid),
      .ovf_id_i      (ovf_id),
      .ovf_presence_i(ovf_presence),
      .ovf_line_i    (ovf_line),
      .snp_grant_o   (snp_grant),
      .snp_valid_o   (trk_snp_valid_o),
      .snp_req_o     (trk_snp_req_o),
      .snp_ready_i   (trk_snp_ready_i)
  );

  // ===========================================================================
  // Data writes and WBB commands
  // ===========================================================================
  blr_tracker_write u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_req_i     (node_wr_req),
      .wbb_req_i    (node_wbb_req),
      .wbb_release_i(node_wbb_release),
      .way_i        (node_way),
      .wbb_idx_i    (node_wbb_idx),
      .line_i       (node_line),
      .wr_grant_o   (wr_grant),
      .wbb_grant_o  (wbb_grant),
      .wr_valid_o   (wr_cmd_valid_o),
      .wr_cmd_o     (wr_cmd_o),
      .wr_ready_i   (wr_cmd_ready_i),
      .wbb_valid_o  (wbb_cmd_valid_o),
      .wbb_cmd_o    (wbb_cmd_o),
      .wbb_ready_i  (wbb_cmd_ready_i)
  );

  // ===========================================================================
  // Write-data lookups
  // ===========================================================================
  // A DBIDResp or CompDBIDResp leaves in the cycle after the egress takes it,
  // and its tracker learns of it in that cycle.
  logic                 dbid_out_q;
  logic [HOME_ID_W-1:0] dbid_out_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbid_out_q    <= 1'b0;
      dbid_out_id_q <= '0;
    end else begin
      dbid_out_q    <= rsp_valid_o && rsp_ready_i &&
          (rsp_flit_o.opcode inside {RSP_DBID, RSP_COMP_DBID});
      dbid_out_id_q <= rsp_flit_o.dbid;
    end
  end

  blr_tracker_id_decode #(
      .N(TRACKERS)
  ) u_dbid_out_decode (
      .valid_i (dbid_out_q),
      .id_i    (dbid_out_id_q),
      .onehot_o(dbid_out)
  );

  // Each answer says whether the home ID expects the asked flit after this
  // edge: data is due, CBWriteData for a WriteBack and WriteData otherwise,
  // and no DBIDResp or CompDBIDResp has left since the flit arrived. The
  // ingress learns the epoch of a flit as it arrives, from the registered
  // epoch, so a flit that arrives in the cycle of a departure counts as older.
  for (genvar k = 0; k < TRACKERS; k++) begin : g_back
    assign trk_back[k] = trk_op[k] == REQ_WRITE_BACK;
  end

  // Flag of a home ID, clear for an ID at or above TRACKERS
  function automatic logic id_flag(input logic [TRACKERS-1:0] flags,
                                   input logic [HOME_ID_W-1:0] id);
    return (id < HOME_ID_W'(TRACKERS)) && flags[id[TRK_W-1:0]];
  endfunction

  always_comb begin
    for (int unsigned check = 0; check < 2; check++) begin
      wr_expected_o[check] = id_flag(trk_expect_next, dat_check_id_i[check]) &&
          (id_flag(trk_epoch_next, dat_check_id_i[check]) == wr_check_epoch_i[check]) &&
          (id_flag(trk_back, dat_check_id_i[check]) == wr_check_cb_i[check]);
    end
  end

  assign wr_epoch_o = id_flag(trk_epoch, dat_arrive_id_i);

  // ===========================================================================
  // Unexpected responses
  // ===========================================================================
  // The home ID goes in the syndrome field. The line address is not looked
  // up, because the ID may not be live.
  err_report_t [TRK_ERR_PORTS-1:0] err_d;
  err_report_t [TRK_ERR_PORTS-1:0] err_q;
  logic        [ RSP_IN_LANES-1:0] ack_bad;

  always_comb begin
    for (int lane = 0; lane < RSP_IN_LANES; lane++) begin
      ack_bad[lane] = comp_ack_i[lane].valid && !id_flag(trk_expect_ack, comp_ack_i[lane].id);
      for (int other = 0; other < lane; other++) begin
        if (comp_ack_i[other].valid && comp_ack_i[other].id == comp_ack_i[lane].id) begin
          ack_bad[lane] = comp_ack_i[lane].valid;
        end
      end
    end

    err_d = '0;
    for (int lane = 0; lane < RSP_IN_LANES; lane++) begin
      err_d[lane].valid    = ack_bad[lane];
      err_d[lane].etype    = ERR_BAD_RSP;
      err_d[lane].syndrome = 8'(comp_ack_i[lane].id);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_report_o = err_q;

  // ===========================================================================
  // Status outputs
  // ===========================================================================
  logic      retire_q;
  logic      bi_create_q;
  logic      idle_d;
  logic      idle_q;
  id_pulse_t bi_clear_q;

  // A pass that waits while all overflow slots are live needs a BI to retire,
  // not a tracker, so it leaves admission and PCrdGrant running.
  assign trk_wait_d = (|trk_wait_bi) && (bi_entry_free == '0) && (ovf_free_cnt != '0);

  assign idle_d = (&trk_free) && (&bi_entry_free) && !alloc_valid_i && !repair_valid_i &&
      !bi_create_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_wait_q  <= 1'b0;
      retire_q    <= 1'b0;
      bi_create_q <= 1'b0;
      idle_q      <= 1'b0;
      bi_clear_q  <= '0;
    end else begin
      trk_wait_q       <= trk_wait_d;
      retire_q         <= |node_retire;
      bi_create_q      <= bi_create_i.valid;
      idle_q           <= idle_d;
      bi_clear_q.valid <= bi_create_i.valid;
      bi_clear_q.id    <= bi_create_i.id;
    end
  end

  assign trk_wait_o            = trk_wait_q;
  assign ev_retire_o           = retire_q;
  assign ev_bi_create_o        = bi_create_q;
  assign idle_o                = idle_q;
  assign bi_live_o             = {~bi_entry_free, trk_lent & ~trk_free};
  assign dbuf_clear_o[0].valid = join_valid;
  assign dbuf_clear_o[0].id    = HOME_ID_W'(join_id);
  assign dbuf_clear_o[1]       = bi_clear_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(RspStable, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_flit_o))
  `BLR_ASSERT(DatStable, dat_valid_o && !dat_ready_i |=> dat_valid_o && $stable(dat_req_o))
  `BLR_ASSERT(SnpStable, trk_snp_valid_o && !trk_snp_ready_i |=> trk_snp_valid_o && $stable
                         (trk_snp_req_o))
  `BLR_ASSERT(WbbStable, wbb_cmd_valid_o && !wbb_cmd_ready_i |=> wbb_cmd_valid_o && $stable
                         (wbb_cmd_o))
  `BLR_ASSERT(AllocStable, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable(alloc_req_i
                                                                                           ))
  `BLR_ASSERT(RepairStable, repair_valid_i && !repair_ready_o |=> repair_valid_i && $stable
                            (repair_addr_i))
  `BLR_ASSERT(RepairJoinsAsFix, join_valid && join_req.flit.opcode == REQ_SCRUB_FIX |-> $past
                                (repair_valid_i && repair_ready_o))
  `BLR_ASSERT(MaintStable,
              maint_pick_valid_i && !maint_pick_ready_o |=> maint_pick_valid_i && $stable
              (maint_pick_i))
  `BLR_ASSERT(NoAllocToLive, join_valid |-> !node_live[join_id])
  `BLR_ASSERT(PickIsReady, (pick_grant & ~trk_ready) == '0)
  `BLR_ASSERT(RspGrantRequested, (rsp_grant & ~trk_rsp_req) == '0)
  `BLR_ASSERT(DatGrantRequested, (dat_grant & ~trk_dat_req) == '0)
  `BLR_ASSERT(SnpGrantRequested, (snp_grant & ~node_snp_req) == '0)
  `BLR_ASSERT(WrGrantRequested, (wr_grant & ~node_wr_req) == '0)
  `BLR_ASSERT(WbbGrantRequested, (wbb_grant & ~node_wbb_req) == '0)
  `BLR_ASSERT(TakeOnlyFree, (take & ~trk_free) == '0)
  // Held trackers never lent, counting a lend in this cycle
  `BLR_ASSERT(HeldTrackersFree,
              free_cnt_o >= held_cnt_i + TRK_CNT_W'(bi_create_i.valid &&
                                                    bi_create_i.id < HOME_ID_W'(TRACKERS)))
  `BLR_ASSERT(RetireOnlyDone, (node_retire & ~node_done) == '0)
  // The ingress drops write data that its lookups did not expect
  `BLR_ASSERT(DataExpected, data_arrival_i.valid |-> id_flag(trk_expect_data, data_arrival_i.id))
  `BLR_ASSERT(CancelOnlyWriteBack,
              data_arrival_i.valid && data_arrival_i.cancel |-> id_flag(trk_back, data_arrival_i.id))
  `BLR_ASSERT_KNOWN(PickKnown, pick_o.valid)
  `BLR_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `BLR_ASSERT_KNOWN(DatValidKnown, dat_valid_o)
  `BLR_ASSERT_KNOWN(SnpValidKnown, trk_snp_valid_o)
  `BLR_ASSERT_KNOWN(WbbValidKnown, wbb_cmd_valid_o)
  `BLR_ASSERT_KNOWN(WrValidKnown, wr_cmd_valid_o)
  /* verilator lint_on SYNCASYNCNET */

  // Each lookup of the previous edge matches the table
  for (genvar check = 0; check < 2; check++) begin : g_lookup_check
    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(LookupMatchesTable,
                $past(wr_expected_o[check]) == (id_flag(trk_expect_data, $past(dat_check_id_i[check])) &&
                id_flag(trk_epoch, $past(dat_check_id_i[check])) == $past(wr_check_epoch_i[check]) &&
                id_flag(trk_back, $past(dat_check_id_i[check])) == $past(wr_check_cb_i[check])))
    /* verilator lint_on SYNCASYNCNET */
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_assert
    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(
        WrStable,
        wr_cmd_valid_o[b] && !wr_cmd_ready_i[b] |=> wr_cmd_valid_o[b] && $stable(wr_cmd_o[b]))
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
