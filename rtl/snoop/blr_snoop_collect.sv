// =============================================================================
// blr_snoop_collect.sv : snoop response collection per home ID
// =============================================================================

`include "blr_assert.svh"

module blr_snoop_collect
  import blr_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Accepted requests
    input  logic        [              1:0]                start_i,
    // The valid field is replaced by start_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_req_t    [              1:0]                start_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Responses
    input  snp_rsp_t    [ RSP_IN_LANES-1:0]                snp_rsp_i,
    // The pull bit of a data response is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_rsp_t                                       snp_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           snp_dat_taken_i,
    // Lookups for the ingress DAT head
    input  logic        [              1:0][HOME_ID_W-1:0] dat_check_id_i,
    input  logic        [              1:0][CLUSTER_W-1:0] dat_check_cluster_i,
    output logic        [              1:0]                dat_expected_o,
    // Results
    output snp_done_t                                      snp_done_o,
    output err_report_t [SNP_ERR_PORTS-1:0]                err_o,
    output logic        [    EVT_INC_W-1:0]                evt_stash_pull_o,
    output logic        [    EVT_INC_W-1:0]                evt_stash_decline_o,
    // A response is registered or a snoop is outstanding
    output logic                                           held_o
);

  localparam int unsigned Ports = SNP_ERR_PORTS;
  localparam int unsigned DataPort = RSP_IN_LANES;
  localparam int unsigned CountW = $clog2(RSP_IN_LANES + 1);

  if (CountW > EVT_INC_W) begin : g_bad_count
    $error("blr_snoop_collect: EVT_INC_W cannot count every RSP lane");
  end

  typedef logic [HOME_ID_W-1:0] home_id_t;

  // ===========================================================================
  // Response registers
  // ===========================================================================
  // The RSP lanes are registered here. The data answer comes straight from
  // the ingress check stage, offered until the data buffer takes it.
  snp_rsp_t [RSP_IN_LANES-1:0] rsp_q;
  snp_rsp_t [       Ports-1:0] answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= snp_rsp_i;
    end
  end

  // SnpRespData carries no pull
  always_comb begin
    answer[RSP_IN_LANES-1:0] = rsp_q;
    answer[DataPort]         = snp_dat_i;
    answer[DataPort].pull    = 1'b0;
  end

  // ===========================================================================
  // Table
  // ===========================================================================
  logic [HOME_IDS-1:0][CLUSTERS-1:0] pending_q;
  logic [HOME_IDS-1:0]               dirty_q;
  logic [HOME_IDS-1:0]               shared_q;
  logic [HOME_IDS-1:0]               pull_q;
  logic [HOME_IDS-1:0]               stash_q;
  logic [HOME_IDS-1:0]               done_q;

  // ===========================================================================
  // Response check
  // ===========================================================================
  // A response counts only when its cluster is still pending for the ID.
  // Two responses from one cluster for one ID in the same cycle count once,
  // and an offered data answer wins over the RSP lanes, because the ingress
  // has already decided to write its data.
  logic [   Ports-1:0]               in_range;
  logic [   Ports-1:0]               expected;
  logic [   Ports-1:0]               duplicate;
  logic [   Ports-1:0]               taken;
  logic [   Ports-1:0]               accept;
  logic [   Ports-1:0]               bad;
  logic [   Ports-1:0]               bad_pull;
  logic [   Ports-1:0][CLUSTERS-1:0] cluster_onehot;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      in_range[port] = {1'b0, answer[port].id} < (HOME_ID_W + 1)'(HOME_IDS);
      cluster_onehot[port] = CLUSTERS'(1) << answer[port].src_cluster;
      expected[port]       = answer[port].valid && answer[port].src_is_cluster && in_range[port] &&
          pending_q[answer[port].id[HOME_ID_W-1:0]][answer[port].src_cluster];
      // A SnpStash is answered by SnpResp only
      if (port == DataPort && stash_q[answer[port].id[HOME_ID_W-1:0]]) begin
        expected[port] = 1'b0;
      end
      taken[port] = (port == DataPort) ? snp_dat_taken_i : answer[port].valid;
      duplicate[port] = 1'b0;
      for (int unsigned other = 0; other < Ports; other++) begin
        if (port != DataPort && (other == DataPort || other < port) &&
            answer[other].valid && answer[other].src_is_cluster &&
            answer[other].id == answer[port].id &&
            answer[other].src_cluster == answer[port].src_cluster) begin
          duplicate[port] = 1'b1;
        end
      end
      accept[port]   = taken[port] && expected[port] && !duplicate[port];
      bad[port]      = taken[port] && !accept[port];
      bad_pull[port] = 1'b0;
    end

    // A pull answers only a SnpStash; anything else is counted but flagged
    for (int unsigned port = 0; port < RSP_IN_LANES; port++) begin
      bad_pull[port] = accept[port] && answer[port].pull && !stash_q[answer[port].id];
    end
  end

  // ===========================================================================
  // Ingress lookup
  // ===========================================================================
  // Pending bit of the asked cluster as it will stand after this edge, clear
  // for a SnpStash
  logic [1:0] check_in_range;
  logic [1:0] check_started;
  logic [1:0] check_start_bit;
  logic [1:0] check_answered;

  always_comb begin
    for (int unsigned check = 0; check < 2; check++) begin
      check_in_range[check]  = {1'b0, dat_check_id_i[check]} < (HOME_ID_W + 1)'(HOME_IDS);
      check_started[check]   = 1'b0;
      check_start_bit[check] = 1'b0;
      check_answered[check]  = 1'b0;
      for (int unsigned index = 0; index < 2; index++) begin
        if (start_i[index] && start_req_i[index].id == dat_check_id_i[check]) begin
          check_started[check] = 1'b1;
          check_start_bit[check] = start_req_i[index].targets[dat_check_cluster_i[check]] &&
              start_req_i[index].opcode != SNP_STASH;
        end
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        if (accept[port] && answer[port].id == dat_check_id_i[check] &&
            answer[port].src_cluster == dat_check_cluster_i[check]) begin
          check_answered[check] = 1'b1;
        end
      end
      dat_expected_o[check] = check_in_range[check] && (check_started[check] ?
          check_start_bit[check] :
          pending_q[dat_check_id_i[check]][dat_check_cluster_i[check]] &&
          !stash_q[dat_check_id_i[check]] && !check_answered[check]);
    end
  end

  // ===========================================================================
  // Per-ID update
  // ===========================================================================
  logic [HOME_IDS-1:0] grant;
  logic [HOME_IDS-1:0] finish;

  for (genvar i = 0; i < HOME_IDS; i++) begin : g_id
    logic [CLUSTERS-1:0] answered;
    logic [CLUSTERS-1:0] left;
    logic                start_here;
    logic [CLUSTERS-1:0] start_targets;
    logic                start_stash;
    logic                dirty_here;
    logic                shared_here;
    logic                pull_here;

    always_comb begin
      answered    = '0;
      dirty_here  = 1'b0;
      shared_here = 1'b0;
      pull_here   = 1'b0;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (accept[port] && answer[port].id == home_id_t'(i)) begin
          answered    = answered | cluster_onehot[port];
          shared_here = shared_here || (answer[port].resp == ST_S);
          if (port == DataPort) begin
            dirty_here = 1'b1;
          end else begin
            pull_here = pull_here || (answer[port].pull && stash_q[i]);
          end
        end
      end
    end

    always_comb begin
      start_here    = 1'b0;
      start_targets = '0;
      start_stash   = 1'b0;
      for (int unsigned index = 0; index < 2; index++) begin
        if (start_i[index] && start_req_i[index].id == home_id_t'(i)) begin
          start_here    = 1'b1;
          start_targets = start_req_i[index].targets;
          start_stash   = start_req_i[index].opcode == SNP_STASH;
        end
      end
    end
    assign left = pending_q[i] & ~answered;
    assign finish[i] = start_here ? (start_targets == '0) : ((pending_q[i] != '0) && (left == '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[i] <= '0;
        dirty_q[i]   <= 1'b0;
        shared_q[i]  <= 1'b0;
        pull_q[i]    <= 1'b0;
        stash_q[i]   <= 1'b0;
        done_q[i]    <= 1'b0;
      end else begin
        if (start_here) begin
          pending_q[i] <= start_targets;
          dirty_q[i]   <= 1'b0;
          shared_q[i]  <= 1'b0;
          pull_q[i]    <= 1'b0;
          stash_q[i]   <= start_stash;
        end else begin
          pending_q[i] <= left;
          dirty_q[i]   <= dirty_q[i] || dirty_here;
          shared_q[i]  <= shared_q[i] || shared_here;
          pull_q[i]    <= pull_q[i] || pull_here;
        end
        done_q[i] <= (done_q[i] && !grant[i]) || finish[i];
      end
    end

    /* verilator lint_off SYNCASYNCNET */
    `BLR_ASSERT(DoneHasNothingPending, done_q[i] |-> pending_q[i] == '0)
    /* verilator lint_on SYNCASYNCNET */
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  home_id_t  grant_index;
  logic      grant_valid;
  snp_done_t done_q_out;

  blr_rr_arb #(
      .N(HOME_IDS)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (done_q),
      .advance_i    (1'b1),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q_out <= '0;
    end else begin
      done_q_out.valid       <= grant_valid;
      done_q_out.id          <= grant_index;
      done_q_out.dirty       <= |(grant & dirty_q);
      done_q_out.kept_shared <= |(grant & shared_q);
      done_q_out.pull        <= |(grant & pull_q);
    end
  end

  assign snp_done_o = done_q_out;

  // ===========================================================================
  // Error report
  // ===========================================================================
  // One report per port, so that answers dropped in the same cycle are all
  // counted. The way field carries the source cluster, the syndrome the home ID.
  err_report_t [Ports-1:0] err_d;
  err_report_t [Ports-1:0] err_q;

  always_comb begin
    err_d = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (bad[port] || bad_pull[port]) begin
        err_d[port].valid    = 1'b1;
        err_d[port].etype    = (port == DataPort) ? ERR_BAD_DAT : ERR_BAD_RSP;
        err_d[port].way      = way_t'(answer[port].src_cluster);
        err_d[port].syndrome = 8'(answer[port].id);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // Stash events
  // ===========================================================================
  // A SnpStash is answered only by an accepted SnpResp from its target. A
  // dropped answer and a pull to any other snoop are not stash events.
  logic [CountW-1:0] stash_pull_d;
  logic [CountW-1:0] stash_decline_d;
  logic [CountW-1:0] stash_pull_q;
  logic [CountW-1:0] stash_decline_q;

  always_comb begin
    stash_pull_d    = '0;
    stash_decline_d = '0;
    for (int unsigned port = 0; port < RSP_IN_LANES; port++) begin
      if (accept[port] && stash_q[answer[port].id]) begin
        if (answer[port].pull) begin
          stash_pull_d = stash_pull_d + CountW'(1);
        end else begin
          stash_decline_d = stash_decline_d + CountW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_pull_q    <= '0;
      stash_decline_q <= '0;
    end else begin
      stash_pull_q    <= stash_pull_d;
      stash_decline_q <= stash_decline_d;
    end
  end

  assign evt_stash_pull_o    = EVT_INC_W'(stash_pull_q);
  assign evt_stash_decline_o = EVT_INC_W'(stash_decline_q);

  // ===========================================================================
  // Held state
  // ===========================================================================
  logic [RSP_IN_LANES-1:0] rsp_q_valid;

  for (genvar lane = 0; lane < RSP_IN_LANES; lane++) begin : g_rsp_valid
    assign rsp_q_valid[lane] = rsp_q[lane].valid;
  end

  assign held_o = (rsp_q_valid != '0) || (pending_q != '0) || (done_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(StartKnown, start_i)
  `BLR_ASSERT_KNOWN(RspValidKnown, {snp_dat_i.valid, snp_dat_taken_i, snp_rsp_i[0].valid,
                                    snp_rsp_i[1].valid})
  `BLR_ASSERT(DoneOneHot, $onehot0(grant))
  `BLR_ASSERT(TakenOnlyOffered, snp_dat_taken_i |-> snp_dat_i.valid)

  // No snoop data reaches the data buffer for a home ID without its
  // cluster's snoop outstanding
  `BLR_ASSERT(DataAnswerExpected, snp_dat_i.valid |-> expected[DataPort])

  // Each lookup of the previous edge matches the table
  for (genvar check = 0; check < 2; check++) begin : g_lookup_check
    `BLR_ASSERT(LookupMatchesTable, $past(dat_expected_o[check]) == ($past(check_in_range[check]
                ) && pending_q[$past(dat_check_id_i[check])][$past(dat_check_cluster_i[check]
                )] && !stash_q[$past(dat_check_id_i[check])]))
  end

  `BLR_COVER(TwoAnswersOneCycle, $countones(accept) >= 2)
  `BLR_COVER(ThreeFinishOneCycle, $countones(finish) >= 3)
  `BLR_COVER(BadResponse, |bad)
  `BLR_COVER(TwoBadOneCycle, $countones(bad) >= 2)

  for (genvar index = 0; index < 2; index++) begin : g_start_check
    `BLR_ASSERT(StartInRange,
                start_i[index] |-> {1'b0, start_req_i[index].id} < (HOME_ID_W + 1)'(HOME_IDS))
    `BLR_ASSERT(
        StartOnIdleId,
        start_i[index] |-> pending_q[start_req_i[index].id] == '0 && !done_q[start_req_i[index].id])
  end
  /* verilator lint_on SYNCASYNCNET */


endmodule
