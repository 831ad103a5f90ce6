// =============================================================================
// blr_tracker_sched.sv : round-robin request scheduler with output FIFO
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_sched #(
    parameter  int unsigned N       = 96,
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned LATENCY = 2,
    parameter  int unsigned DEPTH   = LATENCY + 2,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [      N-1:0] req_i,
    output logic [      N-1:0] grant_o,
    output logic [INDEX_W-1:0] grant_index_o,
    output logic               grant_valid_o,

    // Entry for the grant made LATENCY cycles earlier
    input  logic [WIDTH-1:0] push_data_i,
    output logic             push_o,

    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o,
    input  logic             out_ready_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = $clog2(DEPTH + LATENCY + 1);

  // ===========================================================================
  // Room in the FIFO for every grant still in flight
  // ===========================================================================
  logic               in_ready;
  logic [COUNT_W-1:0] count;
  logic [  SUM_W-1:0] inflight;
  logic               room;

  if (LATENCY == 0) begin : g_direct
    assign inflight = '0;
    assign push_o   = grant_valid_o;
  end else begin : g_pipe
    logic [LATENCY-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q <= (stage_q << 1) | LATENCY'(grant_valid_o);
      end
    end

    assign inflight = SUM_W'($countones(stage_q));
    assign push_o   = stage_q[LATENCY-1];
  end

  assign room = in_ready && ((SUM_W'(count) + inflight) < SUM_W'(DEPTH));

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  blr_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (room ? req_i : '0),
      .advance_i    (1'b1),
      .grant_o      (grant_o),
      .grant_index_o(grant_index_o),
      .grant_valid_o(grant_valid_o)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  blr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_o),
      .in_ready_o (in_ready),
      .in_data_i  (push_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(PushAccepted, push_o |-> in_ready)
  `BLR_ASSERT(OutStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
