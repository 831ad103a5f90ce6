// =============================================================================
// blr_mem_port.sv : AXI4 memory port with write-back buffer
// =============================================================================

`include "blr_assert.svh"

module blr_mem_port
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // P1 match, registered in P2
    input  logic       match_valid_i,
    input  line_addr_t match_addr_i,
    output wbb_match_t match_o,

    // Resources for P4
    output logic [MEM_RD_FREE_W-1:0] rd_free_o,
    output logic [  WBB_ENTRIES-1:0] wbb_free_o,

    // Requests from P5
    input  mem_rd_req_t                            mem_rd_i,
    input  wbb_lane_t   [WBB_LANES-1:0]            wbb_rsv_i,
    output logic        [WBB_LANES-1:0][WBB_W-1:0] wbb_rsv_idx_o,
    input  wbb_lane_t   [     WAYS-1:0]            wbb_drain_i,
    output logic        [     WAYS-1:0][WBB_W-1:0] wbb_drain_idx_o,

    // Dirty victim from the data array
    input  logic      wbb_fill_valid_i,
    input  wbb_fill_t wbb_fill_i,
    output logic      wbb_fill_ready_o,

    // Tracker line or release
    input  logic      wbb_copy_valid_i,
    input  wbb_copy_t wbb_copy_i,
    output logic      wbb_copy_ready_o,

    // Data-buffer read, data two cycles after the request
    output logic                 dbuf_rd_valid_o,
    output logic [HOME_ID_W-1:0] dbuf_rd_id_o,
    input  logic                 dbuf_rd_ready_i,
    input  logic [   LINE_W-1:0] dbuf_rd_data_i,
    input  logic [ GRANULES-1:0] dbuf_rd_poison_i,

    // Data-buffer fill and completion
    output logic         dbuf_wr_valid_o,
    output dbuf_wr_t     dbuf_wr_o,
    input  logic         dbuf_wr_ready_i,
    output mem_rd_done_t mem_rd_done_o,

    // AXI write address
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,

    // AXI write data
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic [AXI_USER_W-1:0] m_axi_wuser_o,

    // AXI write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    // AXI read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic [AXI_USER_W-1:0] m_axi_ruser_i,

    // Errors, events and power
    output err_report_t [MEM_ERR_PORTS-1:0] err_o,
    output logic                            evt_mem_read_o,
    output logic                            evt_mem_write_o,
    output logic                            idle_o,
    output logic [          AXI_WR_TRK-1:0] wr_live_o,
    output logic                            busy_o,

    // Partition bandwidth monitors
    output logic                            bw_rd_valid_o,
    output logic              [ PART_W-1:0] bw_rd_part_o,
    output logic                            bw_wr_valid_o,
    output logic              [ PART_W-1:0] bw_wr_part_o
);

  localparam int unsigned Queries = 3;
  localparam int unsigned QueryMatch = 0;
  localparam int unsigned QueryDrain = 1;
  localparam int unsigned QueryRead = 2;
  localparam int unsigned ErrRead = 0;
  localparam int unsigned ErrWrite = 1;

  // ===========================================================================
  // Internal connections
  // ===========================================================================
  line_addr_t [    Queries-1:0]               query_addr;
  logic       [    Queries-1:0]               query_hit;
  logic       [    Queries-1:0][AXI_ID_W-1:0] query_id;
  logic                                       b_done;
  logic       [   AXI_ID_W-1:0]               b_done_id;

  line_addr_t                                 read_addr;
  logic                                       read_link;
  logic       [      WBB_W-1:0]               read_idx;
  logic       [WBB_ENTRIES-1:0]               entry_pending;
  logic       [WBB_ENTRIES-1:0]               entry_ram;
  logic       [WBB_ENTRIES-1:0]               read_ref;

  logic                                       fwd_valid;
  logic       [      WBB_W-1:0]               fwd_idx;
  logic       [  HOME_ID_W-1:0]               fwd_id;
  logic                                       fwd_ready;
  logic                                       fwd_data_valid;
  logic       [  HOME_ID_W-1:0]               fwd_data_id;

  logic                                       launch_valid;
  line_addr_t                                 launch_addr;
  logic       [     PART_W-1:0]               launch_part;
  logic                                       launch_ready;
  logic                                       wdata_valid;
  logic       [     LINE_W-1:0]               rdata;
  logic       [   GRANULES-1:0]               rpoison;

  logic                                       wbb_busy;
  logic                                       rd_busy;
  logic                                       wr_busy;
  logic                                       gated_clk;

  assign query_addr[QueryMatch] = match_addr_i;

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  // The gate is open for any valid input, any queued or outstanding
  // transfer and any registered pulse that must still fall. An AXI response
  // can only arrive while its transfer is outstanding, and its valid opens
  // the gate as well, so no beat is taken while the clock is stopped. The
  // payload of an empty AXI response stage is loaded without its valid and
  // is never read, so it may go stale while the gate is off.
  logic       rsv_any;
  logic       unit_held;
  logic       request_in;
  logic       response_in;
  logic       pulse_held;

  always_comb begin
    rsv_any = 1'b0;
    for (int unsigned l = 0; l < WBB_LANES; l++) begin
      rsv_any = rsv_any || wbb_rsv_i[l].valid;
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      rsv_any = rsv_any || wbb_drain_i[w].valid;
    end
  end

  assign unit_held = wbb_busy || rd_busy || wr_busy;
  assign request_in  = match_valid_i || mem_rd_i.valid || rsv_any || wbb_fill_valid_i ||
                       wbb_copy_valid_i;
  assign response_in = m_axi_rvalid_i || m_axi_bvalid_i;
  assign pulse_held  = err_o[ErrRead].valid || err_o[ErrWrite].valid || evt_mem_read_o ||
                       evt_mem_write_o || bw_rd_valid_o || bw_wr_valid_o;

  assign busy_o = unit_held || request_in || response_in || pulse_held;

  // The gate runs for two cycles after reset, so the queues and the AXI
  // ready flags leave their reset values
  blr_clock_gate_warm #(
      .WARM_CYCLES(2)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (busy_o),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================
  blr_mem_wbb u_wbb (
      .clk_i             (gated_clk),
      .rst_ni            (rst_ni),
      .match_valid_i     (match_valid_i),
      .match_addr_i      (match_addr_i),
      .match_inflight_i  (query_hit[QueryMatch]),
      .match_o           (match_o),
      .wbb_free_o        (wbb_free_o),
      .wbb_rsv_i         (wbb_rsv_i),
      .wbb_rsv_idx_o     (wbb_rsv_idx_o),
      .wbb_drain_i       (wbb_drain_i),
      .wbb_drain_idx_o   (wbb_drain_idx_o),
      .wbb_fill_valid_i  (wbb_fill_valid_i),
      .wbb_fill_i        (wbb_fill_i),
      .wbb_fill_ready_o  (wbb_fill_ready_o),
      .wbb_copy_valid_i  (wbb_copy_valid_i),
      .wbb_copy_i        (wbb_copy_i),
      .wbb_copy_ready_o  (wbb_copy_ready_o),
      .dbuf_rd_valid_o   (dbuf_rd_valid_o),
      .dbuf_rd_id_o      (dbuf_rd_id_o),
      .dbuf_rd_ready_i   (dbuf_rd_ready_i),
      .dbuf_rd_data_i    (dbuf_rd_data_i),
      .dbuf_rd_poison_i  (dbuf_rd_poison_i),
      .read_addr_i       (read_addr),
      .read_link_o       (read_link),
      .read_idx_o        (read_idx),
      .entry_pending_o   (entry_pending),
      .entry_ram_o       (entry_ram),
      .read_ref_i        (read_ref),
      .fwd_valid_i       (fwd_valid),
      .fwd_idx_i         (fwd_idx),
      .fwd_id_i          (fwd_id),
      .fwd_ready_o       (fwd_ready),
      .fwd_data_valid_o  (fwd_data_valid),
      .fwd_data_id_o     (fwd_data_id),
      .launch_valid_o    (launch_valid),
      .launch_addr_o     (launch_addr),
      .launch_part_o     (launch_part),
      .launch_ready_i    (launch_ready),
      .wdata_valid_o     (wdata_valid),
      .rdata_o           (rdata),
      .rpoison_o         (rpoison),
      .drain_query_addr_o(query_addr[QueryDrain]),
      .drain_query_hit_i (query_hit[QueryDrain]),
      .drain_query_id_i  (query_id[QueryDrain]),
      .b_done_i          (b_done),
      .b_done_id_i       (b_done_id),
      .busy_o            (wbb_busy)
  );

  // ===========================================================================
  // Read trackers
  // ===========================================================================
  blr_mem_rd u_rd (
      .clk_i           (gated_clk),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .rd_free_o       (rd_free_o),
      .mem_rd_i        (mem_rd_i),
      .wbb_read_addr_o (read_addr),
      .wbb_read_link_i (read_link),
      .wbb_read_idx_i  (read_idx),
      .entry_pending_i (entry_pending),
      .entry_ram_i     (entry_ram),
      .read_ref_o      (read_ref),
      .fwd_valid_o     (fwd_valid),
      .fwd_idx_o       (fwd_idx),
      .fwd_id_o        (fwd_id),
      .fwd_ready_i     (fwd_ready),
      .fwd_data_valid_i(fwd_data_valid),
      .fwd_data_id_i   (fwd_data_id),
      .fwd_data_i      (rdata),
      .fwd_poison_i    (rpoison),
      .ar_query_addr_o (query_addr[QueryRead]),
      .ar_query_hit_i  (query_hit[QueryRead]),
      .ar_query_id_i   (query_id[QueryRead]),
      .b_done_i        (b_done),
      .b_done_id_i     (b_done_id),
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
      .dbuf_wr_valid_o (dbuf_wr_valid_o),
      .dbuf_wr_o       (dbuf_wr_o),
      .dbuf_wr_ready_i (dbuf_wr_ready_i),
      .mem_rd_done_o   (mem_rd_done_o),
      .err_o           (err_o[ErrRead]),
      .evt_read_o      (evt_mem_read_o),
      .bw_rd_valid_o   (bw_rd_valid_o),
      .bw_rd_part_o    (bw_rd_part_o),
      .busy_o          (rd_busy)
  );

  // ===========================================================================
  // Write trackers
  // ===========================================================================
  blr_mem_wr #(
      .QUERIES(Queries)
  ) u_wr (
      .clk_i          (gated_clk),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .launch_valid_i (launch_valid),
      .launch_addr_i  (launch_addr),
      .launch_ready_o (launch_ready),
      .wdata_valid_i  (wdata_valid),
      .wdata_i        (rdata),
      .wpoison_i      (rpoison),
      .query_addr_i   (query_addr),
      .query_hit_o    (query_hit),
      .query_id_o     (query_id),
      .b_done_o       (b_done),
      .b_done_id_o    (b_done_id),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wuser_o  (m_axi_wuser_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .err_o          (err_o[ErrWrite]),
      .evt_write_o    (evt_mem_write_o),
      .live_o         (wr_live_o),
      .busy_o         (wr_busy)
  );

  // ===========================================================================
  // Write bandwidth
  // ===========================================================================
  // A launch is the write's issue, so an entry overwritten in place before it
  // drains is charged once.
  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_wr_valid_o <= 1'b0;
      bw_wr_part_o  <= '0;
    end else begin
      bw_wr_valid_o <= launch_valid && launch_ready;
      bw_wr_part_o  <= launch_part;
    end
  end

  // ===========================================================================
  // Idle flag
  // ===========================================================================
  // The flag runs on the ungated clock, so it follows the port while the
  // gate is off.
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !(wbb_busy || rd_busy || wr_busy || mem_rd_i.valid || rsv_any);
    end
  end

  assign idle_o = idle_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `BLR_ASSERT(InitDoneDropsIdle, $fell(init_done_i) |-> $past(idle_o))
  `BLR_ASSERT(NoRequestBeforeInit, !init_done_i |-> !mem_rd_i.valid && !rsv_any)
  `BLR_ASSERT(IdleMeansEmpty, idle_o |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o)
  // An R or B beat with nothing outstanding is legal. It is dropped and
  // logged.
  `BLR_COVER(StrayReadData, m_axi_rvalid_i && !rd_busy)
  `BLR_COVER(StrayWriteResponse, m_axi_bvalid_i && !wr_busy)
  `BLR_ASSERT(GateOnForChannel, m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o |-> busy_o)
  `BLR_COVER(GateOff, !busy_o)
  `BLR_COVER(ReadAndWriteTogether, m_axi_arvalid_o && m_axi_awvalid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
