// =============================================================================
// blr_mem_wr.sv : AXI write trackers and write channels
// =============================================================================

`include "blr_assert.svh"

module blr_mem_wr
  import blr_pkg::*;
#(
    parameter int unsigned QUERIES = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Drain launch from the WBB
    input  logic       launch_valid_i,
    input  line_addr_t launch_addr_i,
    output logic       launch_ready_o,

    // Line data, two cycles after the launch
    input logic                wdata_valid_i,
    input logic [  LINE_W-1:0] wdata_i,
    input logic [GRANULES-1:0] wpoison_i,

    // Lines with a write in flight
    input  line_addr_t [QUERIES-1:0]               query_addr_i,
    output logic       [QUERIES-1:0]               query_hit_o,
    output logic       [QUERIES-1:0][AXI_ID_W-1:0] query_id_o,

    // Write response taken
    output logic                b_done_o,
    output logic [AXI_ID_W-1:0] b_done_id_o,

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

    output err_report_t           err_o,
    output logic                  evt_write_o,
    output logic [AXI_WR_TRK-1:0] live_o,
    output logic                  busy_o
);

  localparam int unsigned Trackers = AXI_WR_TRK;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned WDepth = 4;
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned TrackerCountW = $clog2(Trackers + 1);
  localparam logic [2:0] SizeLine = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [2:0] ProtData = 3'b000;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          addr;
  } aw_entry_t;

  typedef struct packed {
    logic [GRANULES-1:0] poison;
    logic [LINE_W-1:0]   data;
  } w_entry_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_stage_t;

  // ===========================================================================
  // Tracker table
  // ===========================================================================
  logic       [     Trackers-1:0] valid_q;
  line_addr_t [     Trackers-1:0] addr_q;
  logic       [TrackerCountW-1:0] free_count_q;
  logic       [     Trackers-1:0] free_onehot;
  logic       [     AXI_ID_W-1:0] free_index;
  logic                           free_any;
  logic                           launch;
  logic       [     Trackers-1:0] retire_onehot;
  logic                           retire;
  logic                           active_q;

  blr_prio_enc #(
      .N(Trackers)
  ) u_free_pick (
      .in_i    (~valid_q),
      .onehot_o(free_onehot),
      .index_o (free_index),
      .valid_o (free_any)
  );

  // ===========================================================================
  // Write response stage
  // ===========================================================================
  // B is registered before use, so trackers free one cycle after the
  // handshake and every consumer sees the retirement from a flop.
  b_stage_t b_q;
  logic     b_known;
  logic     b_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_q <= '0;
    end else begin
      b_q.valid <= m_axi_bvalid_i && m_axi_bready_o;
      b_q.id    <= m_axi_bid_i;
      b_q.resp  <= m_axi_bresp_i;
    end
  end

  assign b_known = b_q.valid && ({1'b0, b_q.id} < (AXI_ID_W + 1)'(Trackers)) && valid_q[b_q.id];
  assign b_error = b_q.resp[1];
  assign retire  = b_known;

  for (genvar t = 0; t < Trackers; t++) begin : g_retire
    assign retire_onehot[t] = retire && (b_q.id == AXI_ID_W'(t));
  end

  assign b_done_o    = retire;
  assign b_done_id_o = b_q.id;

  // ===========================================================================
  // Channel queues
  // ===========================================================================
  aw_entry_t                aw_in;
  aw_entry_t                aw_out;
  logic                     aw_in_ready;
  // The queue's own ready gives its room
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [AwCountW-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  w_entry_t                 w_in;
  w_entry_t                 w_out;
  logic                     w_in_ready;
  logic      [ WCountW-1:0] w_count;
  logic                     aw_out_valid;
  logic                     w_out_valid;
  logic      [         1:0] data_due_q;
  logic      [ WCountW-1:0] w_claimed;

  assign aw_in.id   = free_index;
  assign aw_in.addr = launch_addr_i;

  blr_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AwDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (launch),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_out_valid),
      .out_ready_i(m_axi_awready_i && init_done_i),
      .out_data_o (aw_out),
      .count_o    (aw_count)
  );

  assign w_in.poison = wpoison_i;
  assign w_in.data   = wdata_i;

  blr_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(WDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wdata_valid_i),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_axi_wready_i && init_done_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  // Line data arrives two cycles after its launch, so a W slot is claimed at
  // the launch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_due_q <= '0;
    end else begin
      data_due_q <= {data_due_q[0], launch};
    end
  end

  assign w_claimed = w_count + WCountW'(data_due_q[0]) + WCountW'(data_due_q[1]);

  // ===========================================================================
  // Launch
  // ===========================================================================
  assign launch_ready_o = active_q && free_any && aw_in_ready && (w_claimed < WCountW'(WDepth));
  assign launch = launch_valid_i && launch_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      valid_q      <= '0;
      free_count_q <= TrackerCountW'(Trackers);
    end else begin
      active_q     <= 1'b1;
      valid_q      <= (valid_q | (launch ? free_onehot : '0)) & ~retire_onehot;
      free_count_q <= free_count_q - TrackerCountW'(launch) + TrackerCountW'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Trackers; t++) begin
      if (launch && free_onehot[t]) begin
        addr_q[t] <= launch_addr_i;
      end
    end
  end

  // ===========================================================================
  // Line queries
  // ===========================================================================
  // A tracker that retires in this cycle no longer counts, so a waiter never
  // misses the response that frees it.
  logic [Trackers-1:0] live;
  logic [QUERIES-1:0][Trackers-1:0] query_match;

  assign live = valid_q & ~retire_onehot;

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    for (genvar t = 0; t < Trackers; t++) begin : g_tracker
      assign query_match[q][t] = live[t] && (addr_q[t] == query_addr_i[q]);
    end

    assign query_hit_o[q] = |query_match[q];

    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(QueryOneHot, $onehot0(query_match[q]))
    /* verilator lint_on SYNCASYNCNET */

    blr_onehot_to_bin #(
        .N(Trackers)
    ) u_query_id (
        .onehot_i(query_match[q]),
        .bin_o   (query_id_o[q])
    );
  end

  // ===========================================================================
  // Errors and events
  // ===========================================================================
  err_report_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q       <= '0;
      evt_write_o <= 1'b0;
    end else begin
      err_q <= '0;
      if (b_q.valid && !b_known) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_AXI_BAD_ID;
        err_q.syndrome <= {b_q.id, b_q.resp};
      end else if (b_known && b_error) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_AXI_BRESP;
        err_q.addr     <= addr_q[b_q.id];
        err_q.set      <= set_of(addr_q[b_q.id]);
        err_q.syndrome <= {b_q.id, b_q.resp};
      end
      evt_write_o <= m_axi_awvalid_o && m_axi_awready_i;
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // AXI outputs
  // ===========================================================================
  assign m_axi_awvalid_o = aw_out_valid && init_done_i;
  assign m_axi_awid_o = aw_out.id;
  assign m_axi_awaddr_o = {aw_out.addr, OFFSET_W'(0)};
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = SizeLine;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheNormal;
  assign m_axi_awprot_o = ProtData;

  assign m_axi_wvalid_o = w_out_valid && init_done_i;
  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = 1'b1;
  assign m_axi_wuser_o = w_out.poison;

  assign m_axi_bready_o = active_q;

  assign live_o = valid_q;
  assign busy_o = (free_count_q != TrackerCountW'(Trackers)) || aw_out_valid || w_out_valid ||
      (data_due_q != '0) || b_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  function automatic logic line_in_flight(input logic [Trackers-1:0] valid,
                                          input line_addr_t [Trackers-1:0] addr,
                                          input line_addr_t line);
    for (int unsigned t = 0; t < Trackers; t++) begin
      if (valid[t] && addr[t] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [TrackerCountW-1:0] live_count;

  always_comb begin
    live_count = '0;
    for (int unsigned t = 0; t < Trackers; t++) begin
      live_count = live_count + TrackerCountW'(valid_q[t]);
    end
  end
`endif

  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(LaunchKnown, launch_valid_i)
  `BLR_ASSERT_KNOWN(BValidKnown, m_axi_bvalid_i)
  `BLR_ASSERT(OneWritePerLine, launch |-> !line_in_flight(live, addr_q, launch_addr_i))
  `BLR_ASSERT(DataFollowsLaunch, wdata_valid_i == data_due_q[1])
  `BLR_ASSERT(WQueueNeverOverflows, wdata_valid_i |-> w_in_ready)
  `BLR_ASSERT(FreeCountMatches, free_count_q == TrackerCountW'(Trackers) - live_count)
  `BLR_ASSERT(AwStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                        (m_axi_awid_o) && $stable(m_axi_awaddr_o))
  `BLR_ASSERT(WStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       (m_axi_wdata_o) && $stable(m_axi_wuser_o))
  `BLR_ASSERT(QuietBeforeInit, !init_done_i |-> !m_axi_awvalid_o && !m_axi_wvalid_o)
  `BLR_COVER(AllTrackersBusy, free_count_q == '0)
  `BLR_COVER(WriteError, b_known && b_error)
  `BLR_COVER(UnknownBid, b_q.valid && !b_known)
  /* verilator lint_on SYNCASYNCNET */

endmodule
