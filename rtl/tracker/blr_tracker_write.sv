// =============================================================================
// blr_tracker_write.sv : data-array write and WBB command schedulers
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_write
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  [NODES-1:0]            wr_req_i,
    input logic  [NODES-1:0]            wbb_req_i,
    input logic  [NODES-1:0]            wbb_release_i,
    input way_t  [NODES-1:0]            way_i,
    input logic  [NODES-1:0][WBB_W-1:0] wbb_idx_i,
    input line_t [NODES-1:0]            line_i,

    output logic [NODES-1:0] wr_grant_o,
    output logic [NODES-1:0] wbb_grant_o,

    // Data-array writes, one queue per bank
    output logic      [BANKS-1:0] wr_valid_o,
    output bank_cmd_t [BANKS-1:0] wr_cmd_o,
    input  logic      [BANKS-1:0] wr_ready_i,

    // WBB copy or release
    output logic      wbb_valid_o,
    output wbb_copy_t wbb_cmd_o,
    input  logic      wbb_ready_i
);

  localparam int unsigned BankDepth = 2;
  localparam int unsigned CountW = $clog2(BankDepth + 1);

  // ===========================================================================
  // Data-array writes
  // ===========================================================================
  // One arbiter serves every bank. A requester competes only while its bank's
  // output FIFO has room, so a full bank never holds up the others.
  logic      [    BANKS-1:0]             bank_room;
  logic      [    BANKS-1:0]             bank_in_ready;
  logic      [    BANKS-1:0][CountW-1:0] bank_count;
  logic      [    NODES-1:0]             wr_open;
  logic      [HOME_ID_W-1:0]             wr_index;
  logic                                  wr_fire;
  set_t                                  wr_set;
  bank_cmd_t                             wr_push;

  for (genvar k = 0; k < NODES; k++) begin : g_wr_open
    assign wr_open[k] = bank_room[bank_of(line_i[k].set)];
  end

  blr_rr_arb #(
      .N(NODES)
  ) u_wr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wr_req_i & wr_open),
      .advance_i    (1'b1),
      .grant_o      (wr_grant_o),
      .grant_index_o(wr_index),
      .grant_valid_o(wr_fire)
  );

  assign wr_set = line_i[wr_index].set;

  always_comb begin
    wr_push         = '0;
    wr_push.op      = BANK_WRITE;
    wr_push.row     = row_of(wr_set);
    wr_push.way     = way_i[wr_index];
    wr_push.id      = wr_index;
    wr_push.wbb_idx = '0;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_room[b] = bank_in_ready[b] && (bank_count[b] < CountW'(BankDepth));

    blr_fifo #(
        .WIDTH($bits(bank_cmd_t)),
        .DEPTH(BankDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_fire && (bank_of(wr_set) == bank_t'(b))),
        .in_ready_o (bank_in_ready[b]),
        .in_data_i  (wr_push),
        .out_valid_o(wr_valid_o[b]),
        .out_ready_i(wr_ready_i[b]),
        .out_data_o (wr_cmd_o[b]),
        .count_o    (bank_count[b])
    );
  end

  // ===========================================================================
  // WBB commands
  // ===========================================================================
  logic      [HOME_ID_W-1:0] wbb_index;
  logic                      wbb_fire;
  wbb_copy_t                 wbb_push;
  logic                      wbb_push_valid;

  blr_tracker_sched #(
      .N      (NODES),
      .WIDTH  ($bits(wbb_copy_t)),
      .LATENCY(0)
  ) u_wbb_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wbb_req_i),
      .grant_o      (wbb_grant_o),
      .grant_index_o(wbb_index),
      .grant_valid_o(wbb_fire),
      .push_data_i  (wbb_push),
      .push_o       (wbb_push_valid),
      .out_valid_o  (wbb_valid_o),
      .out_data_o   (wbb_cmd_o),
      .out_ready_i  (wbb_ready_i)
  );

  assign wbb_push.id      = wbb_index;
  assign wbb_push.idx     = wbb_idx_i[wbb_index];
  assign wbb_push.no_data = wbb_release_i[wbb_index];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(WrGrantHasRoom, wr_fire |-> bank_room[bank_of(wr_set)])
  `BLR_ASSERT(WbbPushWithGrant, wbb_push_valid == wbb_fire)
  `BLR_ASSERT(WbbHeld, wbb_valid_o && !wbb_ready_i |=> wbb_valid_o && $stable(wbb_cmd_o))
  /* verilator lint_on SYNCASYNCNET */

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assert
    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(WrHeld, wr_valid_o[b] && !wr_ready_i[b] |=> wr_valid_o[b] && $stable(wr_cmd_o[b]))
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
