// =============================================================================
// blr_power_sleep.sv : light sleep of the tag and SF macros
// =============================================================================

`include "blr_assert.svh"

module blr_power_sleep
  import blr_pkg::*;
  import blr_power_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [SLEEP_IDLE_W-1:0] sleep_idle_i,
    input  logic                    activity_i,
    input  logic                    force_i,
    output logic                    sleep_o,
    output logic                    block_o
);

  localparam int unsigned MinW = $clog2(ARRAY_SLEEP_MIN + 1);
  localparam int unsigned CountW = (SLEEP_IDLE_W > MinW) ? SLEEP_IDLE_W : MinW;

  // ===========================================================================
  // Idle count
  // ===========================================================================
  // A pass is picked only while something is active, and the shortest sleep
  // wait is longer than a pass, so no pass in flight meets a sleeping macro.
  logic              sleep_q;
  logic              sleep_past_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] threshold;

  always_comb begin
    threshold = CountW'(sleep_idle_i);
    if (threshold < CountW'(ARRAY_SLEEP_MIN)) begin
      threshold = CountW'(ARRAY_SLEEP_MIN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= 1'b0;
      count_q <= '0;
    end else if (activity_i || sleep_idle_i == '0) begin
      sleep_q <= 1'b0;
      count_q <= '0;
    end else if (!sleep_q) begin
      if (count_q + 1'b1 >= threshold) begin
        sleep_q <= 1'b1;
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Wake window
  // ===========================================================================
  // A pick in cycle T reads the macro in T+1, which is legal only when sleep
  // was low in T-1 and T as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_past_q <= 1'b0;
    end else begin
      sleep_past_q <= sleep_o;
    end
  end

  assign sleep_o = sleep_q || force_i;
  assign block_o = sleep_o || sleep_past_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ActivityKnown, {activity_i, force_i})
  `BLR_ASSERT(SleepNeedsQuiet, $rose(sleep_q) |-> $past(!activity_i))
  `BLR_ASSERT(WakeOnActivity, sleep_q && activity_i |=> !sleep_q)
  `BLR_ASSERT(BlockCoversWake, $fell(sleep_o) |-> block_o)
  `BLR_COVER(SleepEntered, $rose(sleep_q))
  /* verilator lint_on SYNCASYNCNET */

endmodule
