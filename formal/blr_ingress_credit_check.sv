// =============================================================================
// blr_ingress_credit_check.sv : inbound credit conservation checker
// =============================================================================

`include "blr_check.svh"

module blr_ingress_credit_check #(
    parameter  int unsigned SLOTS   = 8,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               accept_o,
    input logic               dequeue_i,
    input logic               credit_o,
    input logic [COUNT_W-1:0] pending_q,
    input logic [COUNT_W-1:0] link_q,
    input logic [COUNT_W-1:0] stored_q
);

  localparam int unsigned REF_W = COUNT_W + 1;

  // ===========================================================================
  // Port-level counts
  // ===========================================================================
  // sender: credit pulses seen less flits accepted
  // queue: flits accepted less flits dequeued
  logic [REF_W-1:0] sender_q;
  logic [REF_W-1:0] queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sender_q <= '0;
      queue_q  <= '0;
    end else begin
      sender_q <= sender_q + REF_W'(credit_o) - REF_W'(accept_o);
      queue_q  <= queue_q + REF_W'(accept_o) - REF_W'(dequeue_i);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(CreditSlotsConserved, 32'(pending_q) + 32'(link_q) + 32'(stored_q) == SLOTS)
  `BLR_CHECK(CreditSenderExact, REF_W'(link_q) == sender_q + REF_W'(credit_o))
  `BLR_CHECK(CreditQueueExact, REF_W'(stored_q) == queue_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind blr_ingress_credit blr_ingress_credit_check #(.SLOTS(SLOTS)) u_credit_check (.*);
