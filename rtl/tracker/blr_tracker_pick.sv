// =============================================================================
// blr_tracker_pick.sv : pass arbiter and payload read
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_pick
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Trackers
    input logic    [TRACKERS-1:0] ready_i,
    input logic    [TRACKERS-1:0] evict_i,
    input logic    [TRACKERS-1:0] second_i,
    input req_op_e [TRACKERS-1:0] op_i,
    input line_t   [TRACKERS-1:0] line_i,
    input logic    [TRACKERS-1:0] cancel_i,

    // Pipeline
    input  logic  [   BANKS-1:0] block_bank_i,
    input  logic                 maint_valid_i,
    input  pick_t                maint_pick_i,
    output logic                 maint_ready_o,
    input  logic  [TRACKERS-1:0] bi_match_i,

    // Payload written at allocation
    input logic                 pay_we_i,
    input logic     [TRK_W-1:0] pay_waddr_i,
    input payload_t             pay_wdata_i,

    output logic     [TRACKERS-1:0] grant_o,
    output pick_t                   pick_o,
    output payload_t                payload_o
);

  typedef enum logic [1:0] {
    PICK_EVICT  = 2'd0,
    PICK_NORMAL = 2'd1,
    PICK_MAINT  = 2'd2
  } pick_class_e;

  // ===========================================================================
  // Requests
  // ===========================================================================
  // The maintenance port accepts nothing in reset or in the cycle after it.
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic                last_valid_q;
  set_t                last_set_q;
  set_t                maint_set;
  logic [TRACKERS-1:0] bank_free;
  logic [TRACKERS-1:0] set_free;
  logic [TRACKERS-1:0] open_bank;
  logic [TRACKERS-1:0] evict_req;
  logic [TRACKERS-1:0] normal_req;
  logic                maint_req;

  // The pipeline kills a pass one cycle behind a pass on its set, so the set
  // of the pick now in P1 is skipped like a blocked bank. Both sides of the
  // set compare are flops.
  for (genvar k = 0; k < TRACKERS; k++) begin : g_open
    assign bank_free[k] = !block_bank_i[bank_of(line_i[k].set)];
    assign set_free[k]  = !(last_valid_q && line_i[k].set == last_set_q);
    assign open_bank[k] = bank_free[k] && set_free[k];
  end

  assign maint_set  = set_of(maint_pick_i.addr);
  assign evict_req  = ready_i & evict_i & open_bank;
  assign normal_req = ready_i & ~evict_i & open_bank;
  assign maint_req  = alive_q && maint_valid_i && !block_bank_i[bank_of(maint_set)] &&
      !(last_valid_q && maint_set == last_set_q);

  // ===========================================================================
  // Class round robin
  // ===========================================================================
  pick_class_e       next_class_q;
  pick_class_e       win_class;
  logic              win;
  logic        [2:0] class_req;

  assign class_req = {maint_req, |normal_req, |evict_req};

  always_comb begin
    win       = 1'b0;
    win_class = next_class_q;
    for (int step = 2; step >= 0; step--) begin
      if (class_req[(int'(next_class_q)+step)%3]) begin
        win       = 1'b1;
        win_class = pick_class_e'((int'(next_class_q) + step) % 3);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_class_q <= PICK_EVICT;
    end else if (win) begin
      next_class_q <= (win_class == PICK_MAINT) ? PICK_EVICT : pick_class_e'(win_class + 2'd1);
    end
  end

  // ===========================================================================
  // Trackers within a class
  // ===========================================================================
  logic [TRACKERS-1:0] evict_grant;
  logic [   TRK_W-1:0] evict_index;
  logic                evict_valid;
  logic [TRACKERS-1:0] normal_grant;
  logic [   TRK_W-1:0] normal_index;
  logic                normal_valid;

  blr_rr_arb #(
      .N(TRACKERS)
  ) u_evict_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (evict_req),
      .advance_i    (win && win_class == PICK_EVICT),
      .grant_o      (evict_grant),
      .grant_index_o(evict_index),
      .grant_valid_o(evict_valid)
  );

  blr_rr_arb #(
      .N(TRACKERS)
  ) u_normal_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (normal_req),
      .advance_i    (win && win_class == PICK_NORMAL),
      .grant_o      (normal_grant),
      .grant_index_o(normal_index),
      .grant_valid_o(normal_valid)
  );

  // ===========================================================================
  // Winner
  // ===========================================================================
  logic                   tracker_win;
  logic    [TRACKERS-1:0] win_onehot;
  logic    [   TRK_W-1:0] win_index;
  line_t                  win_line;
  req_op_e                win_op;
  logic                   win_second;
  logic                   drop;

  assign tracker_win   = win && (win_class != PICK_MAINT);
  assign win_onehot    = (win_class == PICK_EVICT) ? evict_grant : normal_grant;
  assign win_index     = (win_class == PICK_EVICT) ? evict_index : normal_index;

  assign win_line      = line_i[win_index];
  assign win_op        = op_i[win_index];
  assign win_second    = second_i[win_index];

  // A BI placed in this cycle ahead of the winner demotes it, so the pick is
  // dropped and the tracker asks again once it is the head. The chain's CAM
  // match on the BI's line is used, so no compare follows the arbiter.
  assign drop          = |(win_onehot & bi_match_i);

  assign grant_o       = (tracker_win && !drop) ? win_onehot : '0;
  assign maint_ready_o = win && (win_class == PICK_MAINT);

  // ===========================================================================
  // Pick register (P1)
  // ===========================================================================
  pick_t pick_d;
  pick_t pick_q;
  logic  tracker_pick_q;

  always_comb begin
    pick_d = '0;
    if (maint_ready_o) begin
      pick_d       = maint_pick_i;
      pick_d.valid = 1'b1;
    end else if (tracker_win && !drop) begin
      pick_d.valid  = 1'b1;
      pick_d.kind   = win_second ? PASS_STASH_CLEAR : PASS_REQ;
      pick_d.id     = HOME_ID_W'(win_index);
      pick_d.addr   = addr_of_line(win_line);
      pick_d.opcode = win_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q         <= '0;
      tracker_pick_q <= 1'b0;
    end else begin
      pick_q         <= pick_d;
      tracker_pick_q <= tracker_win && !drop;
    end
  end

  // Set of the pick, kept apart from the address so that the skip compare
  // does not go through the address hash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_set_q   <= '0;
    end else begin
      last_valid_q <= pick_d.valid;
      last_set_q   <= maint_ready_o ? maint_set : win_line.set;
    end
  end

  assign pick_o = pick_q;

  // ===========================================================================
  // Payload (P2)
  // ===========================================================================
  logic     pay_rvalid;
  payload_t pay_rdata;
  logic     cancel_q;

  blr_ram_1r1w #(
      .DEPTH(PAYLOAD_ROWS),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (tracker_win && !drop),
      .raddr_i (win_index),
      .rvalid_o(pay_rvalid),
      .rdata_o (pay_rdata),
      .we_i    (pay_we_i),
      .waddr_i (pay_waddr_i),
      .wdata_i (pay_wdata_i),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  // The data-cancel flag arrives after allocation, so it is kept in a flop
  // per tracker and merged here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= tracker_pick_q && cancel_i[pick_q.id[TRK_W-1:0]];
    end
  end

  always_comb begin
    payload_o             = pay_rdata;
    payload_o.data_cancel = cancel_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(GrantIsReady, (grant_o & ~ready_i) == '0)
  `BLR_ASSERT_IN_RESET(NoMaintInReset, !maint_ready_o)
  `BLR_ASSERT(GrantOneHot, $onehot0(grant_o))
  `BLR_ASSERT(GrantBankOpen, (grant_o & ~bank_free) == '0)
  `BLR_ASSERT(GrantSetFree, (grant_o & ~set_free) == '0)
  `BLR_ASSERT(LastSetIsPick, last_valid_q == pick_q.valid &&
                             (!pick_q.valid || last_set_q == set_of(pick_q.addr)))
  `BLR_ASSERT(PickNotSameSet, pick_q.valid && $past(pick_q.valid) |->
                              set_of(pick_q.addr) != set_of($past(pick_q.addr)))
  `BLR_ASSERT(ClassHasRequest, win |-> class_req[win_class])
  `BLR_ASSERT(EvictMatchesArb, win && win_class == PICK_EVICT |-> evict_valid)
  `BLR_ASSERT(NormalMatchesArb, win && win_class == PICK_NORMAL |-> normal_valid)
  `BLR_ASSERT(MaintHeld, maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(maint_pick_i))
  `BLR_ASSERT(PayloadWithPick, pay_rvalid == $past(tracker_pick_q))
  /* verilator lint_on SYNCASYNCNET */

endmodule
