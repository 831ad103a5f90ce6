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
  /* verilator lint_off UNUSEDSIGNAL */
  // The source and cancel bits were used by the route before the skid buffer
  dati_flit_t                     skid_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           skid_pop;
  logic        [SKID_COUNT_W-1:0] skid_count;

  logic                           src_is_cluster;
  logic        [   CLUSTER_W-1:0] src_cluster;
  logic                           to_tracker;
  logic                           to_snoop;
  action_e                        action;
  logic                           head_to_tracker;
  logic                           head_to_snoop;
  action_e                        head_action;

  logic                           wr_data_valid_q;
  logic        [   HOME_ID_W-1:0] wr_data_id_q;
  logic                           wr_data_cancel_q;
  snp_rsp_t                       snp_dat_q;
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
  assign skid_pop = skid_valid && run_i && (head_action != ACT_WRITE || dbuf_wr_ready_i);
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

  assign skid_flit = skid_out.flit;
  assign head_action = skid_out.action;
  assign head_to_tracker = skid_out.to_tracker;
  assign head_to_snoop = skid_out.to_snoop;

  assign dbuf_wr_valid_o = skid_valid && run_i && head_action == ACT_WRITE;
  assign dbuf_wr_o = '{
          id: skid_flit.txn_id,
          src: head_to_snoop ? FILL_SNOOP : FILL_WRITE,
          be: skid_flit.be,
          poison: skid_flit.poison,
          data: skid_flit.data
      };

  // ===========================================================================
  // Pulses and error report
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_data_valid_q  <= 1'b0;
      wr_data_id_q     <= '0;
      wr_data_cancel_q <= 1'b0;
      snp_dat_q        <= '0;
      err_q            <= '0;
    end else begin
      wr_data_valid_q <= skid_pop && head_to_tracker;
      wr_data_id_q <= skid_flit.txn_id;
      wr_data_cancel_q <= head_action == ACT_CANCEL;
      snp_dat_q <= '{
          valid: skid_pop && head_to_snoop,
          id: skid_flit.txn_id,
          src_is_cluster: 1'b1,
          src_cluster: skid_out.src_cluster,
          resp: skid_flit.resp,
          pull: 1'b0
      };
      err_q <= '0;
      if (skid_pop && head_action == ACT_DROP) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_BAD_DAT;
        err_q.syndrome <= {1'b0, skid_flit.txn_id};
      end else if (skid_pop && head_action == ACT_WRITE && skid_flit.poison != '0) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_POISON_IN;
        err_q.syndrome <= skid_flit.poison;
      end
    end
  end

  assign wr_data_valid_o  = wr_data_valid_q;
  assign wr_data_id_o     = wr_data_id_q;
  assign wr_data_cancel_o = wr_data_cancel_q;
  assign snp_dat_o        = snp_dat_q;
  assign err_o            = err_q;
  assign busy_o           = filled_q != '0 || reserved_q != '0;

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
  `BLR_ASSERT(OneOutcome_A, $onehot0({wr_data_valid_q, snp_dat_q.valid,
                                      err_q.valid && err_q.etype == ERR_BAD_DAT}))
  `BLR_ASSERT_KNOWN(WriteReadyKnown_A, dbuf_wr_ready_i)
  `BLR_COVER(SkidFull_C, skid_count == SKID_FULL)
  `BLR_COVER(WriteStalled_C, dbuf_wr_valid_o && !dbuf_wr_ready_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
