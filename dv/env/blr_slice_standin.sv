// =============================================================================
// blr_slice_standin.sv : behavioral slice for environment bring-up
// =============================================================================

// Serves one request at a time from memory, with no LLC and no Retry. It
// shares the ports of blr_slice so that the environment can run before the RTL
// top level exists. It never stands in for the design in a listed test.
module blr_slice_standin
  import blr_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [NODE_W-1:0]             node_id_i,
  input  logic                          req_valid_i,
  input  req_flit_t                     req_flit_i,
  output logic                          req_crd_o,
  output logic                          snp_valid_o,
  output snp_flit_t                     snp_flit_o,
  input  logic                          snp_crd_i,
  output logic                          rsp_valid_o,
  output rsp_flit_t                     rsp_flit_o,
  input  logic                          rsp_crd_i,
  input  logic [RSP_IN_LANES-1:0]       rspi_valid_i,
  input  rspi_flit_t [RSP_IN_LANES-1:0] rspi_flit_i,
  output logic [RSP_IN_LANES-1:0]       rspi_crd_o,
  input  logic                          dati_valid_i,
  input  dati_flit_t                    dati_flit_i,
  output logic                          dati_crd_o,
  output logic                          dato_valid_o,
  output dato_flit_t                    dato_flit_o,
  input  logic                          dato_crd_i,
  output logic                          m_axi_awvalid_o,
  input  logic                          m_axi_awready_i,
  output logic [AXI_ID_W-1:0]           m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]         m_axi_awaddr_o,
  output logic [7:0]                    m_axi_awlen_o,
  output logic [2:0]                    m_axi_awsize_o,
  output logic [1:0]                    m_axi_awburst_o,
  output logic [3:0]                    m_axi_awcache_o,
  output logic [2:0]                    m_axi_awprot_o,
  output logic                          m_axi_wvalid_o,
  input  logic                          m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]         m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]         m_axi_wstrb_o,
  output logic                          m_axi_wlast_o,
  output logic [AXI_USER_W-1:0]         m_axi_wuser_o,
  input  logic                          m_axi_bvalid_i,
  output logic                          m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]           m_axi_bid_i,
  input  logic [1:0]                    m_axi_bresp_i,
  output logic                          m_axi_arvalid_o,
  input  logic                          m_axi_arready_i,
  output logic [AXI_ID_W-1:0]           m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]         m_axi_araddr_o,
  output logic [7:0]                    m_axi_arlen_o,
  output logic [2:0]                    m_axi_arsize_o,
  output logic [1:0]                    m_axi_arburst_o,
  output logic [3:0]                    m_axi_arcache_o,
  output logic [2:0]                    m_axi_arprot_o,
  input  logic                          m_axi_rvalid_i,
  output logic                          m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]           m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]         m_axi_rdata_i,
  input  logic [1:0]                    m_axi_rresp_i,
  input  logic                          m_axi_rlast_i,
  input  logic [AXI_USER_W-1:0]         m_axi_ruser_i,
  input  logic                          apb_psel_i,
  input  logic                          apb_penable_i,
  input  logic                          apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]         apb_paddr_i,
  input  logic [APB_DATA_W-1:0]         apb_pwdata_i,
  input  logic [3:0]                    apb_pstrb_i,
  input  logic [2:0]                    apb_pprot_i,
  output logic [APB_DATA_W-1:0]         apb_prdata_o,
  output logic                          apb_pready_o,
  output logic                          apb_pslverr_o,
  input  logic                          pmu_req_i,
  input  pwr_state_e                    pmu_state_i,
  output logic                          pmu_accept_o,
  output logic                          pmu_deny_o,
  output logic                          pmu_active_o,
  output logic                          irq_o
);

  // ===========================================================================
  // Constant outputs
  // ===========================================================================
  assign m_axi_awlen_o   = 8'd0;
  assign m_axi_awsize_o  = 3'd6;
  assign m_axi_awburst_o = 2'd1;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = 1'b1;
  assign m_axi_arlen_o   = 8'd0;
  assign m_axi_arsize_o  = 3'd6;
  assign m_axi_arburst_o = 2'd1;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_awid_o    = '0;
  assign m_axi_arid_o    = '0;
  assign m_axi_rready_o  = 1'b1;
  assign m_axi_bready_o  = 1'b1;
  assign apb_pready_o    = 1'b1;
  assign apb_pslverr_o   = 1'b0;
  assign apb_prdata_o    = (apb_paddr_i == 12'h000) ? 32'h424C_5201 : '0;
  assign pmu_accept_o    = pmu_req_i && pmu_state_i == PWR_ON;
  assign pmu_deny_o      = pmu_req_i && pmu_state_i != PWR_ON;
  assign pmu_active_o    = 1'b0;
  assign irq_o           = 1'b0;

  // ===========================================================================
  // Link state
  // ===========================================================================
  req_flit_t           req_q[$];
  rspi_flit_t          rsp_in_q[$];
  dati_flit_t          dat_in_q[$];
  snp_flit_t           snp_out_q[$];
  rsp_flit_t           rsp_out_q[$];
  dato_flit_t          dato_out_q[$];
  int                  owe_req;
  int                  owe_rsp[2];
  int                  owe_dat;
  int                  crd_snp;
  int                  crd_rsp;
  int                  crd_dato;
  int                  sweep;
  bit                  ready;

  logic [CLUSTERS-1:0] pres[line_addr_t];
  bit                  excl[line_addr_t];

  // ===========================================================================
  // Link front
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q.delete();
      rsp_in_q.delete();
      dat_in_q.delete();
      snp_out_q.delete();
      rsp_out_q.delete();
      dato_out_q.delete();
      owe_req     = 0;
      owe_rsp[0]  = 0;
      owe_rsp[1]  = 0;
      owe_dat     = 0;
      crd_snp     = 0;
      crd_rsp     = 0;
      crd_dato    = 0;
      sweep       = 0;
      ready       = 0;
      req_crd_o   <= 1'b0;
      rspi_crd_o  <= '0;
      dati_crd_o  <= 1'b0;
      snp_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      dato_valid_o <= 1'b0;
      pres.delete();
      excl.delete();
    end else begin
      if (!ready && ++sweep == 20) begin
        ready      = 1;
        owe_req    = REQ_SLOTS;
        owe_rsp[0] = RSP_IN_SLOTS;
        owe_rsp[1] = RSP_IN_SLOTS;
        owe_dat    = DAT_IN_SLOTS;
      end
      if (req_valid_i) req_q.push_back(req_flit_i);
      for (int l = 0; l < 2; l++)
        if (rspi_valid_i[l]) begin
          rsp_in_q.push_back(rspi_flit_i[l]);
          owe_rsp[l]++;
        end
      if (dati_valid_i) begin
        dat_in_q.push_back(dati_flit_i);
        owe_dat++;
      end
      if (snp_crd_i) crd_snp++;
      if (rsp_crd_i) crd_rsp++;
      if (dato_crd_i) crd_dato++;

      req_crd_o <= owe_req > 0;
      if (owe_req > 0) owe_req--;
      for (int l = 0; l < 2; l++) begin
        rspi_crd_o[l] <= owe_rsp[l] > 0;
        if (owe_rsp[l] > 0) owe_rsp[l]--;
      end
      dati_crd_o <= owe_dat > 0;
      if (owe_dat > 0) owe_dat--;

      snp_valid_o <= 1'b0;
      if (snp_out_q.size() && crd_snp > 0) begin
        snp_flit_o  <= snp_out_q.pop_front();
        snp_valid_o <= 1'b1;
        crd_snp--;
      end
      rsp_valid_o <= 1'b0;
      if (rsp_out_q.size() && crd_rsp > 0) begin
        rsp_flit_o  <= rsp_out_q.pop_front();
        rsp_valid_o <= 1'b1;
        crd_rsp--;
      end
      dato_valid_o <= 1'b0;
      if (dato_out_q.size() && crd_dato > 0) begin
        dato_flit_o  <= dato_out_q.pop_front();
        dato_valid_o <= 1'b1;
        crd_dato--;
      end
    end
  end

  // ===========================================================================
  // Home, one request at a time
  // ===========================================================================
  task automatic send_rsp(rsp_op_e op, req_flit_t r, resp_err_e err);
    rsp_flit_t f;
    f.opcode     = op;
    f.tgt_id     = r.src_id;
    f.src_id     = node_id_i;
    f.txn_id     = r.txn_id;
    f.dbid       = '0;
    f.resp_err   = err;
    f.pcrd_class = CLASS_NORMAL;
    rsp_out_q.push_back(f);
  endtask

  task automatic send_data(logic [NODE_W-1:0] tgt, logic [TXN_W-1:0] txn, line_state_e grant,
                           logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison);
    dato_flit_t f;
    f.opcode   = DATO_COMP_DATA;
    f.tgt_id   = tgt;
    f.src_id   = node_id_i;
    f.txn_id   = txn;
    f.dbid     = '0;
    f.grant    = grant;
    f.resp_err = poison != '0 ? RESP_DERR : RESP_OK;
    f.poison   = poison;
    f.data     = data;
    dato_out_q.push_back(f);
  endtask

  task automatic wait_ack();
    forever begin
      @(posedge clk_i);
      if (rsp_in_q.size()) begin
        void'(rsp_in_q.pop_front());
        return;
      end
    end
  endtask

  task automatic wait_dat(output dati_flit_t d);
    forever begin
      @(posedge clk_i);
      if (dat_in_q.size()) begin
        d = dat_in_q.pop_front();
        return;
      end
    end
  endtask

  task automatic snoop(snp_op_e op, logic [CLUSTERS-1:0] targets, line_addr_t la,
                       output bit dirty, output logic [LINE_W-1:0] data,
                       output logic [GRANULES-1:0] poison, output bit pull);
    int n = 0;
    dirty = 0;
    pull  = 0;
    for (int c = 0; c < CLUSTERS; c++)
      if (targets[c]) begin
        snp_flit_t f;
        f.opcode = op;
        f.tgt_id = NODE_W'(c);
        f.src_id = node_id_i;
        f.txn_id = '0;
        f.addr   = la;
        snp_out_q.push_back(f);
        n++;
      end
    while (n > 0) begin
      @(posedge clk_i);
      while (rsp_in_q.size()) begin
        rspi_flit_t r = rsp_in_q.pop_front();
        pull |= r.pull;
        n--;
      end
      while (dat_in_q.size()) begin
        dati_flit_t d = dat_in_q.pop_front();
        dirty  = 1;
        data   = d.data;
        poison = d.poison;
        n--;
      end
    end
  endtask

  task automatic mem_read(line_addr_t la, output logic [LINE_W-1:0] data, output logic [GRANULES-1:0] poison);
    @(posedge clk_i);
    m_axi_arvalid_o = 1'b1;
    m_axi_araddr_o  = {la, 6'd0};
    do @(posedge clk_i); while (!m_axi_arready_i);
    m_axi_arvalid_o = 1'b0;
    while (!m_axi_rvalid_i) @(posedge clk_i);
    data   = m_axi_rdata_i;
    poison = m_axi_rresp_i != 2'b00 ? '1 : m_axi_ruser_i;
    @(posedge clk_i);
  endtask

  task automatic mem_write(line_addr_t la, logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison);
    bit aw_done = 0;
    bit w_done  = 0;
    @(posedge clk_i);
    m_axi_awvalid_o = 1'b1;
    m_axi_awaddr_o  = {la, 6'd0};
    m_axi_wvalid_o  = 1'b1;
    m_axi_wdata_o   = data;
    m_axi_wuser_o   = poison;
    while (!(aw_done && w_done)) begin
      @(posedge clk_i);
      if (m_axi_awready_i) begin
        aw_done = 1;
        m_axi_awvalid_o = 1'b0;
      end
      if (m_axi_wready_i) begin
        w_done = 1;
        m_axi_wvalid_o = 1'b0;
      end
    end
    while (!m_axi_bvalid_i) @(posedge clk_i);
    @(posedge clk_i);
  endtask

  task automatic serve(req_flit_t r);
    logic [CLUSTERS-1:0] me;
    logic [CLUSTERS-1:0] others;
    logic [LINE_W-1:0]   data;
    logic [LINE_W-1:0]   sdata;
    logic [GRANULES-1:0] poison;
    logic [GRANULES-1:0] spoison;
    bit                  dirty;
    bit                  pull;
    line_addr_t          la = r.addr;
    dati_flit_t          d;
    bit                  is_cluster = r.src_id < CLUSTERS;

    if (!pres.exists(la)) begin
      pres[la] = '0;
      excl[la] = 0;
    end
    me     = is_cluster ? CLUSTERS'(1) << r.src_id[3:0] : '0;
    others = pres[la] & ~me;

    if (r.opcode > REQ_STASH_WRITE || (!is_cluster && !(r.opcode inside {REQ_WRITE_UNIQUE, REQ_STASH_WRITE}))) begin
      send_rsp(RSP_COMP, r, RESP_NDERR);
      return;
    end
    case (r.opcode)
      REQ_READ_SHARED: begin
        dirty = 0;
        if (others != '0 && excl[la]) snoop(SNP_SHARED, others, la, dirty, sdata, spoison, pull);
        if (dirty) begin
          data   = sdata;
          poison = spoison;
          mem_write(la, data, poison);
        end else mem_read(la, data, poison);
        send_data(r.src_id, r.txn_id, others != '0 ? ST_S : ST_E, data, poison);
        excl[la] = others == '0;
        pres[la] |= me;
        wait_ack();
      end
      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        dirty = 0;
        if (others != '0) snoop(SNP_UNIQUE, others, la, dirty, sdata, spoison, pull);
        if (dirty) mem_write(la, sdata, spoison);
        if (r.opcode == REQ_CLEAN_UNIQUE && (pres[la] & me) != '0) send_rsp(RSP_COMP, r, RESP_OK);
        else begin
          if (dirty) begin
            data   = sdata;
            poison = spoison;
          end else mem_read(la, data, poison);
          send_data(r.src_id, r.txn_id, ST_E, data, poison);
        end
        pres[la] = me;
        excl[la] = 1;
        wait_ack();
      end
      REQ_WRITE_BACK: begin
        send_rsp(RSP_COMP_DBID, r, RESP_OK);
        wait_dat(d);
        if (!d.cancel) mem_write(la, d.data, d.poison);
        if ((pres[la] & me) != '0) excl[la] = 0;
        pres[la] &= ~me;
      end
      REQ_EVICT: begin
        if ((pres[la] & me) != '0) excl[la] = 0;
        pres[la] &= ~me;
        send_rsp(RSP_COMP, r, RESP_OK);
      end
      default: begin
        send_rsp(RSP_DBID, r, RESP_OK);
        wait_dat(d);
        dirty = 0;
        if (pres[la] != '0) snoop(SNP_UNIQUE, pres[la], la, dirty, sdata, spoison, pull);
        if (dirty) begin
          data   = sdata;
          poison = spoison;
        end else if (d.be != '1) mem_read(la, data, poison);
        for (int i = 0; i < LINE_BYTES; i++) if (d.be[i]) data[8*i+:8] = d.data[8*i+:8];
        for (int g = 0; g < GRANULES; g++) if (&d.be[8*g+:8]) poison[g] = d.poison[g];
        mem_write(la, data, poison);
        send_rsp(RSP_COMP, r, RESP_OK);
        pres[la] = '0;
        excl[la] = 0;
        if (r.opcode == REQ_STASH_WRITE && r.stash_tgt < CLUSTERS) begin
          snoop(SNP_STASH, CLUSTERS'(1) << r.stash_tgt[3:0], la, dirty, sdata, spoison, pull);
          if (pull) begin
            send_data(r.stash_tgt, '0, ST_E, data, poison);
            pres[la] = CLUSTERS'(1) << r.stash_tgt[3:0];
            excl[la] = 1;
            wait_ack();
          end
        end
      end
    endcase
  endtask

  initial begin
    req_flit_t r;
    m_axi_arvalid_o = 1'b0;
    m_axi_awvalid_o = 1'b0;
    m_axi_wvalid_o  = 1'b0;
    forever begin
      @(posedge clk_i);
      if (rst_ni && req_q.size()) begin
        r = req_q.pop_front();
        owe_req++;
        fork
          serve(r);
          @(negedge rst_ni);
        join_any
        disable fork;
        m_axi_arvalid_o = 1'b0;
        m_axi_awvalid_o = 1'b0;
        m_axi_wvalid_o  = 1'b0;
      end
    end
  end

endmodule
