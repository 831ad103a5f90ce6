// =============================================================================
// blr_slice_if.sv : testbench signals of one slice
// =============================================================================

`include "blr_assert.svh"

interface blr_slice_if
  import blr_pkg::*;
(
  input logic clk_i
);

  logic                                rst_ni;
  logic [NODE_W-1:0]                   node_id;

  // ===========================================================================
  // Fabric
  // ===========================================================================
  logic                                req_valid;
  req_flit_t                           req_flit;
  logic [REQ_LANES-1:0]                req_crd;
  logic                                snp_valid;
  snp_flit_t                           snp_flit;
  logic                                snp_crd;
  logic                                rsp_valid;
  rsp_flit_t                           rsp_flit;
  logic                                rsp_crd;
  logic [RSP_IN_LANES-1:0]             rspi_valid;
  rspi_flit_t [RSP_IN_LANES-1:0]       rspi_flit;
  logic [RSP_IN_LANES-1:0]             rspi_crd;
  logic                                dati_valid;
  dati_flit_t                          dati_flit;
  logic                                dati_crd;
  logic                                dato_valid;
  dato_flit_t                          dato_flit;
  logic                                dato_crd;

  // ===========================================================================
  // AXI4
  // ===========================================================================
  logic                                awvalid;
  logic                                awready;
  logic [AXI_ID_W-1:0]                 awid;
  logic [AXI_ADDR_W-1:0]               awaddr;
  logic [7:0]                          awlen;
  logic [2:0]                          awsize;
  logic [1:0]                          awburst;
  logic [3:0]                          awcache;
  logic [2:0]                          awprot;
  logic                                wvalid;
  logic                                wready;
  logic [AXI_DATA_W-1:0]               wdata;
  logic [AXI_STRB_W-1:0]               wstrb;
  logic                                wlast;
  logic [AXI_USER_W-1:0]               wuser;
  logic                                bvalid;
  logic                                bready;
  logic [AXI_ID_W-1:0]                 bid;
  logic [1:0]                          bresp;
  logic                                arvalid;
  logic                                arready;
  logic [AXI_ID_W-1:0]                 arid;
  logic [AXI_ADDR_W-1:0]               araddr;
  logic [7:0]                          arlen;
  logic [2:0]                          arsize;
  logic [1:0]                          arburst;
  logic [3:0]                          arcache;
  logic [2:0]                          arprot;
  logic                                rvalid;
  logic                                rready;
  logic [AXI_ID_W-1:0]                 rid;
  logic [AXI_DATA_W-1:0]               rdata;
  logic [1:0]                          rresp;
  logic                                rlast;
  logic [AXI_USER_W-1:0]               ruser;

  // ===========================================================================
  // APB4, PMU and interrupt
  // ===========================================================================
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [APB_ADDR_W-1:0]               paddr;
  logic [APB_DATA_W-1:0]               pwdata;
  logic [3:0]                          pstrb;
  logic [2:0]                          pprot;
  logic [APB_DATA_W-1:0]               prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                pmu_req;
  pwr_state_e                          pmu_state;
  logic                                pmu_accept;
  logic                                pmu_deny;
  logic                                pmu_active;
  logic                                irq;

  // ===========================================================================
  // Port assertions
  // ===========================================================================
  // AXI valids hold with stable payload until ready
  `BLR_ASSERT(a_ar_hold, arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arid))
  `BLR_ASSERT(a_aw_hold, awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awid))
  `BLR_ASSERT(a_w_hold, wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wuser))
  `BLR_ASSERT(a_ar_const, arvalid |-> arlen == 8'd0 && arsize == 3'd6 && arburst == 2'd1
                                      && arcache == 4'b0011 && arprot == 3'b000 && araddr[5:0] == 6'd0)
  `BLR_ASSERT(a_aw_const, awvalid |-> awlen == 8'd0 && awsize == 3'd6 && awburst == 2'd1
                                      && awcache == 4'b0011 && awprot == 3'b000 && awaddr[5:0] == 6'd0)
  `BLR_ASSERT(a_w_const, wvalid |-> wstrb == '1 && wlast)

  // Outbound valids never unknown
  `BLR_ASSERT_KNOWN(a_snp_valid_known, snp_valid)
  `BLR_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid)
  `BLR_ASSERT_KNOWN(a_dato_valid_known, dato_valid)
  `BLR_ASSERT_KNOWN(a_crd_known, {req_crd, rspi_crd, dati_crd})
  `BLR_ASSERT_KNOWN(a_axi_valid_known, {arvalid, awvalid, wvalid, rready, bready})
  `BLR_ASSERT_KNOWN(a_pmu_known, {pmu_accept, pmu_deny, pmu_active, irq})

  // APB: at most one wait state in a transfer started outside reset
  `BLR_ASSERT(a_apb_wait, psel && penable && !pready |=> pready)

  // PMU four-phase handshake
  `BLR_ASSERT(a_pmu_one_answer, !(pmu_accept && pmu_deny))
  `BLR_ASSERT(a_pmu_accept_hold, pmu_accept && pmu_req |=> pmu_accept || !pmu_req)
  `BLR_ASSERT(a_pmu_deny_hold, pmu_deny && pmu_req |=> pmu_deny || !pmu_req)
  `BLR_ASSERT(a_pmu_answer_needs_req, $rose(pmu_accept) || $rose(pmu_deny) |-> pmu_req)

  // Outbound flit fields
  `BLR_ASSERT(a_snp_src, snp_valid |-> snp_flit.src_id == node_id && snp_flit.txn_id < HOME_IDS)
  `BLR_ASSERT(a_rsp_src, rsp_valid |-> rsp_flit.src_id == node_id)
  `BLR_ASSERT(a_dato_src, dato_valid |-> dato_flit.src_id == node_id)

endinterface
