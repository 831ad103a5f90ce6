// =============================================================================
// blr_tracker_resp.sv : response, CompData and snoop request schedulers
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_resp
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_id_i,

    // Payload copies written at allocation
    input logic                   pay_we_i,
    input logic       [TRK_W-1:0] pay_waddr_i,
    input payload_t               pay_wdata_i,
    input line_addr_t             pay_addr_i,

    // Comp, CompDBIDResp and DBIDResp
    input  logic      [TRACKERS-1:0] rsp_req_i,
    input  rsp_op_e   [TRACKERS-1:0] rsp_op_i,
    output logic      [TRACKERS-1:0] rsp_grant_o,
    output logic                     rsp_valid_o,
    output rsp_flit_t                rsp_flit_o,
    input  logic                     rsp_ready_i,

    // CompData
    input  logic           [TRACKERS-1:0] dat_req_i,
    input  logic           [TRACKERS-1:0] dat_stash_i,
    input  line_state_e    [TRACKERS-1:0] dat_state_i,
    input  logic           [TRACKERS-1:0] dat_err_i,
    output logic           [TRACKERS-1:0] dat_grant_o,
    output logic                          dat_valid_o,
    output comp_data_req_t                dat_req_o,
    input  logic                          dat_ready_i,

    // SnpUnique of a BI and SnpStash of a StashWrite
    input  logic     [     NODES-1:0]               snp_req_i,
    input  logic     [  TRACKERS-1:0]               snp_lent_i,
    input  logic     [BI_ENTRIES-1:0][CLUSTERS-1:0] bi_presence_i,
    input  line_t    [BI_ENTRIES-1:0]               bi_line_i,
    input  logic     [ OVF_SLOTS-1:0]               ovf_valid_i,
    input  logic     [ OVF_SLOTS-1:0][   TRK_W-1:0] ovf_id_i,
    input  logic     [ OVF_SLOTS-1:0][CLUSTERS-1:0] ovf_presence_i,
    input  line_t    [ OVF_SLOTS-1:0]               ovf_line_i,
    output logic     [     NODES-1:0]               snp_grant_o,
    output logic                                    snp_valid_o,
    output snp_req_t                                snp_req_o,
    input  logic                                    snp_ready_i
);

  localparam int unsigned Latency = 2;

  typedef struct packed {
    logic [CLUSTER_W-1:0] tgt_cluster;
    line_addr_t           addr;
  } stash_row_t;

  typedef struct packed {
    logic        stash;
    logic        err;
    line_state_e grant;
  } dat_side_t;

  // ===========================================================================
  // Comp, CompDBIDResp and DBIDResp
  // ===========================================================================
  logic      [  TRK_W-1:0]            rsp_index;
  logic                               rsp_fire;
  logic      [Latency-1:0][TRK_W-1:0] rsp_index_q;
  rsp_op_e   [Latency-1:0]            rsp_op_q;
  rsp_flit_t                          rsp_push;
  logic                               rsp_push_valid;

  blr_tracker_sched #(
      .N      (TRACKERS),
      .WIDTH  ($bits(rsp_flit_t)),
      .LATENCY(Latency)
  ) u_rsp_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rsp_req_i),
      .grant_o      (rsp_grant_o),
      .grant_index_o(rsp_index),
      .grant_valid_o(rsp_fire),
      .push_data_i  (rsp_push),
      .push_o       (rsp_push_valid),
      .out_valid_o  (rsp_valid_o),
      .out_data_o   (rsp_flit_o),
      .out_ready_i  (rsp_ready_i)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the requester fields of this copy are read here; the row keeps the
  // whole payload so that the wrapper maps it to a macro.
  logic rsp_rvalid;
  payload_t rsp_row;
  /* verilator lint_on UNUSEDSIGNAL */

  blr_ram_1r1w #(
      .DEPTH(PAYLOAD_ROWS),
      .WIDTH($bits(payload_t))
  ) u_rsp_payload (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (rsp_fire),
      .raddr_i (rsp_index),
      .rvalid_o(rsp_rvalid),
      .rdata_o (rsp_row),
      .we_i    (pay_we_i),
      .waddr_i (pay_waddr_i),
      .wdata_i (pay_wdata_i),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  always_ff @(posedge clk_i) begin
    rsp_index_q <= {rsp_index_q[0], rsp_index};
    rsp_op_q    <= {rsp_op_q[0], rsp_op_i[rsp_index]};
  end

  always_comb begin
    rsp_push            = '0;
    rsp_push.opcode     = rsp_op_q[1];
    rsp_push.tgt_id     = rsp_row.src_id;
    rsp_push.src_id     = node_id_i;
    rsp_push.txn_id     = rsp_row.txn_id;
    rsp_push.dbid       = HOME_ID_W'(rsp_index_q[1]);
    rsp_push.resp_err   = RESP_OK;
    rsp_push.pcrd_class = CLASS_NORMAL;
  end

  // ===========================================================================
  // CompData
  // ===========================================================================
  logic           [  TRK_W-1:0]            dat_index;
  logic                                    dat_fire;
  logic           [Latency-1:0][TRK_W-1:0] dat_index_q;
  dat_side_t      [Latency-1:0]            dat_side_q;
  dat_side_t                               dat_side;
  comp_data_req_t                          dat_push;
  logic                                    dat_push_valid;

  blr_tracker_sched #(
      .N      (TRACKERS),
      .WIDTH  ($bits(comp_data_req_t)),
      .LATENCY(Latency)
  ) u_dat_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (dat_req_i),
      .grant_o      (dat_grant_o),
      .grant_index_o(dat_index),
      .grant_valid_o(dat_fire),
      .push_data_i  (dat_push),
      .push_o       (dat_push_valid),
      .out_valid_o  (dat_valid_o),
      .out_data_o   (dat_req_o),
      .out_ready_i  (dat_ready_i)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the requester and stash-target fields of this copy are read here;
  // the row keeps the whole payload so that the wrapper maps it to a macro.
  logic dat_rvalid;
  payload_t dat_row;
  /* verilator lint_on UNUSEDSIGNAL */

  blr_ram_1r1w #(
      .DEPTH(PAYLOAD_ROWS),
      .WIDTH($bits(payload_t))
  ) u_dat_payload (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (dat_fire),
      .raddr_i (dat_index),
      .rvalid_o(dat_rvalid),
      .rdata_o (dat_row),
      .we_i    (pay_we_i),
      .waddr_i (pay_waddr_i),
      .wdata_i (pay_wdata_i),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  assign dat_side.stash = dat_stash_i[dat_index];
  assign dat_side.err   = dat_err_i[dat_index];
  assign dat_side.grant = dat_state_i[dat_index];

  always_ff @(posedge clk_i) begin
    dat_index_q <= {dat_index_q[0], dat_index};
    dat_side_q  <= {dat_side_q[0], dat_side};
  end

  // A stash pull sends CompData (E) to the target, with the home ID as its
  // transaction ID.
  always_comb begin
    dat_push          = '0;
    dat_push.src_id   = node_id_i;
    dat_push.dbid     = HOME_ID_W'(dat_index_q[1]);
    dat_push.resp_err = dat_side_q[1].err ? RESP_DERR : RESP_OK;
    if (dat_side_q[1].stash) begin
      dat_push.tgt_id = dat_row.stash_tgt;
      dat_push.txn_id = TXN_W'(dat_index_q[1]);
      dat_push.grant  = ST_E;
    end else begin
      dat_push.tgt_id = dat_row.src_id;
      dat_push.txn_id = dat_row.txn_id;
      dat_push.grant  = dat_side_q[1].grant;
    end
  end

  // ===========================================================================
  // Snoop requests
  // ===========================================================================
  logic       [HOME_ID_W-1:0]                snp_index;
  logic                                      snp_fire;
  logic       [  Latency-1:0][HOME_ID_W-1:0] snp_index_q;
  logic       [  Latency-1:0]                snp_lent_q;
  logic                                      snp_lent;
  snp_req_t                                  snp_push;
  logic                                      snp_push_valid;
  logic                                      stash_rvalid;
  stash_row_t                                stash_row;
  stash_row_t                                stash_wdata;

  blr_tracker_sched #(
      .N      (NODES),
      .WIDTH  ($bits(snp_req_t)),
      .LATENCY(Latency)
  ) u_snp_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (snp_req_i),
      .grant_o      (snp_grant_o),
      .grant_index_o(snp_index),
      .grant_valid_o(snp_fire),
      .push_data_i  (snp_push),
      .push_o       (snp_push_valid),
      .out_valid_o  (snp_valid_o),
      .out_data_o   (snp_req_o),
      .out_ready_i  (snp_ready_i)
  );

  assign stash_wdata.tgt_cluster = pay_wdata_i.tgt_cluster;
  assign stash_wdata.addr        = pay_addr_i;

  blr_ram_1r1w #(
      .DEPTH(PAYLOAD_ROWS),
      .WIDTH($bits(stash_row_t))
  ) u_stash_row (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (snp_fire && (snp_index < HOME_ID_W'(TRACKERS)) && !snp_lent),
      .raddr_i (snp_index),
      .rvalid_o(stash_rvalid),
      .rdata_o (stash_row),
      .we_i    (pay_we_i),
      .waddr_i (pay_waddr_i),
      .wdata_i (stash_wdata),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  assign snp_lent = (snp_index < HOME_ID_W'(TRACKERS)) && snp_lent_i[snp_index[TRK_W-1:0]];

  always_ff @(posedge clk_i) begin
    snp_index_q <= {snp_index_q[0], snp_index};
    snp_lent_q  <= {snp_lent_q[0], snp_lent};
  end

  // BI entries and overflow BIs keep presence and line until their snoops
  // complete, so they are read when the request is pushed.
  always_comb begin
    snp_push       = '0;
    snp_push.valid = 1'b1;
    snp_push.id    = snp_index_q[1];
    if (snp_index_q[1] >= HOME_ID_W'(TRACKERS)) begin
      snp_push.opcode  = SNP_UNIQUE;
      snp_push.targets = bi_presence_i[BI_W'(snp_index_q[1] - HOME_ID_W'(TRACKERS))];
      snp_push.addr    = addr_of_line(bi_line_i[BI_W'(snp_index_q[1] - HOME_ID_W'(TRACKERS))]);
    end else if (snp_lent_q[1]) begin
      snp_push.opcode = SNP_UNIQUE;
      for (int s = 0; s < OVF_SLOTS; s++) begin
        if (ovf_valid_i[s] && HOME_ID_W'(ovf_id_i[s]) == snp_index_q[1]) begin
          snp_push.targets = ovf_presence_i[s];
          snp_push.addr    = addr_of_line(ovf_line_i[s]);
        end
      end
    end else begin
      snp_push.opcode = SNP_STASH;
      snp_push.targets[stash_row.tgt_cluster] = 1'b1;
      snp_push.addr = stash_row.addr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(RspRowRead, rsp_push_valid |-> rsp_rvalid)
  `BLR_ASSERT(DatRowRead, dat_push_valid |-> dat_rvalid)
  `BLR_ASSERT(
      StashRowRead,
      snp_push_valid && !snp_lent_q[1] && snp_index_q[1] < HOME_ID_W'(TRACKERS) |-> stash_rvalid)
  `BLR_ASSERT(SnpHasTargets, snp_valid_o |-> snp_req_o.targets != '0)
  `BLR_ASSERT(RspHeld, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_flit_o))
  `BLR_ASSERT(DatHeld, dat_valid_o && !dat_ready_i |=> dat_valid_o && $stable(dat_req_o))
  `BLR_ASSERT(SnpHeld, snp_valid_o && !snp_ready_i |=> snp_valid_o && $stable(snp_req_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
