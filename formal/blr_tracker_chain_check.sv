// =============================================================================
// blr_tracker_chain_check.sv : same-line order checker for the hazard chains
// =============================================================================

`include "blr_check.svh"

module blr_tracker_chain_check
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 join_valid_i,
    input logic [    TRK_W-1:0] join_id_i,
    input line_t                join_line_i,
    input logic                 bi_valid_i,
    input logic [HOME_ID_W-1:0] bi_id_i,
    input logic [    NODES-1:0] live_q,
    input logic [    NODES-1:0] active_q,
    input logic [    NODES-1:0] retire,
    input logic [    NODES-1:0] tail_q,
    input logic [HOME_ID_W-1:0] next_q      [NODES],
    input line_t                line_q      [NODES]
);

  // ===========================================================================
  // Requests ahead of each request
  // ===========================================================================
  // A request joins behind every live request of its line. Each bit clears
  // when that request retires, and none may be left once the request is
  // active.
  logic [TRACKERS-1:0][TRACKERS-1:0] ahead_q;
  logic [TRACKERS-1:0]               early;
  logic                              two_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      for (int unsigned k = 0; k < TRACKERS; k++) begin
        if (join_valid_i && join_id_i == TRK_W'(k)) begin
          for (int unsigned j = 0; j < TRACKERS; j++) begin
            ahead_q[k][j] <= live_q[j] && !retire[j] && line_q[j] == join_line_i;
          end
        end else if (bi_valid_i && bi_id_i == HOME_ID_W'(k)) begin
          ahead_q[k] <= '0;
        end else begin
          ahead_q[k] <= ahead_q[k] & ~retire[TRACKERS-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < TRACKERS; k++) begin
      early[k] = live_q[k] && active_q[k] && ahead_q[k] != '0;
    end
  end

  // ===========================================================================
  // Active nodes
  // ===========================================================================
  always_comb begin
    two_active = 1'b0;
    for (int unsigned a = 0; a < NODES; a++) begin
      for (int unsigned b = a + 1; b < NODES; b++) begin
        if (live_q[a] && active_q[a] && live_q[b] && active_q[b] && line_q[a] == line_q[b]) begin
          two_active = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  `BLR_CHECK(ChainOneActive, !two_active)
  `BLR_CHECK(ChainArrivalOrder, early == '0)
  `BLR_CHECK(ChainRetireActive, (retire & ~(live_q & active_q)) == '0)
  /* verilator lint_on SYNCASYNCNET */

`ifdef BLR_CHAIN_LEMMAS
  // ===========================================================================
  // Induction lemmas
  // ===========================================================================
  // The chains are linked lists in request order. These lemmas hold the
  // induction to reachable chains. They compare every pair of nodes and walk
  // every chain, which is too slow for the full table in simulation, where
  // the unit's own chain assertions stand in.
  logic [NODES-1:0]            has_pred;
  logic                        two_preds;
  logic                        bad_link;
  logic                        bad_head;
  logic                        two_tails;
  logic [NODES-1:0][NODES-1:0] precedes;
  logic                        bad_order;

  always_comb begin
    has_pred  = '0;
    two_preds = 1'b0;
    bad_link  = 1'b0;
    bad_head  = 1'b0;
    two_tails = 1'b0;
    precedes    = '0;
    bad_order = 1'b0;

    // links
    for (int unsigned a = 0; a < NODES; a++) begin
      if (live_q[a] && !tail_q[a]) begin
        if (32'(next_q[a]) >= NODES) begin
          bad_link = 1'b1;
        end else begin
          if (!live_q[next_q[a]] || line_q[next_q[a]] != line_q[a]) bad_link = 1'b1;
          if (has_pred[next_q[a]]) two_preds = 1'b1;
          has_pred[next_q[a]] = 1'b1;
          precedes[a][next_q[a]] = 1'b1;
        end
      end
    end

    // heads and tails
    for (int unsigned a = 0; a < NODES; a++) begin
      if (live_q[a] && active_q[a] == has_pred[a]) bad_head = 1'b1;
      for (int unsigned b = a + 1; b < NODES; b++) begin
        if (live_q[a] && tail_q[a] && live_q[b] && tail_q[b] && line_q[a] == line_q[b]) begin
          two_tails = 1'b1;
        end
      end
    end

    // order along each chain: closure of the links, no node precedes itself
    for (int unsigned step = 0; step < NODES; step++) begin
      for (int unsigned a = 0; a < NODES; a++) begin
        for (int unsigned b = 0; b < NODES; b++) begin
          for (int unsigned c = 0; c < NODES; c++) begin
            if (precedes[a][b] && precedes[b][c]) precedes[a][c] = 1'b1;
          end
        end
      end
    end
    for (int unsigned a = 0; a < NODES; a++) begin
      if (precedes[a][a]) bad_order = 1'b1;
      for (int unsigned k = 0; k < TRACKERS; k++) begin
        if (a < TRACKERS && ahead_q[k][a] && !precedes[a][k]) bad_order = 1'b1;
      end
    end
  end

  `BLR_CHECK(ChainLinksOnLine, !bad_link)
  `BLR_CHECK(ChainOnePredecessor, !two_preds)
  `BLR_CHECK(ChainHeadNoPredecessor, !bad_head)
  `BLR_CHECK(ChainOneTail, !two_tails)
  `BLR_CHECK(ChainAheadLinked, !bad_order)
`endif

endmodule

bind blr_tracker_chain blr_tracker_chain_check u_chain_check (.*);
