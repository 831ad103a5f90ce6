// =============================================================================
// blr_tracker_entry.sv : one tracker and its state machine
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_entry
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation and lending to a BI
    input logic       take_i,
    input logic       join_i,
    input req_op_e    join_op_i,
    input logic       lend_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The BI's line is kept by the chain and its overflow slot
    input bi_create_t bi_create_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Chain
    input logic active_i,
    input logic retire_i,

    // Events
    input node_hit_t                    hit_i,
    input event_info_t                  info_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The BI fields and llc_hit of the result are not the tracker's
    input pass_result_t                 pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [RES_KINDS-1:0] wake_i,

    // Grants
    input logic pick_i,
    input logic rsp_grant_i,
    input logic dat_grant_i,
    input logic snp_grant_i,
    input logic wr_grant_i,
    input logic wbb_grant_i,
    input logic dbid_out_i,

    // Status
    output logic    free_o,
    output logic    ready_o,
    output logic    evict_class_o,
    output logic    second_o,
    output req_op_e op_o,
    output logic    passed_o,
    output logic    done_o,
    output logic    wait_bi_o,
    output logic    expect_ack_o,
    output logic    expect_data_o,
    output logic    expect_data_next_o,
    output logic    epoch_o,
    output logic    epoch_next_o,
    output logic    cancel_o,

    // Requests
    output logic                    rsp_req_o,
    output rsp_op_e                 rsp_op_o,
    output logic                    dat_req_o,
    output logic                    dat_stash_o,
    output line_state_e             dat_grant_o,
    output logic                    dat_err_o,
    output logic                    snp_req_o,
    output logic                    snp_bi_o,
    output logic                    wr_req_o,
    output logic                    wbb_req_o,
    output logic                    wbb_release_o,
    output logic                    way_rsv_o,
    output way_t                    way_o,
    output logic        [WBB_W-1:0] wbb_idx_o
);

  // ===========================================================================
  // Events
  // ===========================================================================
  logic lend;
  logic result_hit;
  logic snp_hit;
  logic ack_hit;
  logic data_hit;
  logic mem_hit;
  logic rd_hit;
  logic wr_hit;
  logic wbb_hit;

  assign lend       = lend_i;
  assign result_hit = hit_i.result;
  assign snp_hit    = hit_i.snp_done;
  assign ack_hit    = hit_i.ack;
  assign data_hit   = hit_i.data;
  assign mem_hit    = hit_i.mem_done;
  assign rd_hit     = hit_i.rd_done;
  assign wr_hit     = hit_i.wr_done;
  assign wbb_hit    = hit_i.wbb_done;

  // ===========================================================================
  // State
  // ===========================================================================
  trk_state_e state_d, state_q;
  req_op_e op_d, op_q;
  logic is_bi_d, is_bi_q;
  logic second_d, second_q;
  logic dbid_sent_d, dbid_sent_q;
  logic dbid_out_d, dbid_out_q;
  logic data_in_d, data_in_q;
  logic cancel_d, cancel_q;
  res_e sleep_res_d, sleep_res_q;
  // Held from the replay for a BI slot to the next pass result, not only while
  // asleep, so that the BI wait stays up while the woken pass goes to P4.
  logic bi_wait_d, bi_wait_q;
  logic need_snp_d, need_snp_q;
  logic need_rd_d, need_rd_q;
  logic rd_llc_d, rd_llc_q;
  logic dirty_d, dirty_q;
  logic err_d, err_q;
  line_state_e grant_d, grant_q;
  logic comp_only_d, comp_only_q;
  logic stash_d, stash_q;
  dest_e dest_d, dest_q;
  logic way_rsv_d, way_rsv_q;
  way_t way_d, way_q;
  logic [WBB_W-1:0] wbb_idx_d, wbb_idx_q;
  write_e wr_kind_d, wr_kind_q;
  logic wr_req_d, wr_req_q;
  logic wr_wait_d, wr_wait_q;
  logic ack_wait_d, ack_wait_q;
  // Flips with every DBIDResp or CompDBIDResp that leaves and is kept across
  // reuse, so the ingress can tell data that was queued before it left
  logic epoch_q;

  logic has_data;
  logic is_fix;
  logic respond_data;
  logic expect_data;
  logic gathered;

  assign has_data     = op_has_data(op_q);
  assign is_fix       = op_q == REQ_SCRUB_FIX;
  assign respond_data = op_is_read(op_q) && !comp_only_q;
  assign expect_data  = (state_q == TRK_PRE) && has_data && !second_q && dbid_out_q && !data_in_q;

  // Completions clear the registered wait flags. None can come in the cycle
  // of the pass result that sets them, which is asserted below.
  assign gathered     = !need_snp_d && !need_rd_d;

  always_comb begin
    state_d     = state_q;
    op_d        = op_q;
    is_bi_d     = is_bi_q;
    second_d    = second_q;
    dbid_sent_d = dbid_sent_q;
    dbid_out_d  = dbid_out_q || dbid_out_i;
    data_in_d   = data_in_q;
    cancel_d    = cancel_q;
    sleep_res_d = sleep_res_q;
    bi_wait_d   = bi_wait_q;
    need_snp_d  = need_snp_q;
    need_rd_d   = need_rd_q;
    rd_llc_d    = rd_llc_q;
    dirty_d     = dirty_q;
    err_d       = err_q;
    grant_d     = grant_q;
    comp_only_d = comp_only_q;
    stash_d     = stash_q;
    dest_d      = dest_q;
    way_rsv_d   = way_rsv_q;
    way_d       = way_q;
    wbb_idx_d   = wbb_idx_q;
    wr_kind_d   = wr_kind_q;
    wr_req_d    = wr_req_q;
    wr_wait_d   = wr_wait_q;
    ack_wait_d  = ack_wait_q;

    // Completions
    if (snp_hit && need_snp_q) begin
      need_snp_d = 1'b0;
      if (state_q == TRK_GATHER) begin
        dirty_d = dirty_q || info_i.snp_dirty;
      end
    end
    if (need_rd_q && (rd_llc_q ? rd_hit : mem_hit)) begin
      need_rd_d = 1'b0;
      err_d     = err_q || (!rd_llc_q && info_i.mem_err);
    end
    if (ack_hit && ack_wait_q) begin
      ack_wait_d = 1'b0;
    end
    if (wr_wait_q && ((wr_kind_q == WR_LLC) ? wr_hit : wbb_hit)) begin
      wr_wait_d = 1'b0;
    end
    if (wr_grant_i || wbb_grant_i) begin
      wr_req_d  = 1'b0;
      wr_wait_d = wr_kind_q != WR_RELEASE;
    end
    if (data_hit && expect_data) begin
      data_in_d = 1'b1;
      cancel_d  = info_i.data_cancel;
    end

    unique case (state_q)
      TRK_FREE: begin
        bi_wait_d = 1'b0;
        if (take_i || lend) begin
          state_d     = take_i ? TRK_ALLOC : TRK_BI_WAIT;
          is_bi_d     = lend;
          second_d    = 1'b0;
          dbid_sent_d = 1'b0;
          dbid_out_d  = 1'b0;
          data_in_d   = 1'b0;
          cancel_d    = 1'b0;
          need_snp_d  = lend && (bi_create_i.presence != '0);
          need_rd_d   = 1'b0;
          rd_llc_d    = 1'b0;
          dirty_d     = 1'b0;
          err_d       = 1'b0;
          comp_only_d = 1'b0;
          stash_d     = 1'b0;
          dest_d      = DEST_NONE;
          way_rsv_d   = 1'b0;
          way_d       = bi_create_i.way;
          wbb_idx_d   = bi_create_i.wbb_idx;
          wr_kind_d   = WR_NONE;
          wr_req_d    = 1'b0;
          wr_wait_d   = 1'b0;
          ack_wait_d  = 1'b0;
          if (lend) begin
            // A BI reserves a WBB entry only when the victim was unique and
            // not resident in the LLC.
            way_rsv_d = bi_create_i.to_llc;
            if (bi_create_i.to_llc) begin
              dest_d = DEST_LLC;
            end else if (bi_create_i.excl) begin
              dest_d = DEST_WBB;
            end
          end
        end
      end

      TRK_ALLOC: begin
        if (join_i) begin
          state_d = TRK_PRE;
          op_d    = join_op_i;
        end
      end

      TRK_PRE: begin
        if (pick_i) begin
          state_d = TRK_PASS;
        end
        if (rsp_grant_i) begin
          dbid_sent_d = 1'b1;
        end
      end

      TRK_SLEEP: begin
        if (wake_i[sleep_res_q]) begin
          state_d = TRK_PRE;
        end
      end

      TRK_PASS: begin
        if (result_hit) begin
          bi_wait_d = pass_i.replay && (pass_i.wake_res inside {RES_BI, RES_TRACKER});
          if (pass_i.replay) begin
            sleep_res_d = pass_i.wake_res;
            state_d     = info_i.pass_wake ? TRK_PRE : TRK_SLEEP;
          end else if (second_q) begin
            state_d = TRK_DONE;
          end else begin
            state_d     = TRK_GATHER;
            need_snp_d  = pass_i.snp_sent;
            need_rd_d   = pass_i.data_src != SRC_NONE;
            rd_llc_d    = pass_i.data_src == SRC_LLC;
            grant_d     = pass_i.grant;
            comp_only_d = pass_i.comp_only;
            stash_d     = pass_i.stash_snp;
            way_rsv_d   = pass_i.way_rsv;
            way_d       = pass_i.way;
            wbb_idx_d   = pass_i.wbb_idx;
            if (pass_i.wr_llc) begin
              dest_d = DEST_LLC;
            end else if (pass_i.wr_wbb) begin
              dest_d = DEST_WBB;
            end else begin
              dest_d = DEST_NONE;
            end
          end
        end
      end

      // A scrub repair writes back the corrected line that it read, so it
      // counts as carrying its own data. It sends nothing on the fabric.
      TRK_GATHER: begin
        if (gathered) begin
          wr_kind_d = write_kind(dest_q, dirty_d, is_bi_q, has_data || is_fix, rd_llc_q);
          wr_req_d  = wr_kind_d != WR_NONE;
          state_d   = (is_bi_q || op_q == REQ_WRITE_BACK || is_fix) ? TRK_DONE : TRK_RESPOND;
        end
      end

      TRK_RESPOND: begin
        if (respond_data ? dat_grant_i : rsp_grant_i) begin
          ack_wait_d = op_is_read(op_q);
          state_d    = (op_q == REQ_STASH_WRITE && stash_q) ? TRK_STASH_SNP : TRK_DONE;
        end
      end

      TRK_STASH_SNP: begin
        if (snp_grant_i) begin
          need_snp_d = 1'b1;
          state_d    = TRK_STASH_WAIT;
        end
      end

      TRK_STASH_WAIT: begin
        if (snp_hit) begin
          if (info_i.snp_pull) begin
            state_d = TRK_STASH_DATA;
          end else begin
            second_d = 1'b1;
            state_d  = TRK_PRE;
          end
        end
      end

      TRK_STASH_DATA: begin
        if (dat_grant_i) begin
          ack_wait_d = 1'b1;
          state_d    = TRK_DONE;
        end
      end

      TRK_DONE: begin
        if (retire_i) begin
          state_d = TRK_FREE;
        end
      end

      TRK_BI_WAIT: begin
        if (active_i) begin
          state_d = need_snp_q ? TRK_BI_SNP : TRK_GATHER;
        end
      end

      TRK_BI_SNP: begin
        if (snp_grant_i) begin
          state_d = TRK_GATHER;
        end
      end

      default: begin
        state_d = TRK_FREE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= TRK_FREE;
      op_q        <= REQ_READ_SHARED;
      is_bi_q     <= 1'b0;
      second_q    <= 1'b0;
      dbid_sent_q <= 1'b0;
      dbid_out_q  <= 1'b0;
      data_in_q   <= 1'b0;
      cancel_q    <= 1'b0;
      sleep_res_q <= RES_NONE;
      bi_wait_q   <= 1'b0;
      need_snp_q  <= 1'b0;
      need_rd_q   <= 1'b0;
      rd_llc_q    <= 1'b0;
      dirty_q     <= 1'b0;
      err_q       <= 1'b0;
      grant_q     <= ST_I;
      comp_only_q <= 1'b0;
      stash_q     <= 1'b0;
      dest_q      <= DEST_NONE;
      way_rsv_q   <= 1'b0;
      way_q       <= '0;
      wbb_idx_q   <= '0;
      wr_kind_q   <= WR_NONE;
      wr_req_q    <= 1'b0;
      wr_wait_q   <= 1'b0;
      ack_wait_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      op_q        <= op_d;
      is_bi_q     <= is_bi_d;
      second_q    <= second_d;
      dbid_sent_q <= dbid_sent_d;
      dbid_out_q  <= dbid_out_d;
      data_in_q   <= data_in_d;
      cancel_q    <= cancel_d;
      sleep_res_q <= sleep_res_d;
      bi_wait_q   <= bi_wait_d;
      need_snp_q  <= need_snp_d;
      need_rd_q   <= need_rd_d;
      rd_llc_q    <= rd_llc_d;
      dirty_q     <= dirty_d;
      err_q       <= err_d;
      grant_q     <= grant_d;
      comp_only_q <= comp_only_d;
      stash_q     <= stash_d;
      dest_q      <= dest_d;
      way_rsv_q   <= way_rsv_d;
      way_q       <= way_d;
      wbb_idx_q   <= wbb_idx_d;
      wr_kind_q   <= wr_kind_d;
      wr_req_q    <= wr_req_d;
      wr_wait_q   <= wr_wait_d;
      ack_wait_q  <= ack_wait_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= epoch_q ^ dbid_out_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign free_o = state_q == TRK_FREE;
  assign ready_o = (state_q == TRK_PRE) && active_i && (second_q || !has_data || data_in_q);
  assign evict_class_o = op_is_eviction(op_q);
  assign second_o = second_q;
  assign op_o = op_q;
  assign passed_o      = second_q || !(state_q inside {TRK_FREE, TRK_ALLOC, TRK_PRE, TRK_SLEEP,
                                                        TRK_PASS});
  assign done_o = (state_q == TRK_DONE) && !wr_req_q && !wr_wait_q && !ack_wait_q;
  assign wait_bi_o = bi_wait_q;
  assign expect_ack_o = ack_wait_q;
  assign expect_data_o = expect_data;
  assign cancel_o = cancel_q;

  // Write-data bit and epoch after this edge. The bit is written for a short
  // path: a tracker waiting for its data cannot be picked, so only the data
  // pulse clears it.
  assign expect_data_next_o = dbid_out_i || (expect_data && !data_hit);
  assign epoch_o            = epoch_q;
  assign epoch_next_o       = epoch_q ^ dbid_out_i;

  // WriteBack gets CompDBIDResp only as the active transaction of its line.
  always_comb begin
    rsp_req_o = 1'b0;
    rsp_op_o  = RSP_COMP;
    if (state_q == TRK_PRE && has_data && !second_q && !dbid_sent_q) begin
      rsp_req_o = (op_q != REQ_WRITE_BACK) || active_i;
      rsp_op_o  = (op_q == REQ_WRITE_BACK) ? RSP_COMP_DBID : RSP_DBID;
    end else if (state_q == TRK_RESPOND && !respond_data) begin
      rsp_req_o = 1'b1;
    end
  end

  assign dat_req_o     = ((state_q == TRK_RESPOND) && respond_data) || (state_q == TRK_STASH_DATA);
  assign dat_stash_o   = state_q == TRK_STASH_DATA;
  assign dat_grant_o   = grant_q;
  assign dat_err_o     = err_q;
  assign snp_req_o     = state_q inside {TRK_STASH_SNP, TRK_BI_SNP};
  assign snp_bi_o      = is_bi_q;
  assign wr_req_o      = wr_req_q && (wr_kind_q == WR_LLC);
  assign wbb_req_o     = wr_req_q && (wr_kind_q inside {WR_WBB, WR_RELEASE});
  assign wbb_release_o = wr_kind_q == WR_RELEASE;
  assign way_rsv_o     = way_rsv_q && !(state_q inside {TRK_FREE, TRK_ALLOC});
  assign way_o         = way_q;
  assign wbb_idx_o     = wbb_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A scrub repair's pass either missed or reserved and read its hit way
  logic fix_result_ok;

  assign fix_result_ok = !pass_i.snp_sent && !pass_i.wr_wbb && !pass_i.bi_alloc &&
      !pass_i.stash_snp && (pass_i.way_rsv == pass_i.wr_llc) &&
      (pass_i.data_src == (pass_i.wr_llc ? SRC_LLC : SRC_NONE));

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(LendOnlyFree, lend |-> state_q == TRK_FREE && !take_i)
  `BLR_ASSERT(JoinOnlyAllocated, join_i |-> state_q == TRK_ALLOC)
  `BLR_ASSERT(ResultOnlyInPass, result_hit |-> state_q == TRK_PASS)
  `BLR_ASSERT(RetireOnlyWhenClear, retire_i |-> done_o && active_i)
  `BLR_ASSERT(SnpDoneExpected, snp_hit |-> need_snp_q)
  `BLR_ASSERT(MemDoneExpected, mem_hit |-> need_rd_q && !rd_llc_q)
  `BLR_ASSERT(WrDoneExpected, wr_hit |-> wr_wait_q && wr_kind_q == WR_LLC)
  `BLR_ASSERT(WbbDoneExpected, wbb_hit |-> wr_wait_q && wr_kind_q == WR_WBB)
  `BLR_ASSERT(OneDestination, result_hit && !pass_i.replay |-> !(pass_i.wr_llc && pass_i.wr_wbb))
  `BLR_ASSERT(NoEventWithResult, result_hit |-> !snp_hit && !mem_hit && !rd_hit)
  `BLR_ASSERT(DirtyDataHasPlace, snp_hit && info_i.snp_dirty && is_bi_q |-> dest_q != DEST_NONE)
  `BLR_ASSERT(PassOnlyWhenActive, result_hit && !pass_i.replay |-> active_i)
  `BLR_ASSERT(
      ActiveAfterPass,
      state_q inside {TRK_GATHER, TRK_RESPOND, TRK_STASH_SNP, TRK_STASH_WAIT, TRK_STASH_DATA, TRK_DONE, TRK_BI_SNP} |-> active_i)
  `BLR_ASSERT(FixNoFabric,
              is_fix && !is_bi_q |-> !rsp_req_o && !dat_req_o && !snp_req_o && !ack_wait_q)
  `BLR_ASSERT(FixResultLocal, result_hit && !pass_i.replay && is_fix && !is_bi_q |-> fix_result_ok)
  `BLR_ASSERT(FixWritesOwnWay, wr_req_q && is_fix && !is_bi_q |-> wr_kind_q == WR_LLC && way_rsv_q)
  `BLR_ASSERT(ExpectDataNext, expect_data == $past(expect_data_next_o))
  `BLR_ASSERT(DbidOutOnceAfterGrant, dbid_out_i |-> state_q == TRK_PRE && has_data && !second_q &&
                                     dbid_sent_q && !dbid_out_q && !data_in_q)
  `BLR_ASSERT_KNOWN(StateKnown, state_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
