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
    input  logic                 req_valid_i,
    input  req_flit_t            req_flit_i,
    output logic [REQ_LANES-1:0] req_crd_o,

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

  localparam int unsigned QUEUE_COUNT_W = $clog2(REQ_NEW_SLOTS + REQ_PRIORITY_SLOTS + 1);
  localparam int unsigned GRANT_DEPTH = 2;
  localparam int unsigned GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned HEAD_RSP_DEPTH = 4;
  localparam int unsigned HEAD_RSP_COUNT_W = $clog2(HEAD_RSP_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(RETRY_WAIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_FULL = WAIT_W'(RETRY_WAIT);

  // Lanes: normal first sends, and eviction requests with every resend
  localparam int unsigned LANES = REQ_LANES;
  localparam logic LANE_NEW = REQ_LANE_NEW;
  localparam logic LANE_PRIORITY = REQ_LANE_PRIORITY;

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
  logic                                          arrive_priority;
  logic       [           LANES-1:0]             lane_accept;
  logic       [           LANES-1:0]             queue_ready;
  logic       [           LANES-1:0]             queue_valid;
  req_flit_t  [           LANES-1:0]             queue_flit;
  logic       [           LANES-1:0]             queue_pop;
  logic       [           LANES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  logic       [           LANES-1:0]             src_is_cluster;
  logic       [           LANES-1:0][CLUSTER_W-1:0] src_cluster;
  logic       [           LANES-1:0]             tgt_is_cluster;
  logic       [           LANES-1:0][CLUSTER_W-1:0] tgt_cluster;
  logic       [           LANES-1:0]             known_opcode;
  logic       [           LANES-1:0]             any_source;
  req_class_e [           LANES-1:0]             queue_class;

  logic       [           LANES-1:0]             head_valid_q;
  alloc_req_t [           LANES-1:0]             head_q;
  logic       [           LANES-1:0]             head_legal_q;
  bad_req_e   [           LANES-1:0]             head_reason_q;
  logic       [           LANES-1:0]             head_done;
  logic       [           LANES-1:0]             resend;
  logic       [           LANES-1:0]             head_fail;
  logic       [           LANES-1:0]             answer_now;
  logic       [           LANES-1:0][WAIT_W-1:0] wait_d;
  logic       [           LANES-1:0][WAIT_W-1:0] wait_q;
  action_e    [           LANES-1:0]             action;
  logic       [           LANES-1:0]             want;

  logic                                          served;
  logic                                          last_served_q;
  logic                                          offer_lane_q;
  alloc_req_t                                    served_head;
  action_e                                       served_action;
  logic                                          served_resend;
  logic                                          offered_q;
  logic                                          wait_new_q;
  logic                                          alloc_fire;
  logic                                          head_rsp_want;
  logic                                          head_rsp_fire;

  logic                                          has_credit;
  logic       [                 1:0]             admit;
  logic                                          retry;
  logic                                          use_credit;
  logic                                          grant_valid;
  logic       [          NODE_W-1:0]             grant_node;
  req_class_e                                    grant_class;
  logic                                          grant_fire;
  logic                                          owed;

  rsp_flit_t                                     grant_flit;
  logic                                          grant_slot_ready;
  logic                                          grant_out_valid;
  rsp_flit_t                                     grant_out_flit;
  logic                                          grant_out_ready;
  logic       [   GRANT_COUNT_W-1:0]             grant_count;
  rsp_flit_t                                     head_rsp_flit;
  logic                                          head_rsp_slot_ready;
  logic                                          head_rsp_out_valid;
  rsp_flit_t                                     head_rsp_out_flit;
  logic                                          head_rsp_out_ready;
  logic       [HEAD_RSP_COUNT_W-1:0]             head_rsp_count;
  logic                                          pick_grant;
  logic                                          pick_grant_q;
  logic                                          locked_q;
  logic                                          last_grant_q;
  logic                                          bad_request;

  err_report_t                                   err_q;
  logic                                          evt_retry_q;
  logic                                          evt_grant_q;
  logic                                          evt_accept_q;

  // ===========================================================================
  // Link credits and lanes
  // ===========================================================================
  // The sender spends a credit of the lane that the flit's opcode and
  // AllowRetry select, so each lane counts its own arrivals.
  assign arrive_priority = req_flit_i.opcode inside {REQ_WRITE_BACK, REQ_EVICT} ||
      !req_flit_i.allow_retry;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned SLOTS = (lane == LANE_PRIORITY) ? REQ_PRIORITY_SLOTS : REQ_NEW_SLOTS;
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

    logic               arrive;
    logic [COUNT_W-1:0] count;

    assign arrive = req_valid_i && (arrive_priority == (lane == LANE_PRIORITY));

    blr_ingress_credit #(
        .SLOTS(SLOTS)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_done_i),
        .arrive_i   (arrive),
        .dequeue_i  (head_done[lane]),
        .accept_o   (lane_accept[lane]),
        .credit_o   (req_crd_o[lane])
    );

    blr_fifo #(
        .WIDTH($bits(req_flit_t)),
        .DEPTH(SLOTS)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (lane_accept[lane]),
        .in_ready_o (queue_ready[lane]),
        .in_data_i  (req_flit_i),
        .out_valid_o(queue_valid[lane]),
        .out_ready_i(queue_pop[lane]),
        .out_data_o (queue_flit[lane]),
        .count_o    (count)
    );

    assign queue_count[lane] = QUEUE_COUNT_W'(count);

    // Slots of this lane, the head included
    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(HeadKeepsSlot_A, 32'(count) + 32'(head_valid_q[lane]) <= SLOTS)
    `BLR_ASSERT(LaneHasRoom_A, !lane_accept[lane] || queue_ready[lane])
    /* verilator lint_on SYNCASYNCNET */

    // Classification
    blr_ingress_node_lookup u_src_lookup (
        .node_map_i  (node_map_i),
        .node_i      (queue_flit[lane].src_id),
        .is_cluster_o(src_is_cluster[lane]),
        .cluster_o   (src_cluster[lane])
    );

    blr_ingress_node_lookup u_tgt_lookup (
        .node_map_i  (node_map_i),
        .node_i      (queue_flit[lane].stash_tgt),
        .is_cluster_o(tgt_is_cluster[lane]),
        .cluster_o   (tgt_cluster[lane])
    );

    assign known_opcode[lane] = queue_flit[lane].opcode inside {REQ_READ_SHARED,
        REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK, REQ_EVICT, REQ_WRITE_UNIQUE,
        REQ_STASH_WRITE};
    assign any_source[lane] = queue_flit[lane].opcode inside {REQ_WRITE_UNIQUE, REQ_STASH_WRITE};
    assign queue_class[lane] = (queue_flit[lane].opcode inside {REQ_WRITE_BACK, REQ_EVICT}) ?
        CLASS_EVICTION : CLASS_NORMAL;

    // Head register
    assign queue_pop[lane] = queue_valid[lane] && run_i && (!head_valid_q[lane] || head_done[lane]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[lane]  <= 1'b0;
        head_q[lane]        <= '0;
        head_legal_q[lane]  <= 1'b0;
        head_reason_q[lane] <= BAD_OPCODE;
      end else if (queue_pop[lane]) begin
        head_valid_q[lane] <= 1'b1;
        head_q[lane] <= '{
            flit: queue_flit[lane],
            src_is_cluster: src_is_cluster[lane],
            src_cluster: src_cluster[lane],
            tgt_is_cluster: tgt_is_cluster[lane],
            tgt_cluster: tgt_cluster[lane],
            cls: queue_class[lane],
            held: 1'b0
        };
        head_legal_q[lane] <= known_opcode[lane] && (src_is_cluster[lane] || any_source[lane]);
        head_reason_q[lane] <= known_opcode[lane] ? BAD_SOURCE : BAD_OPCODE;
      end else if (head_done[lane]) begin
        head_valid_q[lane] <= 1'b0;
      end
    end

    // Head decision
    // A resend without a granted credit cannot be retried, so it waits for a
    // tracker under the same test as a new request. Only the priority lane
    // holds resends and granted credits.
    assign resend[lane] = !head_q[lane].flit.allow_retry;
    assign answer_now[lane] = wait_q[lane] == WAIT_FULL || trk_wait_i;

    always_comb begin
      if (!head_legal_q[lane]) begin
        action[lane] = ACT_ERROR;
      end else if (resend[lane]) begin
        action[lane] = ((lane == LANE_PRIORITY && has_credit) || admit[head_q[lane].cls]) ?
            ACT_ALLOC : ACT_WAIT;
      end else if (admit[head_q[lane].cls]) begin
        action[lane] = ACT_ALLOC;
      end else begin
        action[lane] = answer_now[lane] ? ACT_RETRY : ACT_WAIT;
      end
    end

    assign want[lane] = head_valid_q[lane] && run_i && action[lane] != ACT_WAIT;

    // Wait count of this head alone
    // It restarts with every head, because a count carried over would answer
    // each later head in its first cycle and keep the stream in Retry.
    assign head_fail[lane] = head_valid_q[lane] && run_i && head_legal_q[lane] &&
        !resend[lane] && !admit[head_q[lane].cls] && !(offered_q && offer_lane_q == lane);

    always_comb begin
      wait_d[lane] = wait_q[lane];
      if (!head_valid_q[lane] || head_done[lane]) begin
        wait_d[lane] = '0;
      end else if (head_fail[lane] && wait_q[lane] != WAIT_FULL) begin
        wait_d[lane] = wait_q[lane] + WAIT_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[lane] <= '0;
      end else begin
        wait_q[lane] <= wait_d[lane];
      end
    end

    assign head_done[lane] = served == lane && (alloc_fire || head_rsp_fire);
  end

  // ===========================================================================
  // Lane pick
  // ===========================================================================
  // A waiting head never takes the turn. When both heads can go, the lane not
  // served last goes. An offer keeps its lane until the tracker table takes it.
  always_comb begin
    if (offered_q) begin
      served = offer_lane_q;
    end else if (want[LANE_NEW] && want[LANE_PRIORITY]) begin
      served = !last_served_q;
    end else begin
      served = want[LANE_PRIORITY];
    end
  end

  assign served_head   = head_q[served];
  assign served_action = action[served];
  assign served_resend = resend[served];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_served_q <= 1'b0;
    end else if (|head_done) begin
      last_served_q <= served;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  // Once offered, the request stays offered even if its class test fails. The
  // held bit cannot change meanwhile, because only the priority head uses its
  // node's granted credit and an offer without one leaves that node nothing
  // owed.
  always_comb begin
    alloc_req_o      = served_head;
    alloc_req_o.held = served_resend && served == LANE_PRIORITY && has_credit;
  end

  assign alloc_valid_o = offered_q || (want[served] && served_action == ACT_ALLOC);
  assign alloc_fire = alloc_valid_o && alloc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q    <= 1'b0;
      offer_lane_q <= 1'b0;
      wait_new_q   <= 1'b0;
    end else begin
      offered_q    <= alloc_valid_o && !alloc_ready_i;
      offer_lane_q <= served;
      wait_new_q   <= alloc_valid_o && !alloc_ready_i && !alloc_req_o.held;
    end
  end

  // PCrdGrant and the heads' RetryAck or error Comp have queues of their own,
  // so a pending grant never holds a head back.
  assign head_rsp_want = !offered_q && want[served] &&
      (served_action == ACT_RETRY || served_action == ACT_ERROR);
  assign grant_fire = grant_valid && grant_slot_ready;
  assign head_rsp_fire = head_rsp_want && head_rsp_slot_ready;

  assign retry = head_rsp_fire && served_action == ACT_RETRY;
  assign use_credit = (alloc_fire && alloc_req_o.held) || (head_rsp_fire &&
      served_action == ACT_ERROR && served_resend && served == LANE_PRIORITY && has_credit);

  blr_ingress_retry u_retry (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_i),
      .free_cnt_i    (free_cnt_i),
      .trk_wait_i    (trk_wait_i),
      .wait_new_i    (wait_new_q),
      .retry_node_i  (served_head.flit.src_id),
      .retry_class_i (served_head.cls),
      .retry_i       (retry),
      .credit_node_i (head_q[LANE_PRIORITY].flit.src_id),
      .credit_class_i(head_q[LANE_PRIORITY].cls),
      .use_credit_i  (use_credit),
      .has_credit_o  (has_credit),
      .admit_o       (admit),
      .grant_valid_o (grant_valid),
      .grant_node_o  (grant_node),
      .grant_class_o (grant_class),
      .grant_ready_i (grant_slot_ready),
      .held_cnt_o    (held_cnt_o),
      .owed_o        (owed)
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
        opcode: (served_action == ACT_ERROR) ? RSP_COMP : RSP_RETRY_ACK,
        tgt_id: served_head.flit.src_id,
        src_id: node_id_i,
        txn_id: served_head.flit.txn_id,
        dbid: '0,
        resp_err: (served_action == ACT_ERROR) ? RESP_NDERR : RESP_OK,
        pcrd_class: served_head.cls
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
  assign bad_request = (head_rsp_fire && served_action == ACT_ERROR) ||
      (alloc_fire && served_resend && !alloc_req_o.held);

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
        err_q.addr     <= served_head.flit.addr;
        err_q.set      <= set_of(served_head.flit.addr);
        err_q.syndrome <= {
          head_legal_q[served] ? BAD_NO_CREDIT : head_reason_q[served], served_head.flit.src_id
        };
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
  assign busy_o = |queue_valid || |head_valid_q || grant_count != '0 || head_rsp_count != '0 ||
      owed;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(OneLaneArrives_A, !(lane_accept[LANE_NEW] && lane_accept[LANE_PRIORITY]))
  `BLR_ASSERT(AllocHeld_A, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o)
  `BLR_ASSERT(AllocStable_A, alloc_valid_o && !alloc_ready_i |=> $stable(alloc_req_o))
  `BLR_ASSERT(ResendHoldsCredit_A, !(alloc_fire && served_resend && !alloc_req_o.held))
  `BLR_ASSERT(OfferNeedsRun_A, !offered_q || run_i)
  `BLR_ASSERT(OfferedHeadValid_A, !offered_q || head_valid_q[offer_lane_q])
  `BLR_ASSERT(OneHeadAction_A, !(alloc_fire && head_rsp_fire))
  `BLR_ASSERT(OneHeadDone_A, !(head_done[LANE_NEW] && head_done[LANE_PRIORITY]))
  `BLR_ASSERT(RspHeld_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o)
  `BLR_ASSERT(RspStable_A, rsp_valid_o && !rsp_ready_i |=> $stable(rsp_flit_o))
  `BLR_ASSERT_KNOWN(AllocValidKnown_A, alloc_valid_o)
  `BLR_ASSERT_KNOWN(AllocReadyKnown_A, alloc_ready_i)
  `BLR_ASSERT(PickHasFlit_A, !rsp_valid_o || (pick_grant ? grant_out_valid : head_rsp_out_valid))
  `BLR_ASSERT(WaitNewIsOffered_A, !wait_new_q || (offered_q && !alloc_req_o.held))
  `BLR_COVER(RetryAck_C, retry)
  `BLR_COVER(GrantWithHeadRsp_C, head_rsp_fire && grant_fire)
  `BLR_COVER(HeadRspQueueFull_C, head_rsp_want && !head_rsp_slot_ready)
  `BLR_COVER(ResendAllocated_C, alloc_fire && alloc_req_o.held)
  `BLR_COVER(OfferWaits_C, offered_q)

  // Lanes
  `BLR_COVER(PriorityEntersNewFull_C, lane_accept[LANE_PRIORITY] &&
             32'(queue_count[LANE_NEW]) + 32'(head_valid_q[LANE_NEW]) == REQ_NEW_SLOTS)
  `BLR_COVER(BothLaneCredits_C, req_crd_o[LANE_NEW] && req_crd_o[LANE_PRIORITY])
  `BLR_ASSERT(NewLaneFirstSends_A, !head_valid_q[LANE_NEW] ||
              (head_q[LANE_NEW].flit.allow_retry && head_q[LANE_NEW].cls == CLASS_NORMAL))
  `BLR_ASSERT(PriorityLaneUrgent_A, !head_valid_q[LANE_PRIORITY] ||
              !head_q[LANE_PRIORITY].flit.allow_retry || head_q[LANE_PRIORITY].cls == CLASS_EVICTION)
  `BLR_ASSERT(WaitingHeadNotServed_A, !(|head_done) || offered_q || want[served])
  `BLR_ASSERT(TurnsAlternate_A, !offered_q && want[LANE_NEW] && want[LANE_PRIORITY]
                                |-> served != last_served_q)
  `BLR_COVER(PriorityPassesWaitingHead_C, head_done[LANE_PRIORITY] && head_fail[LANE_NEW])
  `BLR_COVER(BothHeadsWant_C, !offered_q && want[LANE_NEW] && want[LANE_PRIORITY])

  // Retry wait of each head
  `BLR_ASSERT(RetryHasCause_A, !retry || wait_q[served] == WAIT_FULL || trk_wait_i)
  `BLR_ASSERT(RetryOnlyFailed_A, !retry || head_fail[served])
  `BLR_ASSERT(NewHeadWaitsFromZero_A, queue_pop[LANE_NEW] |=> wait_q[LANE_NEW] == '0)
  `BLR_ASSERT(PriorityHeadWaitsFromZero_A, queue_pop[LANE_PRIORITY] |=>
                                           wait_q[LANE_PRIORITY] == '0)
  `BLR_ASSERT(NewHeadStays_A, head_valid_q[LANE_NEW] && !head_done[LANE_NEW]
                              |=> head_valid_q[LANE_NEW] && $stable(head_q[LANE_NEW]))
  `BLR_ASSERT(PriorityHeadStays_A, head_valid_q[LANE_PRIORITY] && !head_done[LANE_PRIORITY]
                                   |=> head_valid_q[LANE_PRIORITY] &&
                                       $stable(head_q[LANE_PRIORITY]))
  `BLR_ASSERT(NewWaitBounded_A, wait_q[LANE_NEW] <= WAIT_FULL)
  `BLR_ASSERT(PriorityWaitBounded_A, wait_q[LANE_PRIORITY] <= WAIT_FULL)
  `BLR_ASSERT(IllegalNeverHeld_A, !offered_q && run_i && head_valid_q[served] &&
                                  !head_legal_q[served] |-> head_rsp_want)
  `BLR_COVER(HeadHeld_C, |(head_fail & ~answer_now))
  `BLR_COVER(RetryAfterWait_C, retry && wait_q[served] == WAIT_FULL && !trk_wait_i)
  `BLR_COVER(RetryForTrkWait_C, retry && wait_q[served] != WAIT_FULL && trk_wait_i)
  `BLR_COVER(HeldHeadAdmitted_C, alloc_fire && !served_resend && wait_q[served] != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
