// =============================================================================
// blr_egress_credit_formal.sv : proof harness for blr_egress_credit
// =============================================================================

module blr_egress_credit_formal
  import blr_pkg::*;
#(
    parameter int unsigned MESH_SLOTS = 31
) (
    input logic clk_i,
    input logic rst_ni,
    input logic credit_i,
    input logic take_i,
    input logic drain_i
);

  localparam int unsigned COUNT_W = $clog2(MESH_SLOTS + 1) + 1;

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Mesh stop: every slot is free, holds a flit, or has its credit at the slice
  logic               available;
  logic [COUNT_W-1:0] at_slice_q;
  logic [COUNT_W-1:0] in_mesh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_slice_q <= '0;
      in_mesh_q  <= '0;
    end else begin
      at_slice_q <= at_slice_q + COUNT_W'(credit_i) - COUNT_W'(take_i);
      in_mesh_q  <= in_mesh_q + COUNT_W'(take_i) - COUNT_W'(drain_i);
    end
  end

  // The mesh stop returns a credit only for a free slot, drains only a flit it
  // holds, and the egress takes a credit only while one is available.
  always_comb begin
    if (rst_ni) begin
      assume (!credit_i || 32'(at_slice_q) + 32'(in_mesh_q) < MESH_SLOTS);
      assume (!drain_i || in_mesh_q != '0);
      assume (!take_i || available);
    end
  end

  blr_egress_credit u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .credit_i   (credit_i),
      .take_i     (take_i),
      .available_o(available)
  );

endmodule
