// =============================================================================
// blr_ingress_retry_check.sv : owed and granted credit checker
// =============================================================================

`include "blr_check.svh"

module blr_ingress_retry_check
  import blr_pkg::*;
#(
    localparam int unsigned ENTRIES = (1 << NODE_W) * 2,
    localparam int unsigned ENTRY_W = NODE_W + 1,
    localparam int unsigned OWED_W  = TXN_W + 1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               retry_i,
    input logic                               use_credit_i,
    input logic                               grant_ready_i,
    input logic [ENTRY_W-1:0]                 retry_index,
    input logic [ENTRY_W-1:0]                 credit_index,
    input logic                               grant_fire,
    input logic [ENTRY_W-1:0]                 grant_index,
    input logic [ENTRIES-1:0]                 grant_onehot,
    input logic [ENTRIES-1:0]                 eligible,
    input logic [ENTRIES-1:0][ OWED_W-1:0]    owed_q,
    input logic [ENTRIES-1:0][  TRK_W-1:0]    granted_q,
    input logic [  TRK_W-1:0]                 held_q
);

  localparam int unsigned REF_W  = OWED_W + 1;
  localparam int unsigned WAIT_W = $clog2(ENTRIES + 1);
  localparam logic [WAIT_W-1:0] WaitMax = WAIT_W'(ENTRIES);

  // ===========================================================================
  // Credits per node and class
  // ===========================================================================
  // Every RetryAck leaves one credit owed or granted until a resend uses it.
  logic [ENTRIES-1:0][ REF_W-1:0] open_q;
  logic [ENTRIES-1:0][WAIT_W-1:0] wait_q;
  logic [ENTRIES-1:0]             mismatch;
  logic [ENTRIES-1:0]             late;
  logic [         31:0]           granted_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        open_q[e] <= open_q[e] + REF_W'(retry_i && retry_index == ENTRY_W'(e))
                     - REF_W'(use_credit_i && credit_index == ENTRY_W'(e));

        // Cycles in which the pair passes its class test and the egress takes
        // grants, and another pair is granted
        if (eligible[e] && grant_ready_i && !grant_onehot[e]) begin
          wait_q[e] <= (wait_q[e] == WaitMax) ? WaitMax : wait_q[e] + 1'b1;
        end else begin
          wait_q[e] <= '0;
        end
      end
    end
  end

  always_comb begin
    granted_total = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      mismatch[e] = REF_W'(owed_q[e]) + REF_W'(granted_q[e]) != open_q[e];
      late[e] = wait_q[e] >= WaitMax;
      granted_total += 32'(granted_q[e]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(RetryCreditsExact, mismatch == '0)
  `BLR_CHECK(RetryHeldExact, 32'(held_q) == granted_total)
  `BLR_CHECK(RetryHeldBounded, 32'(held_q) <= TRACKERS)
  `BLR_CHECK(RetryGrantOwed, !grant_fire || owed_q[grant_index] != '0)
  `BLR_CHECK(RetryGrantWait, late == '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind blr_ingress_retry blr_ingress_retry_check u_retry_check (.*);
