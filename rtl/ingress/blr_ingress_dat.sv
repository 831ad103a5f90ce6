// =============================================================================
// blr_ingress_dat.sv : inbound DAT queue and data-buffer writes
// =============================================================================

`include "blr_assert.svh"

module blr_ingress_dat
  import blr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input logic                     run_i,
    input node_map_t [CLUSTERS-1:0] node_map_i,

    // Fabric DAT in
    input  logic       dati_valid_i,
    input  dati_flit_t dati_flit_i,
    output logic       dati_crd_o,

    // Data buffer write
    output logic     dbuf_wr_valid_o,
    output dbuf_wr_t dbuf_wr_o,
    input  logic     dbuf_wr_ready_i,

    // Written data to the tracker table and the snoop engine
    output logic                     wr_data_valid_o,
    output logic     [HOME_ID_W-1:0] wr_data_id_o,
    output logic                     wr_data_cancel_o,
    output snp_rsp_t                 snp_dat_o,
    output logic                     snp_dat_taken_o,

    // Snoop engine lookup for the entry in the check stage next cycle
    output logic [HOME_ID_W-1:0] dat_check_id_o,
    output logic [CLUSTER_W-1:0] dat_check_cluster_o,
    input  logic                 dat_expected_i,

    output err_report_t err_o,
    output logic        busy_o
);

  localparam int unsigned FLIT_W = $bits(dati_flit_t);
  localparam int unsigned SLOT_W = $clog2(DAT_IN_SLOTS);
  localparam int unsigned FILLED_W = $clog2(DAT_IN_SLOTS + 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(DAT_IN_SLOTS - 1);

  // Three skid slots cover the two-cycle RAM read and the cycle in which the
  // head waits, so the queue drains one flit per cycle.
  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam logic [SKID_COUNT_W-1:0] SKID_FULL = SKID_COUNT_W'(SKID_DEPTH);

  typedef enum logic [1:0] {
    ACT_WRITE,
    ACT_CANCEL,
    ACT_DROP
  } action_e;

  // The route is worked out as the flit leaves the RAM and travels with it
  typedef struct packed {
    action_e              action;
    logic                 to_tracker;
    logic                 to_snoop;
    logic [CLUSTER_W-1:0] src_cluster;
    dati_flit_t           flit;
  } skid_entry_t;

  localparam int unsigned ENTRY_W = $bits(skid_entry_t);

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                           accept;
  logic        [      SLOT_W-1:0] write_slot_q;
  logic        [      SLOT_W-1:0] read_slot_q;
  logic        [    FILLED_W-1:0] filled_q;
  logic                           read;
  logic                           ram_valid;
  dati_flit_t                     ram_flit;

  logic        [SKID_COUNT_W-1:0] reserved_q;
  logic                           skid_ready;
  logic                           skid_valid;
  skid_entry_t                    skid_in;
  skid_entry_t                    skid_out;
  logic                           skid_pop;
  logic        [SKID_COUNT_W-1:0] skid_count;

  logic                           src_is_cluster;
  logic        [   CLUSTER_W-1:0] src_cluster;
  logic                           to_tracker;
  logic                           to_snoop;
  action_e                        action;

  logic                           check_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The source and cancel bits were used by the route before the skid buffer
  skid_entry_t                    check_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           expected_q;
  action_e                        check_action;
  logic                           check_leave;
  logic                           snoop_offered;

  logic                           wr_data_valid_q;
  logic        [   HOME_ID_W-1:0] wr_data_id_q;
  logic                           wr_data_cancel_q;
  err_report_t                    err_q;

  // ===========================================================================
  // Link credits and RAM queue
  // ===========================================================================
  blr_ingress_credit #(
      .SLOTS(DAT_IN_SLOTS)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .arrive_i   (dati_valid_i),
      .dequeue_i  (read),
      .accept_o   (accept),
      .credit_o   (dati_crd_o)
  );

  // A slot is read only from the cycle after its write, so a read never meets
  // a write to the same row.
  assign read = run_i && filled_q != '0 && (reserved_q != SKID_FULL || skid_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      filled_q     <= '0;
      reserved_q   <= '0;
    end else begin
      if (accept) begin
        write_slot_q <= (write_slot_q == LAST_SLOT) ? '0 : write_slot_q + 1'b1;
      end
      if (read) begin
        read_slot_q <= (read_slot_q == LAST_SLOT) ? '0 : read_slot_q + 1'b1;
      end
      filled_q   <= filled_q + FILLED_W'(accept) - FILLED_W'(read);
      reserved_q <= reserved_q + SKID_COUNT_W'(read) - SKID_COUNT_W'(skid_pop);
    end
  end

  // The link front keeps its flits across retention, so the RAM never sleeps
  blr_ram_1r1w #(
      .DEPTH(DAT_IN_SLOTS),
      .WIDTH(FLIT_W)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (read),
      .raddr_i (read_slot_q),
      .rvalid_o(ram_valid),
      .rdata_o (ram_flit),
      .we_i    (accept),
      .waddr_i (write_slot_q),
      .wdata_i (dati_flit_i),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  // ===========================================================================
  // Routing
  // ===========================================================================
  // The route is decided on the RAM output, ahead of the skid buffer, to keep
  // the node-map lookup off the path from the skid head into the data buffer.
  blr_ingress_node_lookup u_src_lookup (
      .node_map_i  (node_map_i),
      .node_i      (ram_flit.src_id),
      .is_cluster_o(src_is_cluster),
      .cluster_o   (src_cluster)
  );

  // Write data goes to a tracker; snoop data may go to a BI entry as well
  assign to_tracker = ram_flit.opcode inside {DATI_WRITE_DATA, DATI_CB_WRITE_DATA} &&
      ram_flit.txn_id < HOME_ID_W'(TRACKERS);
  assign to_snoop = ram_flit.opcode == DATI_SNP_RESP_DATA && src_is_cluster &&
      ram_flit.txn_id < HOME_ID_W'(HOME_IDS);

  always_comb begin
    if (to_tracker && ram_flit.cancel) begin
      action = ACT_CANCEL;
    end else if (to_tracker || to_snoop) begin
      action = ACT_WRITE;
    end else begin
      action = ACT_DROP;
    end
  end

  assign skid_in = '{
          action: action,
          to_tracker: to_tracker,
          to_snoop: to_snoop,
          src_cluster: src_cluster,
          flit: ram_flit
      };

  // ===========================================================================
  // Skid buffer
  // ===========================================================================
  blr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ram_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_out),
      .count_o    (skid_count)
  );

  // ===========================================================================
  // Check stage
  // ===========================================================================
  // A SnpRespData is written only while the snoop engine still expects its
  // cluster's answer for the home ID. The engine is asked about the entry that
  // will sit here in the next cycle and answers for the state after this
  // edge, so expected_q holds for the entry in every cycle, including one
  // whose home ID is freed and allocated again while it waits.
  assign check_action = (check_q.to_snoop && !expected_q) ? ACT_DROP : check_q.action;
  assign check_leave = check_valid_q && run_i && (check_action != ACT_WRITE || dbuf_wr_ready_i);
  assign skid_pop = skid_valid && run_i && (!check_valid_q || check_leave);

  assign dat_check_id_o = skid_pop ? skid_out.flit.txn_id : check_q.flit.txn_id;
  assign dat_check_cluster_o = skid_pop ? skid_out.src_cluster : check_q.src_cluster;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      expected_q    <= 1'b0;
    end else begin
      check_valid_q <= skid_pop || (check_valid_q && !check_leave);
      expected_q    <= dat_expected_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      check_q <= skid_out;
    end
  end

  assign dbuf_wr_valid_o = check_valid_q && run_i && check_action == ACT_WRITE;
  assign dbuf_wr_o = '{
          id: check_q.flit.txn_id,
          src: check_q.to_snoop ? FILL_SNOOP : FILL_WRITE,
          be: check_q.flit.be,
          poison: check_q.flit.poison,
          data: check_q.flit.data
      };

  // ===========================================================================
  // Pulses and error report
  // ===========================================================================
  // The snoop engine counts the answer in the cycle of the data buffer
  // handshake. While it is offered, an answer of the same cluster for the
  // same home ID on an RSP lane is dropped, so the offer is never withdrawn.
  assign snoop_offered = dbuf_wr_valid_o && check_q.to_snoop;
  assign snp_dat_o = '{
          valid: snoop_offered,
          id: check_q.flit.txn_id,
          src_is_cluster: 1'b1,
          src_cluster: check_q.src_cluster,
          resp: check_q.flit.resp,
          pull: 1'b0
      };
  assign snp_dat_taken_o = snoop_offered && dbuf_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_data_valid_q  <= 1'b0;
      wr_data_id_q     <= '0;
      wr_data_cancel_q <= 1'b0;
      err_q            <= '0;
    end else begin
      wr_data_valid_q <= check_leave && check_q.to_tracker;
      wr_data_id_q <= check_q.flit.txn_id;
      wr_data_cancel_q <= check_action == ACT_CANCEL;
      err_q <= '0;
      if (check_leave && check_action == ACT_DROP) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_BAD_DAT;
        err_q.syndrome <= {1'b0, check_q.flit.txn_id};
      end else if (check_leave && check_action == ACT_WRITE && check_q.flit.poison != '0) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_POISON_IN;
        err_q.syndrome <= check_q.flit.poison;
      end
    end
  end

  assign wr_data_valid_o  = wr_data_valid_q;
  assign wr_data_id_o     = wr_data_id_q;
  assign wr_data_cancel_o = wr_data_cancel_q;
  assign err_o            = err_q;
  assign busy_o           = filled_q != '0 || reserved_q != '0 || check_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(RamHasRoom_A, !accept || filled_q != FILLED_W'(DAT_IN_SLOTS))
  `BLR_ASSERT(SkidHasRoom_A, !ram_valid || skid_ready)
  `BLR_ASSERT(SkidReserved_A, skid_count <= reserved_q)
  `BLR_ASSERT(WriteHeld_A, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> dbuf_wr_valid_o)
  `BLR_ASSERT(WriteStable_A, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> $stable(dbuf_wr_o))
  `BLR_ASSERT(OneOutcome_A, $onehot0({check_leave && check_q.to_tracker, snp_dat_taken_o,
                                      check_leave && check_action == ACT_DROP}))
  `BLR_ASSERT_KNOWN(WriteReadyKnown_A, dbuf_wr_ready_i)
  `BLR_COVER(SkidFull_C, skid_count == SKID_FULL)
  `BLR_COVER(WriteStalled_C, dbuf_wr_valid_o && !dbuf_wr_ready_i)
  `BLR_COVER(SnoopOfferStalled_C, snp_dat_o.valid && !snp_dat_taken_o)
  `BLR_COVER(StraySnoopDropped_C, check_leave && check_q.to_snoop && !expected_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
