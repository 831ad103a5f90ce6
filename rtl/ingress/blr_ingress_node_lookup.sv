// =============================================================================
// blr_ingress_node_lookup.sv : node ID to cluster index
// =============================================================================

module blr_ingress_node_lookup
  import blr_pkg::*;
(
    input  node_map_t [ CLUSTERS-1:0] node_map_i,
    input  logic      [   NODE_W-1:0] node_i,
    output logic                      is_cluster_o,
    output logic      [CLUSTER_W-1:0] cluster_o
);

  logic [CLUSTERS-1:0] match;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index is what the lookup returns, so the one-hot form is left unused
  logic [CLUSTERS-1:0] match_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_match
    assign match[cluster] = node_map_i[cluster].valid && node_map_i[cluster].node == node_i;
  end

  // A node mapped twice resolves to the lower cluster
  blr_prio_enc #(
      .N(CLUSTERS)
  ) u_first (
      .in_i    (match),
      .onehot_o(match_onehot),
      .index_o (cluster_o),
      .valid_o (is_cluster_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (!is_cluster_o || node_map_i[cluster_o].node == node_i)
    else $error("%m: cluster does not map the node");
  end
`endif

endmodule
