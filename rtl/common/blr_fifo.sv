// =============================================================================
// blr_fifo.sv : flop FIFO with valid/ready ports
// =============================================================================

`include "blr_assert.svh"

module blr_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LastSlot = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FullCount = COUNT_W'(DEPTH);

  if (DEPTH == 0) begin : g_bad_depth
    $error("blr_fifo: DEPTH must be at least 1");
  end

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  logic               push;
  logic               pop;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic               in_ready_q;
  logic               out_valid_q;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_q && out_ready_i;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // Ready and valid come from flops. Ready stays low in reset and for the
  // first cycle after it, so nothing is accepted while the FIFO is in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      count_q     <= count_d;
      in_ready_q  <= count_d != FullCount;
      out_valid_q <= count_d != '0;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [DEPTH-1:0][WIDTH-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = slot_q[read_ptr_q];
  assign count_o     = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The assertion macros read rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `BLR_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `BLR_ASSERT(NoPushWhenFull, push |-> count_q != FullCount)
  `BLR_ASSERT(NoPopWhenEmpty, pop |-> count_q != '0)
  `BLR_ASSERT(NotReadyWhenFull, count_q == FullCount |-> !in_ready_q)
  `BLR_ASSERT(ValidMatchesCount, out_valid_q == (count_q != '0))
  `BLR_ASSERT(OutHeldUntilPop, out_valid_q && !out_ready_i |=> out_valid_q && $stable(out_data_o))
  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_count_range
    `BLR_ASSERT(CountInRange, count_q <= FullCount)
  end
  `BLR_COVER(Filled, count_q == FullCount)
  `BLR_COVER(PushAndPop, push && pop)
  /* verilator lint_on SYNCASYNCNET */

endmodule
