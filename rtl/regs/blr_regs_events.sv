// =============================================================================
// blr_regs_events.sv : wrapping event counters
// =============================================================================

`include "blr_assert.svh"

module blr_regs_events
  import blr_pkg::*;
#(
    parameter int unsigned COUNTERS  = EVENTS,
    parameter int unsigned INC_W     = EVT_INC_W,
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [COUNTERS-1:0][    INC_W-1:0] inc_i,
    input  logic                               freeze_i,
    input  logic                               clear_i,
    output logic [COUNTERS-1:0][COUNTER_W-1:0] count_o
);

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_d;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

  always_comb begin
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      if (clear_i) begin
        count_d[counter] = '0;
      end else if (freeze_i) begin
        count_d[counter] = count_q[counter];
      end else begin
        count_d[counter] = count_q[counter] + COUNTER_W'(inc_i[counter]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(IncKnown_A, inc_i)
  `BLR_ASSERT(FrozenHolds_A, clear_i || !freeze_i || count_d == count_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
