// =============================================================================
// blr_tracker_bi_table.sv : BI entries and overflow BI slots
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_bi_table
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input bi_create_t                  bi_create_i,
    input logic       [BI_ENTRIES-1:0] create_i,
    input logic       [BI_ENTRIES-1:0] snp_done_i,
    input logic                        snp_dirty_i,
    input logic       [BI_ENTRIES-1:0] wr_done_i,
    input logic       [BI_ENTRIES-1:0] wbb_done_i,

    // Chain state of the BI nodes
    input logic [BI_ENTRIES-1:0] active_i,
    input logic [BI_ENTRIES-1:0] retire_i,
    input logic [  TRACKERS-1:0] trk_retire_i,

    // Grants
    input logic [BI_ENTRIES-1:0] snp_grant_i,
    input logic [BI_ENTRIES-1:0] wr_grant_i,
    input logic [BI_ENTRIES-1:0] wbb_grant_i,

    // Entries
    output logic [BI_ENTRIES-1:0]               free_o,
    output logic [BI_ENTRIES-1:0]               done_o,
    output logic [BI_ENTRIES-1:0]               snp_req_o,
    output logic [BI_ENTRIES-1:0][CLUSTERS-1:0] presence_o,
    output logic [BI_ENTRIES-1:0]               wr_req_o,
    output logic [BI_ENTRIES-1:0]               wbb_req_o,
    output logic [BI_ENTRIES-1:0]               wbb_release_o,
    output logic [BI_ENTRIES-1:0]               way_rsv_o,
    output way_t [BI_ENTRIES-1:0]               way_o,
    output logic [BI_ENTRIES-1:0][   WBB_W-1:0] wbb_idx_o,

    // Overflow slots: presence and line of a BI held in a tracker
    output logic  [OVF_SLOTS-1:0]               ovf_valid_o,
    output logic  [OVF_SLOTS-1:0][   TRK_W-1:0] ovf_id_o,
    output logic  [OVF_SLOTS-1:0][CLUSTERS-1:0] ovf_presence_o,
    output line_t [OVF_SLOTS-1:0]               ovf_line_o,
    output logic  [      OVF_W:0]               ovf_free_cnt_o
);

  // ===========================================================================
  // Entries
  // ===========================================================================
  for (genvar b = 0; b < BI_ENTRIES; b++) begin : g_entry
    blr_tracker_bi_entry u_entry (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_i[b]),
        .retire_i     (retire_i[b]),
        .create_i     (create_i[b]),
        .bi_create_i  (bi_create_i),
        .snp_done_i   (snp_done_i[b]),
        .snp_dirty_i  (snp_dirty_i),
        .wr_done_i    (wr_done_i[b]),
        .wbb_done_i   (wbb_done_i[b]),
        .snp_grant_i  (snp_grant_i[b]),
        .wr_grant_i   (wr_grant_i[b]),
        .wbb_grant_i  (wbb_grant_i[b]),
        .free_o       (free_o[b]),
        .done_o       (done_o[b]),
        .snp_req_o    (snp_req_o[b]),
        .presence_o   (presence_o[b]),
        .wr_req_o     (wr_req_o[b]),
        .wbb_req_o    (wbb_req_o[b]),
        .wbb_release_o(wbb_release_o[b]),
        .way_rsv_o    (way_rsv_o[b]),
        .way_o        (way_o[b]),
        .wbb_idx_o    (wbb_idx_o[b])
    );
  end

  // ===========================================================================
  // Overflow slots
  // ===========================================================================
  logic  [OVF_SLOTS-1:0]               slot_valid_q;
  logic  [OVF_SLOTS-1:0][   TRK_W-1:0] slot_id_q;
  logic  [OVF_SLOTS-1:0][CLUSTERS-1:0] slot_presence_q;
  line_t [OVF_SLOTS-1:0]               slot_line_q;
  logic  [OVF_SLOTS-1:0]               slot_free;
  logic  [OVF_SLOTS-1:0]               slot_pick;
  logic  [OVF_SLOTS-1:0]               slot_done;
  logic                                lend;

  assign lend = bi_create_i.valid && (bi_create_i.id < HOME_ID_W'(TRACKERS));

  always_comb begin
    slot_pick = '0;
    for (int s = OVF_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        slot_pick = '0;
        slot_pick[s] = lend;
      end
    end
  end

  for (genvar s = 0; s < OVF_SLOTS; s++) begin : g_slot
    assign slot_done[s] = slot_valid_q[s] && trk_retire_i[slot_id_q[s]];
    assign slot_free[s] = !slot_valid_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[s] <= 1'b0;
        slot_id_q[s]    <= '0;
      end else if (slot_pick[s]) begin
        slot_valid_q[s] <= 1'b1;
        slot_id_q[s]    <= bi_create_i.id[TRK_W-1:0];
      end else if (slot_done[s]) begin
        slot_valid_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_pick[s]) begin
        slot_presence_q[s] <= bi_create_i.presence;
        slot_line_q[s]     <= line_of(bi_create_i.addr);
      end
    end
  end

  assign ovf_valid_o    = slot_valid_q;
  assign ovf_id_o       = slot_id_q;
  assign ovf_presence_o = slot_presence_q;
  assign ovf_line_o     = slot_line_q;
  assign ovf_free_cnt_o = (OVF_W + 1)'($countones(slot_free));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(LendHasSlot, lend |-> slot_free != '0)
  `BLR_ASSERT(SlotPickOneHot, $onehot0(slot_pick))
  /* verilator lint_on SYNCASYNCNET */

endmodule
