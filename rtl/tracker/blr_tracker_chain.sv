// =============================================================================
// blr_tracker_chain.sv : hazard CAM and same-line chains
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_chain
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Append of a new tracker (allocation stage A1)
    input logic              join_valid_i,
    input logic  [TRK_W-1:0] join_id_i,
    input line_t             join_line_i,

    // Placement of a new BI (P5)
    input logic                  bi_valid_i,
    input logic  [HOME_ID_W-1:0] bi_id_i,
    input line_t                 bi_line_i,

    // Entry status
    input logic [NODES-1:0] passed_i,
    input logic [NODES-1:0] done_i,

    // Chain state
    output logic [NODES-1:0] live_o,
    output logic [NODES-1:0] active_o,
    output logic [NODES-1:0] retire_o,
    output logic [TRACKERS-1:0] bi_match_o,
    output line_t [NODES-1:0] line_o
);

  // ===========================================================================
  // Node state
  // ===========================================================================
  line_t                 line_q      [NODES];
  logic  [HOME_ID_W-1:0] next_q      [NODES];
  logic  [    NODES-1:0] live_d;
  logic  [    NODES-1:0] live_q;
  logic  [    NODES-1:0] active_d;
  logic  [    NODES-1:0] active_q;
  logic  [    NODES-1:0] tail_d;
  logic  [    NODES-1:0] tail_q;

  // ===========================================================================
  // CAM ports
  // ===========================================================================
  logic  [    NODES-1:0] tail_match;
  logic  [    NODES-1:0] bi_match;
  logic  [    NODES-1:0] head_onehot;

  for (genvar k = 0; k < NODES; k++) begin : g_cam
    assign tail_match[k] = join_valid_i && live_q[k] && tail_q[k] && (line_q[k] == join_line_i);
    assign bi_match[k]   = bi_valid_i && live_q[k] && (line_q[k] == bi_line_i);
  end

  assign head_onehot = bi_match & active_q;

  // Head of the BI's line
  logic                 any_head;
  logic                 head_passed;
  logic                 head_tail;
  logic [HOME_ID_W-1:0] head_id;
  logic [HOME_ID_W-1:0] head_next;

  assign any_head    = |head_onehot;
  assign head_passed = |(head_onehot & passed_i);
  assign head_tail   = |(head_onehot & tail_q);

  blr_onehot_to_bin #(
      .N(NODES)
  ) u_head_index (
      .onehot_i(head_onehot),
      .bin_o   (head_id)
  );

  assign head_next = next_q[head_id];

  // ===========================================================================
  // Retirement
  // ===========================================================================
  // A tail retires at once. A node with a successor takes the single handoff
  // port, which wakes the successor through its next pointer. The head of a
  // line that gets a BI this cycle waits one cycle, so the placement sees a
  // stable head. The block is applied after the arbiter to keep the CAM off
  // the arbiter's path, and a blocked grant is simply lost for that cycle.
  logic [    NODES-1:0] block;
  logic [    NODES-1:0] handoff_req;
  logic [    NODES-1:0] handoff_grant;
  logic [HOME_ID_W-1:0] handoff_index;
  logic                 handoff_valid;
  logic [HOME_ID_W-1:0] successor;
  logic [    NODES-1:0] retire;
  logic                 handoff;

  assign block       = head_onehot;
  assign handoff_req = done_i & live_q & ~tail_q;

  blr_rr_arb #(
      .N(NODES)
  ) u_handoff_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (handoff_req),
      .advance_i    (1'b1),
      .grant_o      (handoff_grant),
      .grant_index_o(handoff_index),
      .grant_valid_o(handoff_valid)
  );

  assign successor = next_q[handoff_index];
  assign retire    = done_i & live_q & ~block & (tail_q | handoff_grant);
  assign handoff   = handoff_valid && !block[handoff_index];

  // ===========================================================================
  // Append and BI placement
  // ===========================================================================
  // When the new tracker and the new BI share a line and the BI becomes the
  // tail, the tracker is appended behind the BI, because the BI goes right
  // after the last tracker whose pass is done.
  logic                 same_line;
  logic                 behind_bi;
  logic                 tail_stays;
  logic                 join_active;
  logic                 bi_active;
  logic                 bi_tail;
  logic [HOME_ID_W-1:0] bi_next;

  assign same_line   = join_valid_i && bi_valid_i && (join_line_i == bi_line_i);
  assign behind_bi   = same_line && (!any_head || (head_passed && head_tail));
  assign tail_stays  = |(tail_match & ~retire);
  assign join_active = !same_line && !tail_stays;

  // BI alone, behind a head whose pass is done, or ahead of the head
  always_comb begin
    if (!any_head) begin
      bi_active = 1'b1;
      bi_tail   = !behind_bi;
      bi_next   = HOME_ID_W'(join_id_i);
    end else if (head_passed) begin
      bi_active = 1'b0;
      bi_tail   = !behind_bi && head_tail;
      bi_next   = behind_bi ? HOME_ID_W'(join_id_i) : head_next;
    end else begin
      bi_active = 1'b1;
      bi_tail   = 1'b0;
      bi_next   = head_id;
    end
  end

  // ===========================================================================
  // Node update
  // ===========================================================================
  for (genvar k = 0; k < NODES; k++) begin : g_node
    logic join_here;
    logic bi_here;
    logic wake;
    logic demote;
    logic link_join;
    logic link_bi;

    assign join_here = join_valid_i && (HOME_ID_W'(join_id_i) == HOME_ID_W'(k));
    assign bi_here   = bi_valid_i && (bi_id_i == HOME_ID_W'(k));
    assign wake      = handoff && (successor == HOME_ID_W'(k));
    assign demote    = head_onehot[k] && !head_passed;
    assign link_join = tail_match[k] && !behind_bi;
    assign link_bi   = head_onehot[k] && head_passed;

    always_comb begin
      live_d[k] = (live_q[k] && !retire[k]) || join_here || bi_here;

      if (join_here) begin
        active_d[k] = join_active;
      end else if (bi_here) begin
        active_d[k] = bi_active;
      end else if (demote) begin
        active_d[k] = 1'b0;
      end else begin
        active_d[k] = (active_q[k] && !retire[k]) || wake;
      end

      if (join_here) begin
        tail_d[k] = 1'b1;
      end else if (bi_here) begin
        tail_d[k] = bi_tail;
      end else if (link_join || link_bi) begin
        tail_d[k] = 1'b0;
      end else begin
        tail_d[k] = tail_q[k];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_q[k] <= '0;
      end else if (bi_here) begin
        next_q[k] <= bi_next;
      end else if (link_join) begin
        next_q[k] <= HOME_ID_W'(join_id_i);
      end else if (link_bi) begin
        next_q[k] <= bi_id_i;
      end
    end

    // The line of a free node is never compared, so it needs no reset.
    always_ff @(posedge clk_i) begin
      if (join_here) begin
        line_q[k] <= join_line_i;
      end else if (bi_here) begin
        line_q[k] <= bi_line_i;
      end
    end

    assign line_o[k] = line_q[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      active_q <= '0;
      tail_q   <= '0;
    end else begin
      live_q   <= live_d;
      active_q <= active_d;
      tail_q   <= tail_d;
    end
  end

  assign live_o = live_q;
  assign active_o = active_q;
  assign retire_o = retire;
  assign bi_match_o = bi_match[TRACKERS-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(JoinToFreeNode, join_valid_i |-> !live_q[join_id_i])
  `BLR_ASSERT(BiToFreeNode, bi_valid_i |-> !live_q[bi_id_i])
  `BLR_ASSERT(JoinAndBiDistinct, join_valid_i && bi_valid_i |-> HOME_ID_W'(join_id_i) != bi_id_i)
  `BLR_ASSERT(OneTailPerLine, $onehot0(tail_match))
  `BLR_ASSERT(OneHeadPerLine, $onehot0(head_onehot))
  `BLR_ASSERT(RetireOnlyActive, (retire & ~active_q) == '0)
  `BLR_ASSERT(ActiveOnlyLive, (active_q & ~live_q) == '0)
  `BLR_ASSERT(DoneOnlyActive, (done_i & live_q & ~active_q) == '0)
  `BLR_ASSERT_KNOWN(LiveKnown, {live_q, active_q, tail_q})

`ifndef BLR_NO_SVA
  // Whole-table chain checks, simulation only. A node that has just become
  // an active head or a tail is compared with every other node, which covers
  // every way two heads or two tails of one line could arise.
  logic [NODES-1:0] active_seen_q;
  logic [NODES-1:0] tail_seen_q;
  logic             two_heads;
  logic             two_tails;
  logic             bad_link;
  logic             two_preds;
  logic             head_mismatch;
  logic [NODES-1:0] has_pred;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_seen_q <= '0;
      tail_seen_q   <= '0;
    end else begin
      active_seen_q <= active_q & live_q;
      tail_seen_q   <= tail_q & live_q;
    end
  end

  always_comb begin
    two_heads     = 1'b0;
    two_tails     = 1'b0;
    bad_link      = 1'b0;
    two_preds     = 1'b0;
    head_mismatch = 1'b0;
    has_pred      = '0;
    for (int a = 0; a < NODES; a++) begin
      if (live_q[a] && !tail_q[a]) begin
        if (int'(next_q[a]) >= NODES) begin
          bad_link = 1'b1;
        end else begin
          if (!live_q[next_q[a]] || line_q[next_q[a]] != line_q[a]) bad_link = 1'b1;
          if (has_pred[next_q[a]]) two_preds = 1'b1;
          has_pred[next_q[a]] = 1'b1;
        end
      end
      if (live_q[a] && ((active_q[a] && !active_seen_q[a]) || (tail_q[a] && !tail_seen_q[a]))) begin
        for (int b = 0; b < NODES; b++) begin
          if (b != a && live_q[b] && line_q[b] == line_q[a]) begin
            if (active_q[a] && active_q[b]) two_heads = 1'b1;
            if (tail_q[a] && tail_q[b]) two_tails = 1'b1;
          end
        end
      end
    end
    for (int a = 0; a < NODES; a++) begin
      if (live_q[a] && (active_q[a] == has_pred[a])) head_mismatch = 1'b1;
    end
  end

  `BLR_ASSERT(OneActivePerLine, !two_heads)
  `BLR_ASSERT(OneChainTailPerLine, !two_tails)
  `BLR_ASSERT(LinksStayOnLine, !bad_link)
  `BLR_ASSERT(AtMostOnePredecessor, !two_preds)
  `BLR_ASSERT(HeadIffNoPredecessor, !head_mismatch)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
