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

    // Written data to the tracker table, snoop data to the snoop engine
    output logic                     wr_data_valid_o,
    output logic     [HOME_ID_W-1:0] wr_data_id_o,
    output logic                     wr_data_cancel_o,
    output snp_rsp_t                 snp_dat_o,
    output logic                     snp_dat_taken_o,

    // Snoop engine and tracker table lookups: entry 0 for the head if it
    // stays, entry 1 for the flit that replaces it
    output logic [1:0][HOME_ID_W-1:0] dat_check_id_o,
    output logic [1:0][CLUSTER_W-1:0] dat_check_cluster_o,
    input  logic [1:0]                dat_expected_i,
    output logic [1:0]                wr_check_cb_o,
    output logic [1:0]                wr_check_epoch_o,
    input  logic [1:0]                wr_expected_i,

    // Tracker table epoch of the arriving flit's home ID
    output logic [HOME_ID_W-1:0] dat_arrive_id_o,
    input  logic                 wr_epoch_i,

    output err_report_t err_o,
    output logic        busy_o
);

  localparam int unsigned FLIT_W = $bits(dati_flit_t);
  localparam int unsigned SLOT_W = $clog2(DAT_IN_SLOTS);
  localparam int unsigned FILLED_W = $clog2(DAT_IN_SLOTS + 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(DAT_IN_SLOTS - 1);

  // Three skid entries cover the two-cycle RAM read and the cycle in which the
  // head waits, so the queue drains one flit per cycle. The head register is
  // one of them and the FIFO behind it holds the other two.
  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam logic [SKID_COUNT_W-1:0] SKID_FULL = SKID_COUNT_W'(SKID_DEPTH);
  localparam int unsigned BEHIND_DEPTH = SKID_DEPTH - 1;
  localparam int unsigned BEHIND_COUNT_W = $clog2(BEHIND_DEPTH + 1);

  // Snoop engine lookup entries
  localparam int unsigned CHECK_KEEP = 0;
  localparam int unsigned CHECK_LOAD = 1;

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
    logic                 epoch;
    dati_flit_t           flit;
  } skid_entry_t;

  localparam int unsigned ENTRY_W = $bits(skid_entry_t);

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                             accept;
  logic        [        SLOT_W-1:0] write_slot_q;
  logic        [        SLOT_W-1:0] read_slot_q;
  logic        [      FILLED_W-1:0] filled_q;
  logic                             read;
  logic                             ram_valid;
  dati_flit_t                       ram_flit;
  logic        [  DAT_IN_SLOTS-1:0] slot_epoch_q;
  logic                             read_epoch_q;
  logic                             ram_epoch_q;

  logic        [  SKID_COUNT_W-1:0] reserved_q;
  logic                             behind_ready;
  logic                             behind_valid;
  logic                             behind_push;
  logic                             behind_pop;
  skid_entry_t                      behind_out;
  logic        [BEHIND_COUNT_W-1:0] behind_count;
  skid_entry_t                      skid_in;

  logic                             head_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The source and cancel bits were used by the route before the skid buffer
  skid_entry_t                      head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             snp_expected_q;
  logic                             wr_expected_q;
  skid_entry_t                      next_head;
  logic                             head_free;
  logic                             head_load;
  logic                             head_leave;
  logic                             head_taken;
  logic                             same_id_behind;
  action_e                          head_action;

  logic                             src_is_cluster;
  logic        [     CLUSTER_W-1:0] src_cluster;
  logic                             write_op;
  logic                             to_tracker;
  logic                             to_snoop;
  action_e                          action;

  logic                             snoop_offered;
  logic                             wr_data_valid_q;
  logic        [     HOME_ID_W-1:0] wr_data_id_q;
  logic                             wr_data_cancel_q;
  err_report_t                      err_q;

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
  assign read = run_i && filled_q != '0 && (reserved_q != SKID_FULL || head_leave);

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
      reserved_q <= reserved_q + SKID_COUNT_W'(read) - SKID_COUNT_W'(head_leave);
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

  // Epoch of each slot's home ID as the flit arrived. It is read in step
  // with the RAM's two-cycle read, so ram_epoch_q is valid with ram_valid.
  assign dat_arrive_id_o = dati_flit_i.txn_id;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_epoch_q[write_slot_q] <= wr_epoch_i;
    end
    read_epoch_q <= slot_epoch_q[read_slot_q];
    ram_epoch_q  <= read_epoch_q;
  end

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

  // Write data goes to a tracker, and snoop data may go to a BI entry as
  // well. Only CBWriteData may carry a cancel.
  assign write_op = ram_flit.opcode == DATI_CB_WRITE_DATA ||
      (ram_flit.opcode == DATI_WRITE_DATA && !ram_flit.cancel);
  assign to_tracker = write_op && ram_flit.txn_id < HOME_ID_W'(TRACKERS);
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
          epoch: ram_epoch_q,
          flit: ram_flit
      };

  // ===========================================================================
  // Skid buffer
  // ===========================================================================
  // The head register takes a flit from the FIFO behind it, or straight from
  // the RAM when the FIFO is empty, so a flit reaches the data buffer in the
  // cycle after it leaves the RAM.
  assign head_free = !head_valid_q || head_leave;
  assign head_load = head_free && (behind_valid || ram_valid);
  assign next_head = behind_valid ? behind_out : skid_in;
  assign behind_push = ram_valid && !(head_free && !behind_valid);
  assign behind_pop = head_free && behind_valid;

  blr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BEHIND_DEPTH)
  ) u_behind (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (behind_push),
      .in_ready_o (behind_ready),
      .in_data_i  (skid_in),
      .out_valid_o(behind_valid),
      .out_ready_i(behind_pop),
      .out_data_o (behind_out),
      .count_o    (behind_count)
  );

  // Only the head's register is reset. Its payload is loaded with the flit
  // and read only while the head is valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      snp_expected_q <= 1'b0;
      wr_expected_q  <= 1'b0;
    end else begin
      head_valid_q   <= head_load || (head_valid_q && !head_leave);
      snp_expected_q <= head_load ? dat_expected_i[CHECK_LOAD] : dat_expected_i[CHECK_KEEP];
      wr_expected_q  <= head_load ? wr_expected_i[CHECK_LOAD] && !same_id_behind :
          wr_expected_i[CHECK_KEEP];
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= next_head;
    end
  end

  // ===========================================================================
  // SnpRespData, WriteData and CBWriteData check
  // ===========================================================================
  // The snoop engine and the tracker table answer both lookups for the state
  // after this edge, so the registered bits hold for the head in every cycle,
  // including a home ID that is freed and allocated again while the flit
  // waits. The select comes last, so the ready of the data buffer does not
  // reach either lookup.
  assign dat_check_id_o[CHECK_KEEP] = head_q.flit.txn_id;
  assign dat_check_cluster_o[CHECK_KEEP] = head_q.src_cluster;
  assign wr_check_cb_o[CHECK_KEEP] = head_q.flit.opcode == DATI_CB_WRITE_DATA;
  assign wr_check_epoch_o[CHECK_KEEP] = head_q.epoch;
  assign dat_check_id_o[CHECK_LOAD] = next_head.flit.txn_id;
  assign dat_check_cluster_o[CHECK_LOAD] = next_head.src_cluster;
  assign wr_check_cb_o[CHECK_LOAD] = next_head.flit.opcode == DATI_CB_WRITE_DATA;
  assign wr_check_epoch_o[CHECK_LOAD] = next_head.epoch;

  // The tracker table sees a take one cycle later, through the data pulse, so
  // the flit right behind a taken head with the same home ID is cleared here.
  assign head_taken = head_leave && head_q.to_tracker && head_action != ACT_DROP;
  assign same_id_behind = head_taken && next_head.flit.txn_id == head_q.flit.txn_id;

  always_comb begin
    head_action = head_q.action;
    if ((head_q.to_snoop && !snp_expected_q) || (head_q.to_tracker && !wr_expected_q)) begin
      head_action = ACT_DROP;
    end
  end

  assign head_leave = head_valid_q && run_i && (head_action != ACT_WRITE || dbuf_wr_ready_i);

  // ===========================================================================
  // Data buffer write
  // ===========================================================================
  assign dbuf_wr_valid_o = head_valid_q && run_i && head_action == ACT_WRITE;
  assign dbuf_wr_o = '{
          id: head_q.flit.txn_id,
          src: head_q.to_snoop ? FILL_SNOOP : FILL_WRITE,
          be: head_q.flit.be,
          poison: head_q.flit.poison,
          data: head_q.flit.data
      };

  // The snoop engine counts a SnpRespData in the cycle in which the data
  // buffer takes it. An RSP-lane answer of the same cluster for the same home
  // ID loses to the offer, so the offer is never withdrawn.
  assign snoop_offered = dbuf_wr_valid_o && head_q.to_snoop;
  assign snp_dat_o = '{
          valid: snoop_offered,
          id: head_q.flit.txn_id,
          src_is_cluster: 1'b1,
          src_cluster: head_q.src_cluster,
          resp: head_q.flit.resp,
          pull: 1'b0
      };
  assign snp_dat_taken_o = snoop_offered && dbuf_wr_ready_i;

  // ===========================================================================
  // Pulses and error report
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_data_valid_q  <= 1'b0;
      wr_data_id_q     <= '0;
      wr_data_cancel_q <= 1'b0;
      err_q            <= '0;
    end else begin
      wr_data_valid_q <= head_taken;
      wr_data_id_q <= head_q.flit.txn_id;
      wr_data_cancel_q <= head_action == ACT_CANCEL;
      err_q <= '0;
      if (head_leave && head_action == ACT_DROP) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_BAD_DAT;
        err_q.syndrome <= {1'b0, head_q.flit.txn_id};
      end else if (head_leave && head_action == ACT_WRITE && head_q.flit.poison != '0) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_POISON_IN;
        err_q.syndrome <= head_q.flit.poison;
      end
    end
  end

  assign wr_data_valid_o  = wr_data_valid_q;
  assign wr_data_id_o     = wr_data_id_q;
  assign wr_data_cancel_o = wr_data_cancel_q;
  assign err_o            = err_q;
  assign busy_o           = filled_q != '0 || reserved_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(RamHasRoom_A, !accept || filled_q != FILLED_W'(DAT_IN_SLOTS))
  `BLR_ASSERT(BehindHasRoom_A, !behind_push || behind_ready)
  `BLR_ASSERT(SkidReserved_A,
              SKID_COUNT_W'(behind_count) + SKID_COUNT_W'(head_valid_q) <= reserved_q)
  `BLR_ASSERT(HeadFirst_A, behind_valid |-> head_valid_q)
  `BLR_ASSERT(WriteHeld_A, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> dbuf_wr_valid_o)
  `BLR_ASSERT(WriteStable_A, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> $stable(dbuf_wr_o))
  `BLR_ASSERT(OneOutcome_A, $onehot0({head_taken, snp_dat_taken_o,
                                      head_leave && head_action == ACT_DROP}))
  `BLR_ASSERT(WriteOnlyExpected_A,
              dbuf_wr_valid_o |-> (head_q.to_tracker ? wr_expected_q : snp_expected_q))
  `BLR_ASSERT(DropWritesNothing_A,
              head_valid_q && head_action == ACT_DROP |-> !dbuf_wr_valid_o ##1 !wr_data_valid_o)
  `BLR_ASSERT_KNOWN(WriteReadyKnown_A, dbuf_wr_ready_i)
  `BLR_COVER(SkidFull_C, head_valid_q && behind_count == BEHIND_COUNT_W'(BEHIND_DEPTH))
  `BLR_COVER(WriteStalled_C, dbuf_wr_valid_o && !dbuf_wr_ready_i)
  `BLR_COVER(SnoopOfferStalled_C, snp_dat_o.valid && !snp_dat_taken_o)
  `BLR_COVER(StraySnoopDropped_C, head_leave && head_q.to_snoop && !snp_expected_q)
  `BLR_COVER(StrayWriteDropped_C, head_leave && head_q.to_tracker && !wr_expected_q)
  `BLR_COVER(HeadFromRam_C, head_load && !behind_valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
