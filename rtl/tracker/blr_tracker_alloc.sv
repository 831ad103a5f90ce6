// =============================================================================
// blr_tracker_alloc.sv : tracker allocation and BI slot offer
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_alloc
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ingress
    input  logic                       alloc_valid_i,
    input  alloc_req_t                 alloc_req_i,
    output logic                       alloc_ready_o,
    output logic       [    TRK_W-1:0] alloc_id_o,
    input  logic       [TRK_CNT_W-1:0] held_cnt_i,
    output logic       [TRK_CNT_W-1:0] free_cnt_o,
    input  logic                       trk_wait_i,
    input  logic                       trk_wait_next_i,

    // Scrub repair
    input  logic       repair_valid_i,
    input  line_addr_t repair_addr_i,
    output logic       repair_ready_o,

    // Trackers
    input  logic [TRACKERS-1:0] free_i,
    input  logic [TRACKERS-1:0] retire_i,
    output logic [TRACKERS-1:0] take_o,

    // Allocation stage A1
    output logic                   join_valid_o,
    output logic       [TRK_W-1:0] join_id_o,
    output alloc_req_t             join_req_o,

    // BI slots
    input  logic       [BI_ENTRIES-1:0] bi_entry_free_i,
    input  logic       [       OVF_W:0] ovf_free_cnt_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the BI's valid and home ID are needed here
    input  bi_create_t                  bi_create_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        bi_free_o,
    output logic       [ HOME_ID_W-1:0] bi_free_idx_o
);

  // ===========================================================================
  // Out of reset
  // ===========================================================================
  // Free trackers decode as free during reset, so allocation and the BI offer
  // wait for this flop.
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Offer of the previous cycle
  // ===========================================================================
  // P5 takes last cycle's offer or leaves it. Only a taken offer is masked, so
  // an offer that P5 leaves stays free and is offered again. The take bit
  // leaves the P5 flops through two gates and then fans out to the candidate
  // masks, which the pend flop alone drove before.
  logic                  pend_valid_q;
  logic [ HOME_ID_W-1:0] pend_id_q;
  logic                  pend_trk;
  logic                  pend_take;
  logic                  pend_lend;
  logic [  TRACKERS-1:0] pend_trk_mask;
  logic [  TRACKERS-1:0] taken_trk_mask;
  logic [BI_ENTRIES-1:0] taken_bi_mask;

  assign pend_trk  = pend_valid_q && (pend_id_q < HOME_ID_W'(TRACKERS));
  assign pend_take = bi_create_i.valid;
  assign pend_lend = pend_trk && pend_take;

  always_comb begin
    pend_trk_mask = '0;
    taken_bi_mask = '0;
    if (pend_trk) begin
      pend_trk_mask[pend_id_q[TRK_W-1:0]] = 1'b1;
    end else if (pend_valid_q && pend_take) begin
      taken_bi_mask[BI_W'(pend_id_q-HOME_ID_W'(TRACKERS))] = 1'b1;
    end
  end

  assign taken_trk_mask = pend_take ? pend_trk_mask : '0;

  // ===========================================================================
  // Free trackers
  // ===========================================================================
  logic [TRACKERS-1:0] trk_cand;
  logic [TRACKERS-1:0] low_onehot;
  logic [   TRK_W-1:0] low_index;
  logic                low_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reversed one-hot is not needed, only its index
  logic [TRACKERS-1:0] high_onehot_rev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   TRK_W-1:0] high_index_rev;
  logic                high_valid;
  logic [   TRK_W-1:0] high_index;
  logic                single;

  assign trk_cand = alive_q ? (free_i & ~taken_trk_mask) : '0;

  blr_prio_enc #(
      .N(TRACKERS)
  ) u_low (
      .in_i    (trk_cand),
      .onehot_o(low_onehot),
      .index_o (low_index),
      .valid_o (low_valid)
  );

  // Highest free tracker, so that an overflow offer and an allocation only
  // meet when a single tracker is free
  blr_prio_enc #(
      .N(TRACKERS)
  ) u_high (
      .in_i    ({<<{trk_cand}}),
      .onehot_o(high_onehot_rev),
      .index_o (high_index_rev),
      .valid_o (high_valid)
  );

  assign high_index = TRK_W'(TRACKERS - 1) - high_index_rev;
  assign single     = low_index == high_index;

  // ===========================================================================
  // BI offer
  // ===========================================================================
  logic        [BI_ENTRIES-1:0] bi_cand;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the index of the free BI entry is offered
  logic        [BI_ENTRIES-1:0] bi_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      BI_W-1:0] bi_index;
  logic                         bi_valid;
  logic signed [ TRK_CNT_W+1:0] spare;
  logic                         new_waits;
  logic                         room_gt3;
  logic                         room_gt0;
  logic                         room_gt1;
  logic                         wait_both;
  logic                         room_gt4;
  logic                         room_gt5;
  logic                         ovf_room;
  logic                         ovf_slot;
  logic                         ovf_ok;

  assign bi_cand = alive_q ? (bi_entry_free_i & ~taken_bi_mask) : '0;

  blr_prio_enc #(
      .N(BI_ENTRIES)
  ) u_bi (
      .in_i    (bi_cand),
      .onehot_o(bi_onehot),
      .index_o (bi_index),
      .valid_o (bi_valid)
  );

  // An overflow tracker leaves, beyond the held trackers and itself, one
  // tracker for a PCrdGrant and one for a new request in this cycle and again
  // in the next. The ingress decides both on free_cnt_o, which still counts
  // the offered tracker in the cycle in which P5 takes it. The compares are
  // on flops, and the late lend and request bits only select among them.
  assign spare     = $signed({2'b00, free_cnt_o}) - $signed({2'b00, held_cnt_i});
  assign new_waits = alloc_valid_i && !alloc_req_i.held;
  assign room_gt0  = spare > 0;
  assign room_gt1  = spare > 1;
  assign room_gt3  = spare > 3;
  assign room_gt4  = spare > 4;
  assign room_gt5  = spare > 5;

  // While the BI wait is high in this cycle and the next, the ingress neither
  // grants nor admits, so the two reserves are dropped and the first freed
  // tracker beyond the held ones goes to the waiting pass.
  assign wait_both = trk_wait_i && trk_wait_next_i;

  always_comb begin
    unique case ({
      wait_both, pend_lend, new_waits
    })
      3'b000:  ovf_room = room_gt3;
      3'b001:  ovf_room = room_gt4;
      3'b010:  ovf_room = room_gt4;
      3'b011:  ovf_room = room_gt5;
      3'b100:  ovf_room = room_gt0;
      3'b101:  ovf_room = room_gt0;
      default: ovf_room = room_gt1;
    endcase
  end

  // A taken overflow offer fills its slot only from the next cycle
  assign ovf_slot = pend_lend ? (ovf_free_cnt_i > (OVF_W + 1)'(1)) :
      (ovf_free_cnt_i != '0);
  assign ovf_ok = !bi_valid && high_valid && ovf_room && ovf_slot && !(alloc_valid_i && single);

  assign bi_free_o = bi_valid || ovf_ok;
  assign bi_free_idx_o = bi_valid ? HOME_ID_W'(TRACKERS) + HOME_ID_W'(bi_index) :
      HOME_ID_W'(high_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_id_q    <= '0;
    end else begin
      pend_valid_q <= bi_free_o;
      pend_id_q    <= bi_free_idx_o;
    end
  end

  // ===========================================================================
  // Allocation stage A0
  // ===========================================================================
  // A repair takes a tracker only while one stays for every held credit, for
  // last cycle's offer and for an overflow tracker offered now, and never
  // while a pass sleeps waiting for a tracker. It goes ahead of the ingress,
  // which holds its offer.
  // The ingress decides its PCrdGrant on the same free_cnt - held_cnt in this
  // cycle and its held count shows the grant only in the next, so the repair
  // always leaves one more tracker for that grant. A new request that the
  // repair holds back was admitted on that count too and keeps one as well.
  logic                        slot_ok;
  logic signed [TRK_CNT_W+1:0] repair_spare;
  logic                        repair_fire;
  logic                        ingress_fire;
  logic                        fire;
  alloc_req_t                  repair_req;

  assign slot_ok        = low_valid;
  assign repair_spare   = spare - $signed((TRK_CNT_W + 2)'(pend_trk)) -
      $signed((TRK_CNT_W + 2)'(ovf_ok)) - $signed((TRK_CNT_W + 2)'(1)) -
      $signed((TRK_CNT_W + 2)'(new_waits));
  assign repair_ready_o = slot_ok && !trk_wait_i && (repair_spare > 0);
  assign repair_fire    = repair_valid_i && repair_ready_o;

  assign alloc_ready_o  = slot_ok && !repair_fire;
  assign alloc_id_o     = low_index;
  assign ingress_fire   = alloc_valid_i && alloc_ready_o;
  assign fire           = ingress_fire || repair_fire;
  assign take_o         = fire ? low_onehot : '0;

  // The repair has no source node, PartID or credit
  always_comb begin
    repair_req             = '0;
    repair_req.flit.opcode = REQ_SCRUB_FIX;
    repair_req.flit.addr   = repair_addr_i;
    repair_req.cls         = CLASS_NORMAL;
  end

  // ===========================================================================
  // Allocation stage A1
  // ===========================================================================
  logic                   join_valid_q;
  logic       [TRK_W-1:0] join_id_q;
  alloc_req_t             join_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= 1'b0;
      join_id_q    <= '0;
    end else begin
      join_valid_q <= fire;
      if (fire) begin
        join_id_q <= low_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      join_req_q <= repair_fire ? repair_req : alloc_req_i;
    end
  end

  assign join_valid_o = join_valid_q;
  assign join_id_o    = join_id_q;
  assign join_req_o   = join_req_q;

  // ===========================================================================
  // Free count
  // ===========================================================================
  logic [ TRACKERS-1:0] lend_mask;
  logic [ TRACKERS-1:0] free_next;
  logic [TRK_CNT_W-1:0] free_cnt_q;

  always_comb begin
    lend_mask = '0;
    if (bi_create_i.valid && bi_create_i.id < HOME_ID_W'(TRACKERS)) begin
      lend_mask[bi_create_i.id[TRK_W-1:0]] = 1'b1;
    end
  end

  assign free_next = (free_i & ~take_o & ~lend_mask) | retire_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cnt_q <= TRK_CNT_W'(TRACKERS);
    end else begin
      free_cnt_q <= TRK_CNT_W'($countones(free_next));
    end
  end

  assign free_cnt_o = free_cnt_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(AllocReqStable, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable
                              (alloc_req_i))
  `BLR_ASSERT(TakeOnlyFree, (take_o & ~free_i) == '0)
  `BLR_ASSERT(TakeOneHot, $onehot0(take_o))
  `BLR_ASSERT(LendOnlyFree, (lend_mask & ~free_i) == '0)
  `BLR_ASSERT(LendWasOffered, bi_create_i.valid |-> pend_valid_q && bi_create_i.id == pend_id_q)
  `BLR_ASSERT(LendNotTaken, (lend_mask & take_o) == '0)
  `BLR_ASSERT(RetireNotFree, (retire_i & free_i) == '0)
  `BLR_ASSERT(FreeCountExact, free_cnt_q == TRK_CNT_W'($countones(free_i)))
  `BLR_ASSERT(TakenNotOffered, bi_free_o && pend_take |-> bi_free_idx_o != pend_id_q)
  `BLR_ASSERT(EntryOfferSteady, pend_valid_q && !pend_trk && !pend_take |-> bi_free_o &&
                               bi_free_idx_o <= pend_id_q)
  `BLR_ASSERT(OverflowNotAllocated, ovf_ok && single |-> !alloc_valid_i)
  `BLR_ASSERT(RepairReqStable, repair_valid_i && !repair_ready_o |=> repair_valid_i && $stable
                               (repair_addr_i))
  `BLR_ASSERT(OneAllocPerCycle, !(ingress_fire && repair_fire))
  `BLR_ASSERT(RepairLeavesHeld, repair_fire |-> (spare - pend_trk > 1) && !trk_wait_i)
  `BLR_ASSERT(RepairLeavesOffer, repair_fire && new_waits |-> spare - pend_trk > 2)
  `BLR_ASSERT(RepairNotOffered, repair_fire |-> (take_o & pend_trk_mask) == '0)
  `BLR_ASSERT(RepairNotLent, repair_fire && ovf_ok |-> !single)
  `BLR_ASSERT_KNOWN(ReadyKnown, alloc_ready_o)
  `BLR_ASSERT_KNOWN(RepairReadyKnown, repair_ready_o)
  `BLR_ASSERT_IN_RESET(NothingInReset, !alloc_ready_o && !bi_free_o && !repair_ready_o)
  `BLR_COVER(RepairBeatsIngress, repair_fire && alloc_valid_i)
  `BLR_COVER(RepairWaitsForHeld, repair_valid_i && slot_ok && !trk_wait_i && !repair_ready_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
