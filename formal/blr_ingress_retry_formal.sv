// =============================================================================
// blr_ingress_retry_formal.sv : proof harness for blr_ingress_retry
// =============================================================================

module blr_ingress_retry_formal
  import blr_pkg::*;
#(
    parameter bit TRACKERS_FREED = 1'b0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   run_i,
    input logic       [TRK_W-1:0] free_cnt_i,
    input logic                   trk_wait_i,
    input logic                   wait_new_i,
    input logic      [NODE_W-1:0] retry_node_i,
    input req_class_e             retry_class_i,
    input logic                   retry_i,
    input logic      [NODE_W-1:0] credit_node_i,
    input req_class_e             credit_class_i,
    input logic                   use_credit_i,
    input logic                   grant_ready_i
);

  localparam int unsigned ENTRIES = (1 << NODE_W) * 2;
  localparam int unsigned ENTRY_W = NODE_W + 1;
  localparam int unsigned OWED_W = TXN_W + 1;
  localparam int unsigned REF_W = OWED_W + 1;
  localparam int unsigned AGE_W = $clog2(ENTRIES + 1);
  localparam logic [AGE_W-1:0] AgeMax = AGE_W'(ENTRIES);

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  logic                   has_credit;
  logic                   grant_valid;
  logic      [NODE_W-1:0] grant_node;
  req_class_e             grant_class;
  logic       [TRK_W-1:0] held_cnt;
  logic     [ENTRY_W-1:0] retried;
  logic     [ENTRY_W-1:0] granted;
  logic                   grant_fire;

  assign retried    = {retry_node_i, retry_class_i};
  assign granted    = {grant_node, grant_class};
  assign grant_fire = grant_valid && grant_ready_i;

  // ===========================================================================
  // Requesters
  // ===========================================================================
  // RetryAcks less grants per pair
  logic [ENTRIES-1:0][REF_W-1:0] owed_q;
  logic [ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [ENTRIES-1:0]            late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      age_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        owed_q[e] <= owed_q[e] + REF_W'(retry_i && retried == ENTRY_W'(e))
                     - REF_W'(grant_fire && granted == ENTRY_W'(e));
        if (owed_q[e] != '0 && !(grant_fire && granted == ENTRY_W'(e))) begin
          age_q[e] <= (age_q[e] == AgeMax) ? AgeMax : age_q[e] + 1'b1;
        end else begin
          age_q[e] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      late[e] = age_q[e] >= AgeMax;
    end
  end

  // A RetryAck of the new lane's head and a resend of the priority lane's head
  // may meet in one cycle, for the same pair or for two.
  always_comb begin
    if (rst_ni) begin
      assume (!retry_i || u_retry.owed_q[retried] != '1);
      assume (!use_credit_i || has_credit);
      assume (free_cnt_i <= TRK_W'(TRACKERS));
    end
  end

  // Trackers are freed so that more than RSVD_TRACKERS remain beyond the held
  // credits and a new request held back by the tracker table, nothing waits
  // for a BI tracker, and the egress takes every grant.
  if (TRACKERS_FREED) begin : g_freed
    always_comb begin
      if (rst_ni) begin
        assume (run_i && !trk_wait_i && grant_ready_i);
        assume (32'(free_cnt_i) > 32'(held_cnt) + RSVD_TRACKERS + 32'(wait_new_i));
      end
    end

    RetryGrantWithin : assert property (@(posedge clk_i) disable iff (!rst_ni) late == '0);
  end

  // The requesters' count of owed credits is the unit's own, which the
  // induction needs to relate the two
  logic [ENTRIES-1:0] owed_seen;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      owed_seen[e] = owed_q[e] == REF_W'(u_retry.owed_q[e]);
    end
  end

  RetryOwedSeen : assert property (@(posedge clk_i) disable iff (!rst_ni) &owed_seen);

  blr_ingress_retry u_retry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .free_cnt_i   (free_cnt_i),
      .trk_wait_i   (trk_wait_i),
      .wait_new_i   (wait_new_i),
      .retry_node_i  (retry_node_i),
      .retry_class_i (retry_class_i),
      .retry_i       (retry_i),
      .credit_node_i (credit_node_i),
      .credit_class_i(credit_class_i),
      .use_credit_i  (use_credit_i),
      .has_credit_o (has_credit),
      .admit_o      (),
      .grant_valid_o(grant_valid),
      .grant_node_o (grant_node),
      .grant_class_o(grant_class),
      .grant_ready_i(grant_ready_i),
      .held_cnt_o   (held_cnt),
      .owed_o       ()
  );

endmodule
