// =============================================================================
// blr_tracker_bi_entry.sv : one back-invalidation table entry
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_bi_entry
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic active_i,
    input logic retire_i,

    // Events
    input logic       create_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The BI's line is kept by the chain
    input bi_create_t bi_create_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       snp_done_i,
    input logic       snp_dirty_i,
    input logic       wr_done_i,
    input logic       wbb_done_i,

    // Grants
    input logic snp_grant_i,
    input logic wr_grant_i,
    input logic wbb_grant_i,

    // Status and requests
    output logic                free_o,
    output logic                done_o,
    output logic                snp_req_o,
    output logic [CLUSTERS-1:0] presence_o,
    output logic                wr_req_o,
    output logic                wbb_req_o,
    output logic                wbb_release_o,
    output logic                way_rsv_o,
    output way_t                way_o,
    output logic [   WBB_W-1:0] wbb_idx_o
);

  // ===========================================================================
  // Events
  // ===========================================================================
  logic create;
  logic snp_hit;
  logic wr_hit;
  logic wbb_hit;

  assign create  = create_i;
  assign snp_hit = snp_done_i;
  assign wr_hit  = wr_done_i;
  assign wbb_hit = wbb_done_i;

  // ===========================================================================
  // State
  // ===========================================================================
  bi_state_e state_d, state_q;
  logic [CLUSTERS-1:0] presence_d, presence_q;
  dest_e dest_d, dest_q;
  way_t way_d, way_q;
  logic [WBB_W-1:0] wbb_idx_d, wbb_idx_q;
  logic need_snp_d, need_snp_q;
  logic dirty_d, dirty_q;
  write_e wr_kind_d, wr_kind_q;
  logic wr_req_d, wr_req_q;
  logic wr_wait_d, wr_wait_q;

  always_comb begin
    state_d    = state_q;
    presence_d = presence_q;
    dest_d     = dest_q;
    way_d      = way_q;
    wbb_idx_d  = wbb_idx_q;
    need_snp_d = need_snp_q;
    dirty_d    = dirty_q;
    wr_kind_d  = wr_kind_q;
    wr_req_d   = wr_req_q;
    wr_wait_d  = wr_wait_q;

    // Completions
    if (snp_hit && need_snp_q) begin
      need_snp_d = 1'b0;
      dirty_d    = dirty_q || snp_dirty_i;
    end
    if (wr_wait_q && ((wr_kind_q == WR_LLC) ? wr_hit : wbb_hit)) begin
      wr_wait_d = 1'b0;
    end
    if (wr_grant_i || wbb_grant_i) begin
      wr_req_d  = 1'b0;
      wr_wait_d = wr_kind_q != WR_RELEASE;
    end

    unique case (state_q)
      BI_FREE: begin
        if (create) begin
          state_d    = BI_WAIT;
          presence_d = bi_create_i.presence;
          way_d      = bi_create_i.way;
          wbb_idx_d  = bi_create_i.wbb_idx;
          need_snp_d = bi_create_i.presence != '0;
          dirty_d    = 1'b0;
          wr_kind_d  = WR_NONE;
          wr_req_d   = 1'b0;
          wr_wait_d  = 1'b0;
          if (bi_create_i.to_llc) begin
            dest_d = DEST_LLC;
          end else if (bi_create_i.excl) begin
            dest_d = DEST_WBB;
          end else begin
            dest_d = DEST_NONE;
          end
        end
      end

      BI_WAIT: begin
        if (active_i) begin
          state_d = need_snp_q ? BI_SNP : BI_GATHER;
        end
      end

      BI_SNP: begin
        if (snp_grant_i) begin
          state_d = BI_GATHER;
        end
      end

      BI_GATHER: begin
        if (!need_snp_d) begin
          wr_kind_d = write_kind(dest_q, dirty_d, 1'b1, 1'b0, 1'b0);
          wr_req_d  = write_kind(dest_q, dirty_d, 1'b1, 1'b0, 1'b0) != WR_NONE;
          state_d   = BI_DONE;
        end
      end

      BI_DONE: begin
        if (retire_i) begin
          state_d = BI_FREE;
        end
      end

      default: begin
        state_d = BI_FREE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= BI_FREE;
      presence_q <= '0;
      dest_q     <= DEST_NONE;
      way_q      <= '0;
      wbb_idx_q  <= '0;
      need_snp_q <= 1'b0;
      dirty_q    <= 1'b0;
      wr_kind_q  <= WR_NONE;
      wr_req_q   <= 1'b0;
      wr_wait_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      presence_q <= presence_d;
      dest_q     <= dest_d;
      way_q      <= way_d;
      wbb_idx_q  <= wbb_idx_d;
      need_snp_q <= need_snp_d;
      dirty_q    <= dirty_d;
      wr_kind_q  <= wr_kind_d;
      wr_req_q   <= wr_req_d;
      wr_wait_q  <= wr_wait_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign free_o        = state_q == BI_FREE;
  assign done_o        = (state_q == BI_DONE) && !wr_req_q && !wr_wait_q;
  assign snp_req_o     = state_q == BI_SNP;
  assign presence_o    = presence_q;
  assign wr_req_o      = wr_req_q && (wr_kind_q == WR_LLC);
  assign wbb_req_o     = wr_req_q && (wr_kind_q inside {WR_WBB, WR_RELEASE});
  assign wbb_release_o = wr_kind_q == WR_RELEASE;
  assign way_rsv_o     = (state_q != BI_FREE) && (dest_q == DEST_LLC);
  assign way_o         = way_q;
  assign wbb_idx_o     = wbb_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(CreateOnlyFree, create |-> state_q == BI_FREE)
  `BLR_ASSERT(RetireOnlyWhenClear, retire_i |-> done_o && active_i)
  `BLR_ASSERT(SnpGrantRequested, snp_grant_i |-> snp_req_o)
  `BLR_ASSERT(WrGrantRequested, wr_grant_i |-> wr_req_o)
  `BLR_ASSERT(WbbGrantRequested, wbb_grant_i |-> wbb_req_o)
  `BLR_ASSERT(SnpDoneExpected, snp_hit |-> need_snp_q && state_q == BI_GATHER)
  `BLR_ASSERT(WrDoneExpected, wr_hit |-> wr_wait_q && wr_kind_q == WR_LLC)
  `BLR_ASSERT(WbbDoneExpected, wbb_hit |-> wr_wait_q && wr_kind_q == WR_WBB)
  `BLR_ASSERT(DirtyDataHasPlace, snp_hit && snp_dirty_i |-> dest_q != DEST_NONE)
  `BLR_ASSERT(ActiveOnceSnooping, state_q inside {BI_SNP, BI_GATHER, BI_DONE} |-> active_i)
  `BLR_ASSERT_KNOWN(StateKnown, state_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
