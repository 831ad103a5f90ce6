// =============================================================================
// blr_ingress_credit.sv : inbound link credits of one lane
// =============================================================================

`include "blr_assert.svh"

module blr_ingress_credit #(
    parameter int unsigned SLOTS = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    input  logic arrive_i,
    input  logic dequeue_i,
    output logic accept_o,
    output logic credit_o
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam logic [COUNT_W-1:0] ALL_SLOTS = COUNT_W'(SLOTS);

  // pending: slots whose credit is still to be returned
  // link: credits held by the sender
  // stored: flits accepted and not yet dequeued
  logic [COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] link_q;
  logic [COUNT_W-1:0] stored_q;
  logic               give;
  logic               credit_q;

  assign give     = init_done_i && pending_q != '0;
  assign accept_o = arrive_i && link_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= ALL_SLOTS;
      link_q    <= '0;
      stored_q  <= '0;
      credit_q  <= 1'b0;
    end else begin
      pending_q <= pending_q - COUNT_W'(give) + COUNT_W'(dequeue_i);
      link_q    <= link_q + COUNT_W'(give) - COUNT_W'(accept_o);
      stored_q  <= stored_q + COUNT_W'(accept_o) - COUNT_W'(dequeue_i);
      credit_q  <= give;
    end
  end

  assign credit_o = credit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ArriveKnown_A, arrive_i)
  `BLR_ASSERT(FlitHasCredit_A, !arrive_i || link_q != '0)
  `BLR_ASSERT(DequeueHasFlit_A, !dequeue_i || stored_q != '0)
  `BLR_ASSERT(SlotsConserved_A, 32'(pending_q) + 32'(link_q) + 32'(stored_q) == SLOTS)
  `BLR_ASSERT(NoCreditBeforeInit_A, !credit_o || $past(init_done_i))
  `BLR_COVER(AllCreditsOut_C, link_q == ALL_SLOTS)
  /* verilator lint_on SYNCASYNCNET */

endmodule
