// =============================================================================
// blr_regs_err_log.sv : first-error syndrome log of one class
// =============================================================================

`include "blr_assert.svh"

module blr_regs_err_log
  import blr_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned COUNT_W = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  err_report_t [  PORTS-1:0] err_i,
    input  logic        [  PORTS-1:0] hit_i,
    input  logic                      clear_i,
    output logic                      valid_o,
    output logic                      overflow_o,
    output err_report_t               first_o,
    output logic        [COUNT_W-1:0] count_o,
    output logic                      event_o
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned SUM_W = $clog2(PORTS + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic                      valid_d;
  logic                      valid_q;
  logic                      overflow_d;
  logic                      overflow_q;
  err_report_t               first_d;
  err_report_t               first_q;
  logic        [COUNT_W-1:0] count_d;
  logic        [COUNT_W-1:0] count_q;

  logic                      any_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index selects the report, so the one-hot form is left unused
  logic        [  PORTS-1:0] first_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ PORT_W-1:0] first_index;
  logic        [  SUM_W-1:0] hits;
  logic        [  COUNT_W:0] count_sum;

  // First report of the class
  blr_prio_enc #(
      .N(PORTS)
  ) u_first (
      .in_i    (hit_i),
      .onehot_o(first_onehot),
      .index_o (first_index),
      .valid_o (any_hit)
  );

  always_comb begin
    hits = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      hits += SUM_W'(hit_i[port]);
    end
  end

  // Clear first, so that a report in the clearing cycle is kept
  always_comb begin
    valid_d    = valid_q & ~clear_i;
    overflow_d = overflow_q & ~clear_i;
    first_d    = first_q;
    count_d    = clear_i ? '0 : count_q;
    count_sum  = {1'b0, count_d} + (COUNT_W + 1)'(hits);

    if (any_hit) begin
      if (valid_d) begin
        overflow_d = 1'b1;
      end else begin
        valid_d    = 1'b1;
        overflow_d = overflow_d | (hits > SUM_W'(1));
        first_d    = err_i[first_index];
      end
      count_d = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      overflow_q <= 1'b0;
      first_q    <= '0;
      count_q    <= '0;
      event_o    <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      overflow_q <= overflow_d;
      first_q    <= first_d;
      count_q    <= count_d;
      event_o    <= any_hit;
    end
  end

  assign valid_o    = valid_q;
  assign overflow_o = overflow_q;
  assign first_o    = first_q;
  assign count_o    = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(HitIsReport_A, (hit_i & ~err_valid(err_i)) == '0)
  `BLR_ASSERT(OverflowNeedsValid_A, !overflow_q || valid_q)
  `BLR_ASSERT(CountCoversLog_A, !valid_q || count_q != '0)
  `BLR_ASSERT(CountNeverWraps_A, clear_i || count_d >= count_q)
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [PORTS-1:0] err_valid(input err_report_t [PORTS-1:0] reports);
    for (int unsigned port = 0; port < PORTS; port++) begin
      err_valid[port] = reports[port].valid;
    end
  endfunction

endmodule
