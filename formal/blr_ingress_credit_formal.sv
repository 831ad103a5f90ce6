// =============================================================================
// blr_ingress_credit_formal.sv : proof harness for blr_ingress_credit
// =============================================================================

module blr_ingress_credit_formal #(
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic arrive_i,
    input logic dequeue_i
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // The queue dequeues only a flit that it holds
  logic               accept;
  logic [COUNT_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(accept) - COUNT_W'(dequeue_i);
    end
  end

  always_comb begin
    if (rst_ni) assume (!dequeue_i || held_q != '0);
  end

  blr_ingress_credit #(
      .SLOTS(SLOTS)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .arrive_i   (arrive_i),
      .dequeue_i  (dequeue_i),
      .accept_o   (accept),
      .credit_o   ()
  );

endmodule
