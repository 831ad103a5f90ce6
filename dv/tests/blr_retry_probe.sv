// =============================================================================
// blr_retry_probe.sv : REQ admission events for the Retry wait tests
// =============================================================================

// Bound into every blr_ingress_req of the four-slice testbench. Logs only
// while blr_test_pkg::rw_on is set, and adds to the resend figures only
// while blr_test_pkg::perf_on is set.
module blr_retry_probe
  import blr_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   req_valid_i,
    input req_flit_t              req_flit_i,
    input logic   [REQ_LANES-1:0] req_crd_o,
    input logic                   alloc_valid_o,
    input alloc_req_t             alloc_req_o,
    input logic                   alloc_ready_i,
    input logic                   rsp_valid_o,
    input rsp_flit_t              rsp_flit_o,
    input logic                   rsp_ready_i,
    input logic       [TRK_W-1:0] free_cnt_i,
    input logic       [TRK_W-1:0] held_cnt_o,
    input logic                   trk_wait_i
);

  int slice = -1;

  initial slice = blr_tb_pkg::slice_of_path($sformatf("%m"));

  localparam int unsigned CREDIT_KEYS = 2 ** (NODE_W + 1);

  // PCrdGrant times per node and class, matched in order with the resends
  longint grant_at[CREDIT_KEYS][$];
  longint arrive_at[CREDIT_KEYS][$];

  function automatic int credit_key(logic [NODE_W-1:0] node, req_class_e cls);
    return int'({node, cls});
  endfunction

  function automatic req_class_e class_of(req_op_e opcode);
    return (opcode inside {REQ_WRITE_BACK, REQ_EVICT}) ? CLASS_EVICTION : CLASS_NORMAL;
  endfunction

  // ===========================================================================
  // Grant to resend
  // ===========================================================================
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      for (int k = 0; k < CREDIT_KEYS; k++) begin
        grant_at[k].delete();
        arrive_at[k].delete();
      end
    end else if (slice >= 0) begin
      int unsigned s;
      longint now;
      s   = unsigned'(slice);
      now = blr_tb_pkg::tb_cycle;

      if (rsp_valid_o && rsp_ready_i && rsp_flit_o.opcode == RSP_PCRD_GRANT) begin
        grant_at[credit_key(rsp_flit_o.tgt_id, rsp_flit_o.pcrd_class)].push_back(now);
        if (blr_test_pkg::perf_on) blr_test_pkg::perf_hold[s][blr_test_pkg::PH_GRANTS]++;
      end

      if (req_valid_i && blr_test_pkg::perf_on)
        blr_test_pkg::perf_hold[s][req_flit_i.allow_retry ? blr_test_pkg::PH_REQ_NEW :
                                   blr_test_pkg::PH_REQ_RESEND]++;

      if (req_valid_i && !req_flit_i.allow_retry) begin
        int key;
        key = credit_key(req_flit_i.src_id, class_of(req_flit_i.opcode));
        if (grant_at[key].size() != 0) begin
          longint granted;
          granted = grant_at[key].pop_front();
          arrive_at[key].push_back(granted);
          if (blr_test_pkg::perf_on) begin
            blr_test_pkg::perf_hold[s][blr_test_pkg::PH_ARRIVE_SUM] += now - granted;
            blr_test_pkg::perf_hold[s][blr_test_pkg::PH_ARRIVE_N]++;
          end
        end
      end

      if (alloc_valid_o && alloc_ready_i && alloc_req_o.held) begin
        int key;
        key = credit_key(alloc_req_o.flit.src_id, alloc_req_o.cls);
        if (arrive_at[key].size() != 0) begin
          longint granted;
          granted = arrive_at[key].pop_front();
          if (blr_test_pkg::perf_on) begin
            blr_test_pkg::perf_hold[s][blr_test_pkg::PH_ALLOC_SUM] += now - granted;
            blr_test_pkg::perf_hold[s][blr_test_pkg::PH_ALLOC_N]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Event log
  // ===========================================================================
  always @(posedge clk_i) begin
    if (slice >= 0 && rst_ni === 1'b1) begin
      int unsigned s;
      s = unsigned'(slice);
      blr_test_pkg::rw_free[s] = int'(free_cnt_i);
      blr_test_pkg::rw_held[s] = int'(held_cnt_o);
      if (blr_test_pkg::rw_on) begin
        if (req_valid_i)
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle, blr_test_pkg::RW_ARRIVE,
              req_flit_i.src_id, req_flit_i.txn_id, req_flit_i.addr, req_flit_i.opcode,
              req_flit_i.allow_retry, RESP_OK, int'(free_cnt_i)});
        if (alloc_valid_o && alloc_ready_i)
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle, blr_test_pkg::RW_ALLOC,
              alloc_req_o.flit.src_id, alloc_req_o.flit.txn_id, alloc_req_o.flit.addr,
              alloc_req_o.flit.opcode, alloc_req_o.flit.allow_retry, RESP_OK, int'(free_cnt_i)});
        if (rsp_valid_o && rsp_ready_i)
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle,
              rsp_flit_o.opcode == RSP_RETRY_ACK ? blr_test_pkg::RW_RETRY :
              rsp_flit_o.opcode == RSP_PCRD_GRANT ? blr_test_pkg::RW_GRANT : blr_test_pkg::RW_COMP,
              rsp_flit_o.tgt_id, rsp_flit_o.txn_id, '0, '0, 1'b0, rsp_flit_o.resp_err,
              int'(free_cnt_i)});
        if (req_crd_o[REQ_LANE_NEW])
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle, blr_test_pkg::RW_CREDIT, '0,
              '0, '0, '0, 1'b0, RESP_OK, int'(free_cnt_i)});
        if (req_crd_o[REQ_LANE_PRIORITY])
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle,
              blr_test_pkg::RW_CREDIT_PRIORITY, '0, '0, '0, '0, 1'b0, RESP_OK, int'(free_cnt_i)});
        if (trk_wait_i) begin
          blr_test_pkg::rw_trk_wait[s]++;
          blr_test_pkg::rw_log[s].push_back('{blr_tb_pkg::tb_cycle, blr_test_pkg::RW_TRK, '0,
              '0, '0, '0, 1'b0, RESP_OK, int'(free_cnt_i)});
        end
      end
    end
  end

endmodule
