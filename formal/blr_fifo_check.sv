// =============================================================================
// blr_fifo_check.sv : FIFO order and occupancy checker
// =============================================================================

`include "blr_check.svh"

module blr_fifo_check #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic [  WIDTH-1:0] in_data_i,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);

  localparam logic [COUNT_W-1:0] FullCount = COUNT_W'(DEPTH);

  // ===========================================================================
  // Shift-register reference queue
  // ===========================================================================
  logic                         push;
  logic                         pop;
  logic [COUNT_W-1:0]           fill_q;
  logic [  DEPTH-1:0][WIDTH-1:0] shadow_d;
  logic [  DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic [COUNT_W-1:0]           slot;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;
  assign slot = fill_q - COUNT_W'(pop);

  always_comb begin
    shadow_d = shadow_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
        shadow_d[i] = shadow_q[i+1];
      end
    end
    if (push && slot < FullCount) begin
      shadow_d[slot] = in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_q <= shadow_d;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(FifoNoOverflow, !push || fill_q != FullCount)
  `BLR_CHECK(FifoNoUnderflow, !pop || fill_q != '0)
  `BLR_CHECK(FifoCountExact, count_o == fill_q)
  `BLR_CHECK(FifoValidExact, out_valid_o == (fill_q != '0))
  `BLR_CHECK(FifoOrder, !out_valid_o || out_data_o == shadow_q[0])
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind blr_fifo blr_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (.*);
