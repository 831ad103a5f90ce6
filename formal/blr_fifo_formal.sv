// =============================================================================
// blr_fifo_formal.sv : proof harness for blr_fifo
// =============================================================================

module blr_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 in_valid_i,
    input logic [WIDTH-1:0]     in_data_i,
    input logic                 out_ready_i
);

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  blr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (),
      .in_data_i  (in_data_i),
      .out_valid_o(),
      .out_ready_i(out_ready_i),
      .out_data_o (),
      .count_o    ()
  );

endmodule
