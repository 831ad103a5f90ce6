// =============================================================================
// blr_ingress_req.sv : REQ queue, classification and admission
// =============================================================================

`include "blr_assert.svh"

module blr_ingress_req
  import blr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [  NODE_W-1:0] node_id_i,
    input logic                     init_done_i,
    input logic                     run_i,
    input node_map_t [CLUSTERS-1:0] node_map_i,

    // Fabric REQ in
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_crd_o,

    // Tracker allocation
    output logic                   alloc_valid_o,
    output alloc_req_t             alloc_req_o,
    input  logic                   alloc_ready_i,
    input  logic       [TRK_W-1:0] free_cnt_i,
    output logic       [TRK_W-1:0] held_cnt_o,
    input  logic                   trk_wait_i,

    // RetryAck, PCrdGrant and error Comp to the egress
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    output err_report_t err_o,
    output logic        evt_retry_o,
    output logic        evt_pcrd_grant_o,
    output logic        evt_req_accept_o,
    output logic        busy_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(REQ_SLOTS + 1);
  localparam int unsigned GRANT_DEPTH = 2;
  localparam int unsigned GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned HEAD_RSP_DEPTH = 4;
  localparam int unsigned HEAD_RSP_COUNT_W = $clog2(HEAD_RSP_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(RETRY_WAIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_FULL = WAIT_W'(RETRY_WAIT);

  // Syndrome of ERR_BAD_REQ: reason in [7:6], source node in [5:0]
  typedef enum logic [1:0] {
    BAD_OPCODE    = 2'd0,
    BAD_SOURCE    = 2'd1,
    BAD_NO_CREDIT = 2'd2
  } bad_req_e;

  typedef enum logic [1:0] {
    ACT_ALLOC,
    ACT_RETRY,
    ACT_ERROR,
    ACT_WAIT
  } action_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                               accept;
  logic                               queue_ready;
  logic                               queue_valid;
  req_flit_t                          queue_flit;
  logic                               queue_pop;
  logic        [   QUEUE_COUNT_W-1:0] queue_count;
  logic                               arrive_urgent;
  logic                               leave_urgent;
  logic        [   QUEUE_COUNT_W-1:0] urgent_cnt_d;
  logic        [   QUEUE_COUNT_W-1:0] urgent_cnt_q;
  logic                               urgent_behind_q;

  logic                               src_is_cluster;
  logic        [       CLUSTER_W-1:0] src_cluster;
  logic                               tgt_is_cluster;
  logic        [       CLUSTER_W-1:0] tgt_cluster;
  logic                               known_opcode;
  logic                               any_source;
  req_class_e                         queue_class;

  logic                               head_valid_q;
  alloc_req_t                         head_q;
  logic                               head_legal_q;
  bad_req_e                           head_reason_q;
  logic                               head_done;
  logic                               resend;
  logic                               head_fail;
  logic                               answer_now;
  logic        [          WAIT_W-1:0] wait_d;
  logic        [          WAIT_W-1:0] wait_q;

  action_e                            action;
  logic                               offered_q;
  logic                               wait_new_q;
  logic                               alloc_fire;
  logic                               head_rsp_want;
  logic                               head_rsp_fire;

  logic                               has_credit;
  logic        [                 1:0] admit;
  logic                               retry;
  logic                               use_credit;
  logic                               grant_valid;
  logic        [          NODE_W-1:0] grant_node;
  req_class_e                         grant_class;
  logic                               grant_fire;
  logic                               owed;

  rsp_flit_t                          grant_flit;
  logic                               grant_slot_ready;
  logic                               grant_out_valid;
  rsp_flit_t                          grant_out_flit;
  logic                               grant_out_ready;
  logic        [   GRANT_COUNT_W-1:0] grant_count;
  rsp_flit_t                          head_rsp_flit;
  logic                               head_rsp_slot_ready;
  logic                               head_rsp_out_valid;
  rsp_flit_t                          head_rsp_out_flit;
  logic                               head_rsp_out_ready;
  logic        [HEAD_RSP_COUNT_W-1:0] head_rsp_count;
  logic                               pick_grant;
  logic                               pick_grant_q;
  logic                               locked_q;
  logic                               last_grant_q;
  logic                               bad_request;

  err_report_t                        err_q;
  logic                               evt_retry_q;
  logic                               evt_grant_q;
  logic                               evt_accept_q;

  // ===========================================================================
  // Link credits and queue
  // ===========================================================================
  blr_ingress_credit #(
      .SLOTS(REQ_SLOTS)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .arrive_i   (req_valid_i),
      .dequeue_i  (head_done),
      .accept_o   (accept),
      .credit_o   (req_crd_o)
  );

  blr_fifo #(
      .WIDTH($bits(req_flit_t)),
      .DEPTH(REQ_SLOTS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (queue_ready),
      .in_data_i  (req_flit_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_flit),
      .count_o    (queue_count)
  );

  // Eviction requests and resends queued behind the head
  // The count follows the FIFO contents, so the flag registered from it is
  // exact in every cycle and keeps the slot decode off the head's path.
  assign arrive_urgent = accept &&
      (req_flit_i.opcode inside {REQ_WRITE_BACK, REQ_EVICT} || !req_flit_i.allow_retry);
  assign leave_urgent = queue_pop && (queue_class == CLASS_EVICTION || !queue_flit.allow_retry);
  assign urgent_cnt_d = urgent_cnt_q + QUEUE_COUNT_W'(arrive_urgent) -
      QUEUE_COUNT_W'(leave_urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_cnt_q    <= '0;
      urgent_behind_q <= 1'b0;
    end else begin
      urgent_cnt_q    <= urgent_cnt_d;
      urgent_behind_q <= urgent_cnt_d != '0;
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================
  blr_ingress_node_lookup u_src_lookup (
      .node_map_i  (node_map_i),
      .node_i      (queue_flit.src_id),
      .is_cluster_o(src_is_cluster),
      .cluster_o   (src_cluster)
  );

  blr_ingress_node_lookup u_tgt_lookup (
      .node_map_i  (node_map_i),
      .node_i      (queue_flit.stash_tgt),
      .is_cluster_o(tgt_is_cluster),
      .cluster_o   (tgt_cluster)
  );

  assign known_opcode = queue_flit.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE, REQ_WRITE_BACK, REQ_EVICT, REQ_WRITE_UNIQUE, REQ_STASH_WRITE};
  assign any_source = queue_flit.opcode inside {REQ_WRITE_UNIQUE, REQ_STASH_WRITE};
  assign queue_class = (queue_flit.opcode inside {REQ_WRITE_BACK, REQ_EVICT}) ? CLASS_EVICTION :
      CLASS_NORMAL;

  // ===========================================================================
  // Head register
  // ===========================================================================
  assign head_done = alloc_fire || head_rsp_fire;
  assign queue_pop = queue_valid && run_i && (!head_valid_q || head_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      head_legal_q  <= 1'b0;
      head_reason_q <= BAD_OPCODE;
    end else if (queue_pop) begin
      head_valid_q <= 1'b1;
      head_q <= '{
          flit: queue_flit,
          src_is_cluster: src_is_cluster,
          src_cluster: src_cluster,
          tgt_is_cluster: tgt_is_cluster,
          tgt_cluster: tgt_cluster,
          cls: queue_class,
          held: 1'b0
      };
      head_legal_q <= known_opcode && (src_is_cluster || any_source);
      head_reason_q <= known_opcode ? BAD_SOURCE : BAD_OPCODE;
    end else if (head_done) begin
      head_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  // A resend without a granted credit cannot be retried, so it waits for a
  // tracker under the same test as a new request.
  assign resend = !head_q.flit.allow_retry;

  // A new request that fails its test waits at the head. It is answered once
  // the shared count has run out, while a pass waits for a BI tracker, or
  // while an eviction request or a resend is queued behind it.
  assign answer_now = wait_q == WAIT_FULL || trk_wait_i || urgent_behind_q;

  always_comb begin
    if (!head_legal_q) begin
      action = ACT_ERROR;
    end else if (resend) begin
      action = (has_credit || admit[head_q.cls]) ? ACT_ALLOC : ACT_WAIT;
    end else if (admit[head_q.cls]) begin
      action = ACT_ALLOC;
    end else begin
      action = answer_now ? ACT_RETRY : ACT_WAIT;
    end
  end

  // Wait count, shared by successive heads
  // Only the allocation of a new request clears it, so after RETRY_WAIT
  // failed cycles every failing head is answered in its first cycle.
  assign head_fail = head_valid_q && run_i && !offered_q && head_legal_q && !resend &&
      !admit[head_q.cls];

  always_comb begin
    wait_d = wait_q;
    if (alloc_fire && !resend) begin
      wait_d = '0;
    end else if (head_fail && wait_q != WAIT_FULL) begin
      wait_d = wait_q + WAIT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  // Once offered, the request stays offered even if its class test fails. The
  // held bit cannot change meanwhile, because only the head uses its node's
  // granted credit and an offer without one leaves that node nothing owed.
  always_comb begin
    alloc_req_o      = head_q;
    alloc_req_o.held = resend && has_credit;
  end

  assign alloc_valid_o = head_valid_q && (offered_q || (run_i && action == ACT_ALLOC));
  assign alloc_fire = alloc_valid_o && alloc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q  <= 1'b0;
      wait_new_q <= 1'b0;
    end else begin
      offered_q  <= alloc_valid_o && !alloc_ready_i;
      wait_new_q <= alloc_valid_o && !alloc_ready_i && !alloc_req_o.held;
    end
  end

  // PCrdGrant and the head's RetryAck or error Comp have queues of their own,
  // so a pending grant never holds the head, and the resends behind it, back.
  assign head_rsp_want = head_valid_q && run_i && !offered_q &&
      (action == ACT_RETRY || action == ACT_ERROR);
  assign grant_fire = grant_valid && grant_slot_ready;
  assign head_rsp_fire = head_rsp_want && head_rsp_slot_ready;

  assign retry = head_rsp_fire && action == ACT_RETRY;
  assign use_credit = (alloc_fire && alloc_req_o.held) ||
      (head_rsp_fire && action == ACT_ERROR && resend && has_credit);

  blr_ingress_retry u_retry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .free_cnt_i   (free_cnt_i),
      .trk_wait_i   (trk_wait_i),
      .wait_new_i   (wait_new_q),
      .head_node_i  (head_q.flit.src_id),
      .head_class_i (head_q.cls),
      .retry_i      (retry),
      .use_credit_i (use_credit),
      .has_credit_o (has_credit),
      .admit_o      (admit),
      .grant_valid_o(grant_valid),
      .grant_node_o (grant_node),
      .grant_class_o(grant_class),
      .grant_ready_i(grant_slot_ready),
      .held_cnt_o   (held_cnt_o),
      .owed_o       (owed)
  );

  // ===========================================================================
  // Response queues
  // ===========================================================================
  always_comb begin
    grant_flit = '{
        opcode: RSP_PCRD_GRANT,
        tgt_id: grant_node,
        src_id: node_id_i,
        txn_id: '0,
        dbid: '0,
        resp_err: RESP_OK,
        pcrd_class: grant_class
    };
    head_rsp_flit = '{
        opcode: (action == ACT_ERROR) ? RSP_COMP : RSP_RETRY_ACK,
        tgt_id: head_q.flit.src_id,
        src_id: node_id_i,
        txn_id: head_q.flit.txn_id,
        dbid: '0,
        resp_err: (action == ACT_ERROR) ? RESP_NDERR : RESP_OK,
        pcrd_class: head_q.cls
    };
  end

  blr_fifo #(
      .WIDTH($bits(rsp_flit_t)),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_fire),
      .in_ready_o (grant_slot_ready),
      .in_data_i  (grant_flit),
      .out_valid_o(grant_out_valid),
      .out_ready_i(grant_out_ready),
      .out_data_o (grant_out_flit),
      .count_o    (grant_count)
  );

  blr_fifo #(
      .WIDTH($bits(rsp_flit_t)),
      .DEPTH(HEAD_RSP_DEPTH)
  ) u_head_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (head_rsp_fire),
      .in_ready_o (head_rsp_slot_ready),
      .in_data_i  (head_rsp_flit),
      .out_valid_o(head_rsp_out_valid),
      .out_ready_i(head_rsp_out_ready),
      .out_data_o (head_rsp_out_flit),
      .count_o    (head_rsp_count)
  );

  // Output pick
  // The two queues alternate when both wait. A flit offered to the egress
  // and not taken keeps its pick, so the output stays stable.
  always_comb begin
    if (locked_q) begin
      pick_grant = pick_grant_q;
    end else if (grant_out_valid && head_rsp_out_valid) begin
      pick_grant = !last_grant_q;
    end else begin
      pick_grant = grant_out_valid;
    end
  end

  assign rsp_valid_o        = grant_out_valid || head_rsp_out_valid;
  assign rsp_flit_o         = pick_grant ? grant_out_flit : head_rsp_out_flit;
  assign grant_out_ready    = rsp_ready_i && pick_grant;
  assign head_rsp_out_ready = rsp_ready_i && !pick_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q     <= 1'b0;
      pick_grant_q <= 1'b0;
      last_grant_q <= 1'b0;
    end else begin
      locked_q     <= rsp_valid_o && !rsp_ready_i;
      pick_grant_q <= pick_grant;
      if (rsp_valid_o && rsp_ready_i) begin
        last_grant_q <= pick_grant;
      end
    end
  end

  // ===========================================================================
  // Error report and events
  // ===========================================================================
  assign bad_request = (head_rsp_fire && action == ACT_ERROR) ||
      (alloc_fire && resend && !alloc_req_o.held);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      evt_retry_q  <= 1'b0;
      evt_grant_q  <= 1'b0;
      evt_accept_q <= 1'b0;
    end else begin
      err_q <= '0;
      if (bad_request) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_BAD_REQ;
        err_q.addr     <= head_q.flit.addr;
        err_q.set      <= set_of(head_q.flit.addr);
        err_q.syndrome <= {head_legal_q ? BAD_NO_CREDIT : head_reason_q, head_q.flit.src_id};
      end
      evt_retry_q  <= retry;
      evt_grant_q  <= grant_fire;
      evt_accept_q <= alloc_fire;
    end
  end

  assign err_o = err_q;
  assign evt_retry_o = evt_retry_q;
  assign evt_pcrd_grant_o = evt_grant_q;
  assign evt_req_accept_o = evt_accept_q;
  assign busy_o = queue_valid || head_valid_q || grant_count != '0 || head_rsp_count != '0 || owed;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(QueueHasRoom_A, !accept || queue_ready)
  `BLR_ASSERT(QueueWithinSlots_A, queue_count <= QUEUE_COUNT_W'(REQ_SLOTS))
  `BLR_ASSERT(AllocHeld_A, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o)
  `BLR_ASSERT(AllocStable_A, alloc_valid_o && !alloc_ready_i |=> $stable(alloc_req_o))
  `BLR_ASSERT(ResendHoldsCredit_A, !(alloc_fire && resend && !alloc_req_o.held))
  `BLR_ASSERT(OfferNeedsRun_A, !offered_q || run_i)
  `BLR_ASSERT(OneHeadAction_A, !(alloc_fire && head_rsp_fire))
  `BLR_ASSERT(RspHeld_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o)
  `BLR_ASSERT(RspStable_A, rsp_valid_o && !rsp_ready_i |=> $stable(rsp_flit_o))
  `BLR_ASSERT_KNOWN(AllocValidKnown_A, alloc_valid_o)
  `BLR_ASSERT_KNOWN(AllocReadyKnown_A, alloc_ready_i)
  `BLR_COVER(RetryAck_C, retry)
  `BLR_ASSERT(PickHasFlit_A, !rsp_valid_o || (pick_grant ? grant_out_valid : head_rsp_out_valid))
  `BLR_COVER(GrantWithHeadRsp_C, head_rsp_fire && grant_fire)
  `BLR_COVER(HeadRspQueueFull_C, head_rsp_want && !head_rsp_slot_ready)
  `BLR_COVER(ResendAllocated_C, alloc_fire && alloc_req_o.held)
  `BLR_COVER(OfferWaits_C, offered_q)
  `BLR_ASSERT(WaitNewIsOffered_A, !wait_new_q || (offered_q && !alloc_req_o.held))

  // Retry wait
  `BLR_ASSERT(RetryHasCause_A, !retry || wait_q == WAIT_FULL || trk_wait_i || urgent_behind_q)
  `BLR_ASSERT(RetryOnlyFailed_A, !retry || head_fail)
  `BLR_ASSERT(HeldHeadStays_A,
              head_valid_q && !offered_q && action == ACT_WAIT |=> head_valid_q && $stable(head_q.flit))
  `BLR_ASSERT(HeadKeepsSlot_A, 32'(queue_count) + 32'(head_valid_q) <= REQ_SLOTS)
  `BLR_ASSERT(WaitClearsOnAlloc_A, alloc_fire && !resend |=> wait_q == '0)
  `BLR_ASSERT(WaitBounded_A, wait_q <= WAIT_FULL)
  `BLR_ASSERT(IllegalNeverHeld_A, head_valid_q && !head_legal_q && run_i && !offered_q
                                  |-> head_rsp_want)
  `BLR_ASSERT(UrgentWithinQueue_A, urgent_cnt_q <= queue_count)
  `BLR_ASSERT(UrgentFlag_A, urgent_behind_q == (urgent_cnt_q != '0))
  `BLR_COVER(HeadHeld_C, head_fail && !answer_now)
  `BLR_COVER(RetryAfterWait_C, retry && wait_q == WAIT_FULL && !trk_wait_i && !urgent_behind_q)
  `BLR_COVER(RetryForBehind_C, retry && wait_q != WAIT_FULL && urgent_behind_q)
  `BLR_COVER(RetryForTrkWait_C, retry && wait_q != WAIT_FULL && trk_wait_i)
  `BLR_COVER(HeldHeadAdmitted_C, alloc_fire && !resend && wait_q != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
