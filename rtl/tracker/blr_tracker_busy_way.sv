// =============================================================================
// blr_tracker_busy_way.sv : busy-way CAM over reserved ways
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_busy_way
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  [NODES-1:0] rsv_i,
    input way_t  [NODES-1:0] way_i,
    input line_t [NODES-1:0] line_i,

    input  set_t            bw_set_i,
    output logic [WAYS-1:0] bw_mask_o
);

  // ===========================================================================
  // Search (P1) and registered mask (P2)
  // ===========================================================================
  logic [WAYS-1:0] node_mask[NODES];
  logic [WAYS-1:0] mask_d;
  logic [WAYS-1:0] mask_q;

  for (genvar k = 0; k < NODES; k++) begin : g_node
    assign node_mask[k] = (rsv_i[k] && (line_i[k].set == bw_set_i)) ? (WAYS'(1) << way_i[k]) : '0;
  end

  always_comb begin
    mask_d = '0;
    for (int k = 0; k < NODES; k++) begin
      mask_d |= node_mask[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_d;
    end
  end

  assign bw_mask_o = mask_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  // Two owners of one way of one set are in the same chain, for example a
  // reader that hit the way and the BI placed behind it. A reservation is
  // checked against all others in the cycle it appears.
  logic [NODES-1:0] rsv_seen_q;
  logic             double_rsv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_seen_q <= '0;
    end else begin
      rsv_seen_q <= rsv_i;
    end
  end

  always_comb begin
    double_rsv = 1'b0;
    for (int a = 0; a < NODES; a++) begin
      if (rsv_i[a] && !rsv_seen_q[a]) begin
        for (int b = 0; b < NODES; b++) begin
          if (b != a && rsv_i[b] && line_i[a].set == line_i[b].set && way_i[a] == way_i[b] &&
              line_i[a].tag != line_i[b].tag) begin
            double_rsv = 1'b1;
          end
        end
      end
    end
  end

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(OneLinePerWay, !double_rsv)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
