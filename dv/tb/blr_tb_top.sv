// =============================================================================
// blr_tb_top.sv : four slices on the behavioral mesh
// =============================================================================

module blr_tb_top;

  import blr_pkg::*;
  import blr_tb_pkg::*;
  import blr_test_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  blr_slice_if sif[4] (.clk_i(clk));
  virtual blr_slice_if vifs[4];

  // ===========================================================================
  // Slices
  // ===========================================================================
  for (genvar s = 0; s < 4; s++) begin : g_slice
    blr_slice u_slice (
      .clk_i           (clk),
      .rst_ni          (sif[s].rst_ni),
      .node_id_i       (sif[s].node_id),
      .req_valid_i     (sif[s].req_valid),
      .req_flit_i      (sif[s].req_flit),
      .req_crd_o       (sif[s].req_crd),
      .snp_valid_o     (sif[s].snp_valid),
      .snp_flit_o      (sif[s].snp_flit),
      .snp_crd_i       (sif[s].snp_crd),
      .rsp_valid_o     (sif[s].rsp_valid),
      .rsp_flit_o      (sif[s].rsp_flit),
      .rsp_crd_i       (sif[s].rsp_crd),
      .rspi_valid_i    (sif[s].rspi_valid),
      .rspi_flit_i     (sif[s].rspi_flit),
      .rspi_crd_o      (sif[s].rspi_crd),
      .dati_valid_i    (sif[s].dati_valid),
      .dati_flit_i     (sif[s].dati_flit),
      .dati_crd_o      (sif[s].dati_crd),
      .dato_valid_o    (sif[s].dato_valid),
      .dato_flit_o     (sif[s].dato_flit),
      .dato_crd_i      (sif[s].dato_crd),
      .m_axi_awvalid_o (sif[s].awvalid),
      .m_axi_awready_i (sif[s].awready),
      .m_axi_awid_o    (sif[s].awid),
      .m_axi_awaddr_o  (sif[s].awaddr),
      .m_axi_awlen_o   (sif[s].awlen),
      .m_axi_awsize_o  (sif[s].awsize),
      .m_axi_awburst_o (sif[s].awburst),
      .m_axi_awcache_o (sif[s].awcache),
      .m_axi_awprot_o  (sif[s].awprot),
      .m_axi_wvalid_o  (sif[s].wvalid),
      .m_axi_wready_i  (sif[s].wready),
      .m_axi_wdata_o   (sif[s].wdata),
      .m_axi_wstrb_o   (sif[s].wstrb),
      .m_axi_wlast_o   (sif[s].wlast),
      .m_axi_wuser_o   (sif[s].wuser),
      .m_axi_bvalid_i  (sif[s].bvalid),
      .m_axi_bready_o  (sif[s].bready),
      .m_axi_bid_i     (sif[s].bid),
      .m_axi_bresp_i   (sif[s].bresp),
      .m_axi_arvalid_o (sif[s].arvalid),
      .m_axi_arready_i (sif[s].arready),
      .m_axi_arid_o    (sif[s].arid),
      .m_axi_araddr_o  (sif[s].araddr),
      .m_axi_arlen_o   (sif[s].arlen),
      .m_axi_arsize_o  (sif[s].arsize),
      .m_axi_arburst_o (sif[s].arburst),
      .m_axi_arcache_o (sif[s].arcache),
      .m_axi_arprot_o  (sif[s].arprot),
      .m_axi_rvalid_i  (sif[s].rvalid),
      .m_axi_rready_o  (sif[s].rready),
      .m_axi_rid_i     (sif[s].rid),
      .m_axi_rdata_i   (sif[s].rdata),
      .m_axi_rresp_i   (sif[s].rresp),
      .m_axi_rlast_i   (sif[s].rlast),
      .m_axi_ruser_i   (sif[s].ruser),
      .apb_psel_i      (sif[s].psel),
      .apb_penable_i   (sif[s].penable),
      .apb_pwrite_i    (sif[s].pwrite),
      .apb_paddr_i     (sif[s].paddr),
      .apb_pwdata_i    (sif[s].pwdata),
      .apb_pstrb_i     (sif[s].pstrb),
      .apb_pprot_i     (sif[s].pprot),
      .apb_prdata_o    (sif[s].prdata),
      .apb_pready_o    (sif[s].pready),
      .apb_pslverr_o   (sif[s].pslverr),
      .pmu_req_i       (sif[s].pmu_req),
      .pmu_state_i     (sif[s].pmu_state),
      .pmu_accept_o    (sif[s].pmu_accept),
      .pmu_deny_o      (sif[s].pmu_deny),
      .pmu_active_o    (sif[s].pmu_active),
      .irq_o           (sif[s].irq)
    );

    // Inputs idle from time 0, and reset falls after it so that every
    // asynchronous reset sees an edge
    initial begin
      sif[s].rst_ni     = 1'b1;
      sif[s].req_valid  = 1'b0;
      sif[s].rspi_valid = '0;
      sif[s].dati_valid = 1'b0;
      sif[s].snp_crd    = 1'b0;
      sif[s].rsp_crd    = 1'b0;
      sif[s].dato_crd   = 1'b0;
      sif[s].arready    = 1'b0;
      sif[s].awready    = 1'b0;
      sif[s].wready     = 1'b0;
      sif[s].rvalid     = 1'b0;
      sif[s].bvalid     = 1'b0;
      sif[s].psel       = 1'b0;
      sif[s].penable    = 1'b0;
      sif[s].pmu_req    = 1'b0;
      sif[s].pmu_state  = PWR_ON;
      vifs[s] = sif[s];
      #1 sif[s].rst_ni = 1'b0;
    end
  end

  bind blr_ram_sp blr_ram_probe #(
    .WIDTH (WIDTH)
  ) u_tb_probe (
    .clk_i        (clk_i),
    .access_count (access_count),
    .read_count   (read_count),
    .write_count  (write_count)
  );

  bind blr_ram_sp blr_read_log #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .ADDR_W (ADDR_W)
  ) u_tb_read_log (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i)
  );

  bind blr_ram_sp blr_ram_power_probe #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_tb_power_probe (
    .free_clk_i   (blr_tb_top.clk),
    .sleep_i      (sleep_i),
    .pgate_i      (pgate_i),
    .access_count (access_count)
  );

  bind blr_data_array blr_bank_power_probe u_tb_bank_probe (
    .clk_i       (clk_i),
    .bank_clk_en (bank_clk_en_o),
    .group_gate  (group_gate_i)
  );

  // Clock gates of the snoop engine and the memory port
  bind blr_snoop_engine blr_unit_gate_probe #(
    .UNIT ("snoop engine")
  ) u_tb_gate_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .busy_i (busy_o)
  );

  bind blr_mem_port blr_unit_gate_probe #(
    .UNIT ("memory port")
  ) u_tb_gate_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .busy_i (busy_o)
  );

  // Stage counters of the throughput tests
  bind blr_slice blr_perf_probe u_tb_perf_probe (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .req_valid_i       (req_valid_i),
    .dato_valid_i      (dato_valid_o),
    .alloc_valid_i     (alloc_valid),
    .alloc_ready_i     (alloc_ready),
    .pick_i            (pick),
    .pass_result_i     (pass_result),
    .free_cnt_i        (free_cnt),
    .comp_data_valid_i (comp_data_valid),
    .comp_data_ready_i (comp_data_ready),
    .rsp_valid_i       (trk_rsp_valid),
    .rsp_ready_i       (trk_rsp_ready),
    .bank_cmd_i        (u_tag_pipe.bank_cmd_valid_o[0]),
    .mem_rd_free_i     (mem_rd_free),
    .crd_snp_i         (u_egress.u_snp_credit.count_q),
    .crd_rsp_i         (u_egress.u_rsp_credit.count_q),
    .crd_dato_i        (u_egress.u_dato_credit.count_q),
    .crd_req_zero_i    (u_ingress.u_req.g_lane[REQ_LANE_NEW].u_credit.link_q == '0),
    .crd_rspi0_zero_i  (u_ingress.g_rsp[0].u_rsp.u_credit.link_q == '0),
    .crd_rspi1_zero_i  (u_ingress.g_rsp[1].u_rsp.u_credit.link_q == '0),
    .crd_dati_zero_i   (u_ingress.u_dat.u_credit.link_q == '0),
    .bank_count_i      ({u_data_array.g_bank[3].u_bank.queue_count,
                         u_data_array.g_bank[2].u_bank.queue_count,
                         u_data_array.g_bank[1].u_bank.queue_count,
                         u_data_array.g_bank[0].u_bank.queue_count}),
    .trk_wait_i        (trk_wait),
    .class_ok_i        (u_ingress.u_req.u_retry.class_ok),
    .owed_i            (u_ingress.u_req.u_retry.owed_o),
    .held_cnt_i        (held_cnt),
    .retry_i           (evt_retry),
    .pcrd_grant_i      (evt_pcrd_grant),
    .snp_valid_i       (snp_valid_o),
    .rspo_valid_i      (rsp_valid_o),
    .bi_free_i         (u_tracker_table.bi_entry_free),
    .ovf_valid_i       (u_tracker_table.ovf_valid),
    .ovf_id_i          (u_tracker_table.ovf_id),
    .ar_fire_i         (u_mem_port.u_rd.m_axi_arvalid_o && u_mem_port.u_rd.m_axi_arready_i),
    .ar_home_i         (u_mem_port.u_rd.home_q[u_mem_port.u_rd.m_axi_arid_o]),
    .r_last_fire_i     (u_mem_port.u_rd.m_axi_rvalid_i && u_mem_port.u_rd.m_axi_rready_o &&
                        u_mem_port.u_rd.m_axi_rlast_i),
    .r_home_i          (u_mem_port.u_rd.home_q[u_mem_port.u_rd.m_axi_rid_i])
  );

  // Admission events of the Retry wait tests
  bind blr_ingress_req blr_retry_probe u_tb_retry_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_flit_i    (req_flit_i),
    .req_crd_o     (req_crd_o),
    .alloc_valid_o (alloc_valid_o),
    .alloc_req_o   (alloc_req_o),
    .alloc_ready_i (alloc_ready_i),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_flit_o    (rsp_flit_o),
    .rsp_ready_i   (rsp_ready_i),
    .free_cnt_i    (free_cnt_i),
    .held_cnt_o    (held_cnt_o),
    .trk_wait_i    (trk_wait_i)
  );

  // Snoop answers dropped in one cycle
  bind blr_snoop_collect blr_snoop_err_probe u_tb_err_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .err_i  (err_o)
  );

  bind blr_tracker_entry blr_perf_entry_probe u_tb_perf_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .state_i     (state_q),
    .sleep_res_i (sleep_res_q),
    .ack_i       (hit_i.ack)
  );

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    blr_tb_cfg cfg;
    blr_env    env;
    blr_test   test;

    cfg = new();
    cfg.read_plusargs();
    void'($urandom(cfg.seed));
    test = blr_test_pkg::make_test(cfg.test);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", cfg.test);
      $finish;
    end
    test.configure(cfg);
    cfg.read_plusargs();
    #1;
    env = new(cfg, vifs);
    test.env = env;
    test.cfg = cfg;
    env.reset_hold = 5;
    fork
      env.run();
    join_none
    test.body();
    env.report();
    blr_cover_pkg::sample(env);
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", tb_errors);
    $finish;
  end

endmodule
