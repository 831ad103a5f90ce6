// =============================================================================
// blr_perf_probe.sv : per-slice stage counters for the throughput tests
// =============================================================================

// Bound into every blr_slice. Counts only while blr_test_pkg::perf_on is set,
// into the slice's row of the package counters.
module blr_perf_probe
  import blr_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           req_valid_i,
    input logic                           dato_valid_i,
    input logic                           alloc_valid_i,
    input logic                           alloc_ready_i,
    input pick_t                          pick_i,
    input pass_result_t                   pass_result_i,
    input logic         [  TRK_CNT_W-1:0] free_cnt_i,
    input logic                           comp_data_valid_i,
    input logic                           comp_data_ready_i,
    input logic                           rsp_valid_i,
    input logic                           rsp_ready_i,
    input logic                           bank_cmd_i,
    input logic         [MEM_RD_FREE_W-1:0] mem_rd_free_i,
    input logic         [  CREDIT_W-1:0]  crd_snp_i,
    input logic         [  CREDIT_W-1:0]  crd_rsp_i,
    input logic         [  CREDIT_W-1:0]  crd_dato_i,
    input logic                           crd_req_zero_i,
    input logic                           crd_rspi0_zero_i,
    input logic                           crd_rspi1_zero_i,
    input logic                           crd_dati_zero_i,
    input logic         [      BANKS-1:0][3:0] bank_count_i,
    input logic                           trk_wait_i,
    input logic         [            1:0] class_ok_i,
    input logic                           owed_i,
    input logic         [  TRK_CNT_W-1:0] held_cnt_i,
    input logic                           retry_i,
    input logic                           pcrd_grant_i,
    input logic                           snp_valid_i,
    input logic                           rspo_valid_i,
    input logic         [ BI_ENTRIES-1:0] bi_free_i,
    input logic         [RSVD_TRACKERS-1:0] ovf_valid_i,
    input logic         [RSVD_TRACKERS-1:0][TRK_W-1:0] ovf_id_i,
    input logic                           ar_fire_i,
    input logic         [  HOME_ID_W-1:0] ar_home_i,
    input logic                           r_last_fire_i,
    input logic         [  HOME_ID_W-1:0] r_home_i
);

  int slice = -1;

  initial slice = blr_tb_pkg::slice_of_path($sformatf("%m"));

  // ===========================================================================
  // Held trackers
  // ===========================================================================
  // A tracker held for a resend must stay free until the resend takes it
  always @(posedge clk_i)
    if (slice >= 0 && rst_ni === 1'b1 && blr_test_pkg::held_check_on) begin
      blr_test_pkg::held_checked[slice]++;
      if (held_cnt_i > free_cnt_i) begin
        if (blr_test_pkg::held_over[slice] == 0) blr_test_pkg::held_first_over[slice] = blr_tb_pkg::tb_cycle;
        blr_test_pkg::held_over[slice]++;
      end
    end

  // ===========================================================================
  // BI entries and overflow slots
  // ===========================================================================
  always @(posedge clk_i)
    if (slice >= 0 && rst_ni === 1'b1) begin
      blr_test_pkg::rw_bi_busy[slice] = BI_ENTRIES - $countones(bi_free_i);
      for (int k = 0; k < RSVD_TRACKERS; k++) begin
        blr_test_pkg::rw_ovf_valid[slice][k] = ovf_valid_i[k];
        blr_test_pkg::rw_ovf_id[slice][k]    = int'(ovf_id_i[k]);
      end
    end

  // ===========================================================================
  // Memory read stamps
  // ===========================================================================
  // Read by blr_perf_entry_probe when the tracker retires
  always @(posedge clk_i)
    if (slice >= 0 && rst_ni === 1'b1) begin
      if (ar_fire_i && int'(ar_home_i) < TRACKERS)
        blr_test_pkg::perf_ar_at[slice][ar_home_i] = blr_tb_pkg::tb_cycle;
      if (r_last_fire_i && int'(r_home_i) < TRACKERS)
        blr_test_pkg::perf_r_at[slice][r_home_i] = blr_tb_pkg::tb_cycle;
    end

  // ===========================================================================
  // Counters
  // ===========================================================================
  always @(posedge clk_i) begin
    if (slice >= 0 && rst_ni === 1'b1 && blr_test_pkg::perf_on) begin
      int unsigned s;
      s = unsigned'(slice);
      blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_CYCLE]++;
      if (pick_i.valid) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_PICK]++;
      if (pass_result_i.valid && !pass_result_i.replay)
        blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_PASS]++;
      if (pass_result_i.valid && pass_result_i.replay) begin
        blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_REPLAY]++;
        blr_test_pkg::perf_replay[s][pass_result_i.wake_res]++;
      end
      if (alloc_valid_i && alloc_ready_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ALLOC]++;
      if (alloc_valid_i && !alloc_ready_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ALLOC_WAIT]++;
      if (req_valid_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_REQ]++;
      if (dato_valid_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_DATO]++;
      if (comp_data_valid_i && !comp_data_ready_i)
        blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_DAT_WAIT]++;
      if (comp_data_valid_i && comp_data_ready_i)
        blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_DAT_HDR]++;
      if (rsp_valid_i && !rsp_ready_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_RSP_WAIT]++;
      if (bank_cmd_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_BANK_CMD]++;
      blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_TRK_OCC] += TRACKERS - int'(free_cnt_i);
      blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_MEM_RD_BUSY] += AXI_RD_TRK - int'(mem_rd_free_i);
      if (crd_snp_i == '0) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_SNP]++;
      if (crd_rsp_i == '0) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_RSP]++;
      if (crd_dato_i == '0) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_DATO]++;
      if (crd_req_zero_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_REQ]++;
      if (crd_rspi0_zero_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_RSPI0]++;
      if (crd_rspi1_zero_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_RSPI1]++;
      if (crd_dati_zero_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_ZERO_DATI]++;
      for (int b = 0; b < BANKS; b++) blr_test_pkg::perf_bank_q[s][b] += bank_count_i[b];
      if (trk_wait_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_TRK_WAIT]++;
      if (!class_ok_i[CLASS_NORMAL]) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_NO_ADMIT]++;
      if (owed_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_OWED]++;
      blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_HELD] += int'(held_cnt_i);
      if (retry_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_RETRY]++;
      if (pcrd_grant_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_GRANT]++;
      if (snp_valid_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_SNPO]++;
      if (rspo_valid_i) blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_RSPO]++;
      blr_test_pkg::perf_cnt[s][blr_test_pkg::PC_BI_BUSY] += BI_ENTRIES - $countones(bi_free_i);
    end
  end

endmodule
