// =============================================================================
// blr_snoop_issue.sv : snoop request queues and flit issue
// =============================================================================

`include "blr_assert.svh"

module blr_snoop_issue
  import blr_pkg::*;
#(
    parameter int unsigned DEPTH     = 8,
    parameter int unsigned TRK_DEPTH = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic      [  NODE_W-1:0] node_id_i,
    input  node_map_t [CLUSTERS-1:0] node_map_i,
    // Requests
    input  snp_req_t                 snp_req_i,
    output logic                     snp_q_free_o,
    output logic                     free_snp_q_o,
    input  logic                     trk_snp_valid_i,
    input  snp_req_t                 trk_snp_req_i,
    output logic                     trk_snp_ready_o,
    // Accepted requests, to the response table
    output logic      [         1:0] start_o,
    output snp_req_t  [         1:0] start_req_o,
    // SNP out
    output logic                     snp_valid_o,
    output snp_flit_t                snp_flit_o,
    input  logic                     snp_ready_i,
    // A request is queued
    output logic                     held_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned TrkCountW = $clog2(TRK_DEPTH + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);
  localparam logic [CountW-1:0] SpareCount = CountW'(DEPTH - 1);
  localparam int unsigned PassSource = 0;
  localparam int unsigned TrkSource = 1;

  if (DEPTH < 2) begin : g_bad_depth
    $error("blr_snoop_issue: DEPTH must be at least 2");
  end

  typedef struct packed {
    logic [HOME_ID_W-1:0] id;
    snp_op_e              opcode;
    line_addr_t           addr;
    logic [CLUSTERS-1:0]  targets;
  } entry_t;

  // The valid bit travels as the queue handshake
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(input snp_req_t req);
    return '{id: req.id, opcode: req.opcode, addr: req.addr, targets: req.targets};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Request intake
  // ===========================================================================
  // P5 requests were reserved at P4 and cannot wait, so they have a queue of
  // their own. Tracker requests use a small second queue and take turns with
  // it at the head, so a P5 stream cannot starve them.
  logic                 pass_in_ready;
  logic [   CountW-1:0] pass_count;
  logic                 trk_in_ready;
  logic [TrkCountW-1:0] trk_count;
  logic                 trk_accept;

  assign snp_q_free_o = pass_in_ready && (snp_req_i.valid ? (pass_count < SpareCount) :
                                                            (pass_count < FullCount));

  assign trk_snp_ready_o = trk_in_ready;
  assign trk_accept = trk_snp_valid_i && trk_in_ready;

  // A request with no target completes in the response table at once
  assign start_o = {trk_accept, snp_req_i.valid};
  assign start_req_o = {trk_snp_req_i, snp_req_i};

  // ===========================================================================
  // Queues
  // ===========================================================================
  logic   [1:0] head_valid;
  logic   [1:0] pop;
  entry_t [1:0] head;

  blr_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_pass_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (snp_req_i.valid && snp_req_i.targets != '0),
      .in_ready_o (pass_in_ready),
      .in_data_i  (entry_of(snp_req_i)),
      .out_valid_o(head_valid[PassSource]),
      .out_ready_i(pop[PassSource]),
      .out_data_o (head[PassSource]),
      .count_o    (pass_count)
  );

  blr_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(TRK_DEPTH)
  ) u_trk_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (trk_accept && trk_snp_req_i.targets != '0),
      .in_ready_o (trk_in_ready),
      .in_data_i  (entry_of(trk_snp_req_i)),
      .out_valid_o(head_valid[TrkSource]),
      .out_ready_i(pop[TrkSource]),
      .out_data_o (head[TrkSource]),
      .count_o    (trk_count)
  );

  // ===========================================================================
  // Source choice
  // ===========================================================================
  // A request keeps the head until its last flit has left. Between requests
  // the two queues alternate when both wait.
  logic   [CLUSTERS-1:0] sent_q;
  logic                  source_q;
  logic                  prefer_trk_q;
  logic                  source;
  logic                  any_valid;
  entry_t                current;

  always_comb begin
    if (sent_q != '0) begin
      source = source_q;
    end else if (head_valid[TrkSource] && (prefer_trk_q || !head_valid[PassSource])) begin
      source = 1'(TrkSource);
    end else begin
      source = 1'(PassSource);
    end
  end

  assign any_valid = head_valid[source];
  assign current   = head[source];

  // ===========================================================================
  // Target walk
  // ===========================================================================
  logic [ CLUSTERS-1:0] remaining;
  logic [ CLUSTERS-1:0] pick_onehot;
  logic [CLUSTER_W-1:0] pick_index;
  logic                 pick_valid;
  logic                 pick_last;
  logic                 load;
  logic                 done_request;

  assign remaining = current.targets & ~sent_q;

  blr_prio_enc #(
      .N(CLUSTERS)
  ) u_pick (
      .in_i    (remaining),
      .onehot_o(pick_onehot),
      .index_o (pick_index),
      .valid_o (pick_valid)
  );

  assign pick_last = (remaining & ~pick_onehot) == '0;
  assign load = any_valid && (!snp_valid_o || snp_ready_i);
  assign done_request = load && pick_last;
  assign pop[PassSource] = done_request && source == 1'(PassSource);
  assign pop[TrkSource] = done_request && source == 1'(TrkSource);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      source_q     <= 1'(PassSource);
      prefer_trk_q <= 1'b0;
    end else if (load) begin
      sent_q   <= pick_last ? '0 : (sent_q | pick_onehot);
      source_q <= source;
      if (pick_last) begin
        prefer_trk_q <= source == 1'(PassSource);
      end
    end
  end

  // ===========================================================================
  // Flit register
  // ===========================================================================
  logic      flit_valid_q;
  snp_flit_t flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
    end else if (load) begin
      flit_valid_q <= 1'b1;
    end else if (snp_ready_i) begin
      flit_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      flit_q <= '{
          opcode: current.opcode,
          tgt_id: node_map_i[pick_index].node,
          src_id: node_id_i,
          txn_id: current.id,
          addr: current.addr
      };
    end
  end

  assign snp_valid_o = flit_valid_q;
  assign snp_flit_o  = flit_q;

  // ===========================================================================
  // Slot free pulse
  // ===========================================================================
  logic freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
    end else begin
      freed_q <= pop[PassSource];
    end
  end

  assign free_snp_q_o = freed_q;
  assign held_o       = head_valid != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(P5ValidKnown, snp_req_i.valid)
  `BLR_ASSERT_KNOWN(TrkValidKnown, trk_snp_valid_i)
  `BLR_ASSERT_KNOWN(SnpReadyKnown, snp_ready_i)
  `BLR_ASSERT(P5Reserved, snp_req_i.valid |-> pass_in_ready)
  `BLR_ASSERT(TrkHeld, trk_snp_valid_i && !trk_snp_ready_o |=> trk_snp_valid_i && $stable
                       (trk_snp_req_i))
  `BLR_ASSERT(FlitHeld, snp_valid_o && !snp_ready_i |=> snp_valid_o && $stable(snp_flit_o))
  `BLR_ASSERT(HeadHasTarget, any_valid |-> pick_valid)
  `BLR_ASSERT(TargetMapped, load |-> node_map_i[pick_index].valid)
  `BLR_ASSERT(SentWithinTargets, any_valid |-> (sent_q & ~current.targets) == '0)
  `BLR_ASSERT(WalkKeepsSource, sent_q != '0 |-> head_valid[source_q])
  `BLR_ASSERT(DistinctStarts, &start_o |-> start_req_o[0].id != start_req_o[1].id)
  `BLR_COVER(P5AndTrkTogether, &start_o)
  `BLR_COVER(MulticastStream, load && !pick_last && $past(load))
  `BLR_COVER(PassQueueFull, pass_count == FullCount)
  `BLR_COVER(TrkQueueFull, trk_count == TrkCountW'(TRK_DEPTH))
  /* verilator lint_on SYNCASYNCNET */

endmodule
