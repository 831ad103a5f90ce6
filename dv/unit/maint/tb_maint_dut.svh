// =============================================================================
// tb_maint_dut.svh : blr_maint instance shared by the unit testbenches
// =============================================================================

  logic                             maint_pick_valid;
  pick_t                            maint_pick;
  logic                             maint_pick_ready;
  pass_result_t                     pass_result;
  logic                             tracker_idle;
  logic [HOME_IDS-1:0]              bi_live;
  logic [WBB_ENTRIES-1:0]           wbb_free;
  logic [AXI_WR_TRK-1:0]            wr_live;
  logic                             maint_ready;
  logic                             init_done;
  logic                             maint_start;
  maint_op_e                        maint_op;
  logic         [       PART_W-1:0] maint_part;
  line_addr_t                       maint_addr;
  set_t                             maint_set;
  way_t                             maint_way;
  logic                             maint_busy;
  logic                             maint_done;
  logic                             sw_busy;
  logic                             drain_req;
  logic         [   WAY_GROUPS-1:0] drain_groups;
  logic                             drain_done;
  logic                             flush_req;
  logic                             flush_done;
  logic                             init_req;
  logic                             scrub_en;
  logic         [SCRUB_INTVL_W-1:0] scrub_interval;
  logic                             scrub_hold;
  scrub_line_t                      scrub_line;
  scrub_check_t                     scrub_check;
  err_report_t                      scrub_err;
  logic                             repair_valid;
  line_addr_t                       repair_addr;
  logic                             repair_ready;

  blr_maint u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .maint_pick_valid_o(maint_pick_valid),
      .maint_pick_o      (maint_pick),
      .maint_pick_ready_i(maint_pick_ready),
      .pass_result_i     (pass_result),
      .tracker_idle_i    (tracker_idle),
      .bi_live_i         (bi_live),
      .wbb_free_i        (wbb_free),
      .wr_live_i         (wr_live),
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
      .sw_busy_o         (sw_busy),
      .drain_req_i       (drain_req),
      .drain_groups_i    (drain_groups),
      .drain_done_o      (drain_done),
      .flush_req_i       (flush_req),
      .flush_done_o      (flush_done),
      .init_req_i        (init_req),
      .scrub_en_i        (scrub_en),
      .scrub_interval_i  (scrub_interval),
      .scrub_hold_i      (scrub_hold),
      .scrub_line_i      (scrub_line),
      .scrub_check_i     (scrub_check),
      .scrub_err_o       (scrub_err),
      .repair_valid_o    (repair_valid),
      .repair_addr_o     (repair_addr),
      .repair_ready_i    (repair_ready)
  );
