// =============================================================================
// blr_egress.sv : SNP, RSP and DAT out with link credits
// =============================================================================

`include "blr_assert.svh"

module blr_egress
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_on_i,

    // Snoops from the snoop engine
    input  logic      snp_valid_i,
    input  snp_flit_t snp_flit_i,
    output logic      snp_ready_o,

    // Responses from the ingress and the tracker table
    input  logic      ingress_rsp_valid_i,
    input  rsp_flit_t ingress_rsp_flit_i,
    output logic      ingress_rsp_ready_o,
    input  logic      tracker_rsp_valid_i,
    input  rsp_flit_t tracker_rsp_flit_i,
    output logic      tracker_rsp_ready_o,

    // CompData headers from the tracker table
    input  logic           comp_data_valid_i,
    input  comp_data_req_t comp_data_req_i,
    output logic           comp_data_ready_o,

    // Data buffer read, data two cycles after the request
    output logic                 dbuf_rd_valid_o,
    output logic [HOME_ID_W-1:0] dbuf_rd_id_o,
    input  logic                 dbuf_rd_ready_i,
    input  logic [   LINE_W-1:0] dbuf_rd_data_i,
    input  logic [ GRANULES-1:0] dbuf_rd_poison_i,

    // Fabric SNP out
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_crd_i,

    // Fabric RSP out
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_crd_i,

    // Fabric DAT out
    output logic       dato_valid_o,
    output dato_flit_t dato_flit_o,
    input  logic       dato_crd_i,

    output logic busy_o
);

  localparam int unsigned RSP_SOURCES = 2;
  localparam int unsigned SOURCE_INGRESS = 0;
  localparam int unsigned SOURCE_TRACKER = 1;
  localparam int unsigned READ_LATENCY = 2;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                              snp_credit;
  logic                              snp_fire;
  logic                              snp_valid_q;
  snp_flit_t                         snp_flit_q;

  logic                              rsp_credit;
  logic           [ RSP_SOURCES-1:0] rsp_request;
  logic           [ RSP_SOURCES-1:0] rsp_grant;
  logic                              rsp_grant_index;
  logic                              rsp_fire;
  logic                              rsp_valid_q;
  rsp_flit_t                         rsp_flit_q;

  logic                              dato_credit;
  logic                              read_fire;
  logic           [READ_LATENCY-1:0] read_valid_q;
  comp_data_req_t [READ_LATENCY-1:0] read_req_q;
  comp_data_req_t                    header;
  resp_err_e                         resp_err;
  logic                              dato_valid_q;
  dato_flit_t                        dato_flit_q;

  // ===========================================================================
  // SNP out
  // ===========================================================================
  blr_egress_credit u_snp_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .credit_i   (snp_crd_i),
      .take_i     (snp_fire),
      .available_o(snp_credit)
  );

  assign snp_ready_o = core_on_i && snp_credit;
  assign snp_fire    = snp_valid_i && snp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
      snp_flit_q  <= '0;
    end else begin
      snp_valid_q <= snp_fire;
      if (snp_fire) begin
        snp_flit_q <= snp_flit_i;
      end
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_flit_o  = snp_flit_q;

  // ===========================================================================
  // RSP out
  // ===========================================================================
  blr_egress_credit u_rsp_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .credit_i   (rsp_crd_i),
      .take_i     (rsp_fire),
      .available_o(rsp_credit)
  );

  assign rsp_request[SOURCE_INGRESS] = ingress_rsp_valid_i && core_on_i && rsp_credit;
  assign rsp_request[SOURCE_TRACKER] = tracker_rsp_valid_i && core_on_i && rsp_credit;

  blr_rr_arb #(
      .N(RSP_SOURCES)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rsp_request),
      .advance_i    (rsp_fire),
      .grant_o      (rsp_grant),
      .grant_index_o(rsp_grant_index),
      .grant_valid_o(rsp_fire)
  );

  assign ingress_rsp_ready_o = rsp_grant[SOURCE_INGRESS];
  assign tracker_rsp_ready_o = rsp_grant[SOURCE_TRACKER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_flit_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_fire;
      if (rsp_fire) begin
        rsp_flit_q <= rsp_grant_index ? tracker_rsp_flit_i : ingress_rsp_flit_i;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_flit_o  = rsp_flit_q;

  // ===========================================================================
  // DAT out
  // ===========================================================================
  // The credit is taken when the line is read, so the data never waits once
  // it leaves the data buffer.
  blr_egress_credit u_dato_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .credit_i   (dato_crd_i),
      .take_i     (read_fire),
      .available_o(dato_credit)
  );

  assign dbuf_rd_valid_o   = comp_data_valid_i && core_on_i && dato_credit;
  assign dbuf_rd_id_o      = comp_data_req_i.dbid;
  assign comp_data_ready_o = core_on_i && dato_credit && dbuf_rd_ready_i;
  assign read_fire         = dbuf_rd_valid_o && dbuf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_req_q   <= '0;
    end else begin
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], read_fire};
      read_req_q   <= {read_req_q[READ_LATENCY-2:0], comp_data_req_i};
    end
  end

  assign header = read_req_q[READ_LATENCY-1];

  // DERR follows the poison of the line as sent. A read error whose granules
  // were all replaced by higher sources leaves clean data, which goes out OK.
  always_comb begin
    resp_err = header.resp_err;
    if (dbuf_rd_poison_i != '0) begin
      resp_err = RESP_DERR;
    end else if (header.resp_err == RESP_DERR) begin
      resp_err = RESP_OK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dato_valid_q <= 1'b0;
      dato_flit_q  <= '0;
    end else begin
      dato_valid_q <= read_valid_q[READ_LATENCY-1];
      if (read_valid_q[READ_LATENCY-1]) begin
        dato_flit_q <= '{
            opcode: DATO_COMP_DATA,
            tgt_id: header.tgt_id,
            src_id: header.src_id,
            txn_id: header.txn_id,
            dbid: header.dbid,
            grant: header.grant,
            resp_err: resp_err,
            poison: dbuf_rd_poison_i,
            data: dbuf_rd_data_i
        };
      end
    end
  end

  assign dato_valid_o = dato_valid_q;
  assign dato_flit_o = dato_flit_q;

  assign busy_o = snp_valid_q || rsp_valid_q || dato_valid_q || read_valid_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(SnpValidKnown_A, snp_valid_i)
  `BLR_ASSERT_KNOWN(IngressRspValidKnown_A, ingress_rsp_valid_i)
  `BLR_ASSERT_KNOWN(TrackerRspValidKnown_A, tracker_rsp_valid_i)
  `BLR_ASSERT_KNOWN(CompDataValidKnown_A, comp_data_valid_i)
  `BLR_ASSERT(DerrIffPoison_A,
              !dato_valid_q || ((dato_flit_q.resp_err == RESP_DERR) == (dato_flit_q.poison != '0)))
  `BLR_ASSERT_KNOWN(ReadReadyKnown_A, dbuf_rd_ready_i)
  `BLR_ASSERT(SnpHeld_A, snp_valid_i && !snp_ready_o |=> snp_valid_i && $stable(snp_flit_i))
  `BLR_ASSERT(IngressRspHeld_A, ingress_rsp_valid_i && !ingress_rsp_ready_o |=> ingress_rsp_valid_i)
  `BLR_ASSERT(IngressRspStable_A, ingress_rsp_valid_i && !ingress_rsp_ready_o |=> $stable
                                  (ingress_rsp_flit_i))
  `BLR_ASSERT(TrackerRspHeld_A, tracker_rsp_valid_i && !tracker_rsp_ready_o |=> tracker_rsp_valid_i)
  `BLR_ASSERT(TrackerRspStable_A, tracker_rsp_valid_i && !tracker_rsp_ready_o |=> $stable
                                  (tracker_rsp_flit_i))
  `BLR_ASSERT(CompDataHeld_A, comp_data_valid_i && !comp_data_ready_o |=> comp_data_valid_i)
  `BLR_ASSERT(CompDataStable_A, comp_data_valid_i && !comp_data_ready_o |=> $stable(comp_data_req_i
                                                                                       ))
  `BLR_ASSERT(OneRspGrant_A, $onehot0(rsp_grant))
  `BLR_ASSERT(ReadIsCompData_A, read_fire == (comp_data_valid_i && comp_data_ready_o))
  `BLR_COVER(BothRspSources_C, ingress_rsp_valid_i && tracker_rsp_valid_i && rsp_fire)
  `BLR_COVER(CompDataBackToBack_C, read_fire && $past(read_fire))
  /* verilator lint_on SYNCASYNCNET */

endmodule
