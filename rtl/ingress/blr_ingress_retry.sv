// =============================================================================
// blr_ingress_retry.sv : owed and granted credits, PCrdGrant pick
// =============================================================================

`include "blr_assert.svh"

module blr_ingress_retry
  import blr_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             run_i,
    input logic [TRK_W-1:0] free_cnt_i,
    input logic             trk_wait_i,
    input logic             wait_new_i,

    // Answered head and priority head
    input  logic       [NODE_W-1:0] retry_node_i,
    input  req_class_e              retry_class_i,
    input  logic                    retry_i,
    input  logic       [NODE_W-1:0] credit_node_i,
    input  req_class_e              credit_class_i,
    input  logic                    use_credit_i,
    output logic                    has_credit_o,
    output logic       [       1:0] admit_o,

    // PCrdGrant
    output logic                    grant_valid_o,
    output logic       [NODE_W-1:0] grant_node_o,
    output req_class_e              grant_class_o,
    input  logic                    grant_ready_i,

    output logic [TRK_W-1:0] held_cnt_o,
    output logic             owed_o
);

  localparam int unsigned CLASSES = 2;
  localparam int unsigned NODES = 1 << NODE_W;
  localparam int unsigned ENTRIES = NODES * CLASSES;
  localparam int unsigned ENTRY_W = NODE_W + 1;

  // A node can have every transaction ID retried at once
  localparam int unsigned OWED_W = TXN_W + 1;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [TRK_W-1:0] GRANTED_MAX = '1;
  localparam int unsigned CLAIM_W = OWED_W + ENTRY_W;
  localparam int unsigned AVAIL_W = CLAIM_W + 2;
  localparam logic signed [AVAIL_W-1:0] RESERVE = AVAIL_W'(RSVD_TRACKERS);

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic        [ENTRIES-1:0][ OWED_W-1:0] owed_d;
  logic        [ENTRIES-1:0][ OWED_W-1:0] owed_q;
  logic        [ENTRIES-1:0][  TRK_W-1:0] granted_d;
  logic        [ENTRIES-1:0][  TRK_W-1:0] granted_q;
  logic        [  TRK_W-1:0]              held_d;
  logic        [  TRK_W-1:0]              held_q;
  logic        [CLASSES-1:0]              owed_class_d;
  logic        [CLASSES-1:0]              owed_class_q;
  logic        [CLASSES-1:0][CLAIM_W-1:0] claimed_d;
  logic        [CLASSES-1:0][CLAIM_W-1:0] claimed_q;

  logic signed [AVAIL_W-1:0]              available;
  logic        [CLASSES-1:0]              class_ok;
  logic signed [AVAIL_W-1:0]              grant_avail;
  logic        [CLASSES-1:0]              grant_ok;
  logic        [CLASSES-1:0]              new_ok;
  logic                                   retry_eviction;
  logic                                   grant_normal;
  logic        [ENTRIES-1:0]              owed_any;
  logic        [ENTRIES-1:0]              granted_any;
  logic        [ENTRIES-1:0]              eligible;
  logic        [ENTRIES-1:0]              grant_onehot;
  logic        [ENTRY_W-1:0]              grant_index;
  logic                                   grant_any;
  logic                                   grant_fire;
  logic        [ENTRY_W-1:0]              retry_index;
  logic        [ENTRY_W-1:0]              credit_index;

  // ===========================================================================
  // Class test
  // ===========================================================================
  // free_cnt is registered by the tracker table, and held_cnt can pass it for
  // a cycle when a BI-overflow tracker is taken as a grant is issued, so the
  // differences are signed.
  assign available = AVAIL_W'(free_cnt_i) - AVAIL_W'(held_q);
  assign class_ok[CLASS_NORMAL] = run_i && !trk_wait_i && available > RESERVE;
  assign class_ok[CLASS_EVICTION] = run_i && !trk_wait_i && available > 0;

  // A new request is admitted only when trackers remain after every owed
  // credit has one. The owed credits thus keep their trackers while new
  // requests that find room are not sent into Retry behind them.
  assign new_ok[CLASS_NORMAL] = run_i && !trk_wait_i && $signed(
      AVAIL_W'(free_cnt_i) - AVAIL_W'(claimed_q[CLASS_NORMAL])
  ) > RESERVE;
  assign new_ok[CLASS_EVICTION] = run_i && !trk_wait_i && $signed(
      AVAIL_W'(free_cnt_i) - AVAIL_W'(claimed_q[CLASS_EVICTION])
  ) > 0;
  assign admit_o = new_ok;

  // A new request that the tracker table held back in the previous cycle is
  // still offered and takes a tracker when it goes, so a grant leaves it one.
  assign grant_avail = available - AVAIL_W'(wait_new_i);
  assign grant_ok[CLASS_NORMAL] = class_ok[CLASS_NORMAL] && grant_avail > RESERVE;
  assign grant_ok[CLASS_EVICTION] = class_ok[CLASS_EVICTION] && grant_avail > 0;

  // ===========================================================================
  // PCrdGrant pick
  // ===========================================================================
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assign owed_any[entry]    = owed_q[entry] != '0;
    assign granted_any[entry] = granted_q[entry] != '0;
    assign eligible[entry]    = owed_any[entry] && grant_ok[entry%CLASSES];
  end

  blr_rr_arb #(
      .N(ENTRIES)
  ) u_grant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (grant_fire),
      .grant_o      (grant_onehot),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_any)
  );

  assign grant_fire    = grant_any && grant_ready_i;
  assign grant_valid_o = grant_any;
  assign grant_node_o  = grant_index[ENTRY_W-1:1];
  assign grant_class_o = req_class_e'(grant_index[0]);

  // ===========================================================================
  // Counts
  // ===========================================================================
  // A RetryAck can answer the head of either lane, and only the priority
  // lane's head holds a resend that uses a granted credit.
  assign retry_index  = {retry_node_i, retry_class_i};
  assign credit_index = {credit_node_i, credit_class_i};
  assign has_credit_o = granted_any[credit_index];

  always_comb begin
    owed_class_d = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owed_d[entry] = owed_q[entry] + OWED_W'(retry_i && retry_index == ENTRY_W'(entry)) -
          OWED_W'(grant_fire && grant_onehot[entry]);
      granted_d[entry] = granted_q[entry] + TRK_W'(grant_fire && grant_onehot[entry]) -
          TRK_W'(use_credit_i && credit_index == ENTRY_W'(entry));
      owed_class_d[entry%CLASSES] |= owed_d[entry] != '0;
    end
    held_d = held_q + TRK_W'(grant_fire) - TRK_W'(use_credit_i);
  end

  // Claims: held credits plus owed eviction credits, and for the normal class
  // also owed normal credits. A grant moves a credit from owed to held.
  assign retry_eviction = retry_i && retry_class_i == CLASS_EVICTION;
  assign grant_normal = grant_fire && grant_class_o == CLASS_NORMAL;

  assign claimed_d[CLASS_NORMAL] = claimed_q[CLASS_NORMAL] + CLAIM_W'(retry_i) -
      CLAIM_W'(use_credit_i);
  assign claimed_d[CLASS_EVICTION] = claimed_q[CLASS_EVICTION] + CLAIM_W'(retry_eviction) +
      CLAIM_W'(grant_normal) - CLAIM_W'(use_credit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      granted_q    <= '0;
      held_q       <= '0;
      owed_class_q <= '0;
      claimed_q    <= '0;
    end else begin
      owed_q       <= owed_d;
      granted_q    <= granted_d;
      held_q       <= held_d;
      owed_class_q <= owed_class_d;
      claimed_q    <= claimed_d;
    end
  end

  assign held_cnt_o = held_q;
  assign owed_o     = |owed_class_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(OwedNoOverflow_A, !retry_i || owed_q[retry_index] != OWED_MAX)
  `BLR_ASSERT(GrantedNoOverflow_A, !grant_fire || granted_q[grant_index] != GRANTED_MAX)
  `BLR_ASSERT(UseNeedsCredit_A, !use_credit_i || has_credit_o)
  `BLR_ASSERT(HeldIsGrantedSum_A, held_q == granted_sum(granted_q))
  `BLR_ASSERT(HeldBounded_A, held_q <= TRK_W'(TRACKERS))
  `BLR_ASSERT(NoGrantWhileWaiting_A, !grant_fire || !trk_wait_i)
  `BLR_ASSERT(GrantPassesClassTest_A, !grant_fire || class_ok[grant_class_o])
  `BLR_ASSERT(GrantLeavesWaitingRequest_A, !(grant_fire && wait_new_i) || available > 1)
  `BLR_ASSERT(OwedClassFlags_A, owed_class_q == owed_flags(owed_any))
  `BLR_ASSERT(ClaimNormal_A, claimed_q[CLASS_NORMAL] == CLAIM_W'(held_q) + owed_sum(owed_q, 2'b11))
  `BLR_ASSERT(ClaimEviction_A, claimed_q[CLASS_EVICTION] == CLAIM_W'(held_q) + owed_sum(owed_q,
                                                                                        2'b10))
  `BLR_ASSERT(AdmitLeavesOwed_A, !new_ok[CLASS_NORMAL] || class_ok[CLASS_NORMAL])
  `BLR_COVER(AdmitWhileOwed_C, new_ok[CLASS_NORMAL] && owed_class_q[CLASS_NORMAL])
  `BLR_COVER(GrantAndRetrySameEntry_C, grant_fire && retry_i && grant_index == retry_index)
  `BLR_COVER(GrantAndUseSameEntry_C, grant_fire && use_credit_i && grant_index == credit_index)
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [TRK_W-1:0] granted_sum(input logic [ENTRIES-1:0][TRK_W-1:0] counts);
    granted_sum = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      granted_sum += counts[entry];
    end
  endfunction

  function automatic logic [CLAIM_W-1:0] owed_sum(input logic [ENTRIES-1:0][OWED_W-1:0] counts,
                                                  input logic [CLASSES-1:0] classes);
    owed_sum = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (classes[entry%CLASSES]) begin
        owed_sum += CLAIM_W'(counts[entry]);
      end
    end
  endfunction

  function automatic logic [CLASSES-1:0] owed_flags(input logic [ENTRIES-1:0] any);
    owed_flags = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owed_flags[entry%CLASSES] |= any[entry];
    end
  endfunction

endmodule
