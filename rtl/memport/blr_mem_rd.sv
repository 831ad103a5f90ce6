// =============================================================================
// blr_mem_rd.sv : AXI read trackers, WBB forwards and line fills
// =============================================================================

`include "blr_assert.svh"

module blr_mem_rd
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Read slots for P4, requests from P5
    output logic        [MEM_RD_FREE_W-1:0] rd_free_o,
    input  mem_rd_req_t                     mem_rd_i,

    // WBB lookup of a new read
    output line_addr_t                   wbb_read_addr_o,
    input  logic                         wbb_read_link_i,
    input  logic       [      WBB_W-1:0] wbb_read_idx_i,
    input  logic       [WBB_ENTRIES-1:0] entry_pending_i,
    input  logic       [WBB_ENTRIES-1:0] entry_ram_i,
    output logic       [WBB_ENTRIES-1:0] read_ref_o,

    // Forward reads of the WBB RAM
    output logic                 fwd_valid_o,
    output logic [    WBB_W-1:0] fwd_idx_o,
    output logic [HOME_ID_W-1:0] fwd_id_o,
    input  logic                 fwd_ready_i,
    input  logic                 fwd_data_valid_i,
    input  logic [HOME_ID_W-1:0] fwd_data_id_i,
    input  logic [   LINE_W-1:0] fwd_data_i,
    input  logic [ GRANULES-1:0] fwd_poison_i,

    // Write in flight for the AR candidate
    output line_addr_t                ar_query_addr_o,
    input  logic                      ar_query_hit_i,
    input  logic       [AXI_ID_W-1:0] ar_query_id_i,
    input  logic                      b_done_i,
    input  logic       [AXI_ID_W-1:0] b_done_id_i,

    // AXI read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic [AXI_USER_W-1:0] m_axi_ruser_i,

    // Data-buffer fill
    output logic         dbuf_wr_valid_o,
    output dbuf_wr_t     dbuf_wr_o,
    input  logic         dbuf_wr_ready_i,
    output mem_rd_done_t mem_rd_done_o,

    output err_report_t       err_o,
    output logic              evt_read_o,
    output logic              bw_rd_valid_o,
    output logic [PART_W-1:0] bw_rd_part_o,
    output logic        busy_o
);

  localparam int unsigned Slots = AXI_RD_TRK;
  localparam int unsigned SlotW = AXI_ID_W;
  localparam int unsigned ArDepth = 2;
  localparam int unsigned FillDepth = 2;
  localparam int unsigned ArCountW = $clog2(ArDepth + 1);
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam logic [2:0] SizeLine = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [2:0] ProtData = 3'b000;

  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_WBB_WAIT = 3'd1,
    SLOT_FWD      = 3'd2,
    SLOT_AR_PEND  = 3'd3,
    SLOT_AR_CHECK = 3'd4,
    SLOT_B_WAIT   = 3'd5,
    SLOT_AR_SENT  = 3'd6
  } slot_state_e;

  typedef struct packed {
    logic [SlotW-1:0] id;
    line_addr_t       addr;
  } ar_entry_t;

  typedef struct packed {
    logic [HOME_ID_W-1:0] id;
    logic                 err;
    logic [GRANULES-1:0]  poison;
    logic [LINE_W-1:0]    data;
  } fill_entry_t;

  typedef struct packed {
    logic                valid;
    logic [SlotW-1:0]    id;
    logic [1:0]          resp;
    logic                last;
    logic [GRANULES-1:0] user;
  } r_stage_t;

  function automatic logic [WBB_ENTRIES-1:0] decode(input logic valid, input logic [WBB_W-1:0] idx);
    return valid ? WBB_ENTRIES'(1) << idx : '0;
  endfunction

  // ===========================================================================
  // Slot table
  // ===========================================================================
  slot_state_e [        Slots-1:0]                state_q;
  slot_state_e [        Slots-1:0]                state_d;
  logic        [        Slots-1:0][HOME_ID_W-1:0] home_q;
  line_addr_t  [        Slots-1:0]                addr_q;
  logic        [        Slots-1:0][   PART_W-1:0] part_q;
  logic        [        Slots-1:0][    WBB_W-1:0] idx_q;
  logic        [        Slots-1:0][ AXI_ID_W-1:0] wait_id_q;
  logic        [MEM_RD_FREE_W-1:0]                free_count_q;
  logic                                           active_q;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  logic        [        Slots-1:0]                slot_free;
  logic        [        Slots-1:0]                alloc_onehot;
  logic        [        SlotW-1:0]                alloc_idx;
  logic                                           alloc_any;
  logic                                           alloc;

  for (genvar s = 0; s < Slots; s++) begin : g_free
    assign slot_free[s] = state_q[s] == SLOT_FREE;
  end

  blr_prio_enc #(
      .N(Slots)
  ) u_alloc_pick (
      .in_i    (slot_free),
      .onehot_o(alloc_onehot),
      .index_o (alloc_idx),
      .valid_o (alloc_any)
  );

  assign alloc = mem_rd_i.valid;
  assign wbb_read_addr_o = mem_rd_i.addr;

  // A request in P5 takes a slot that P4 must not count again
  assign rd_free_o = free_count_q - MEM_RD_FREE_W'(mem_rd_i.valid && free_count_q != '0);

  // ===========================================================================
  // Forward stage
  // ===========================================================================
  logic                  fwd_q;
  logic [     WBB_W-1:0] fwd_idx_q;
  logic [ HOME_ID_W-1:0] fwd_id_q;
  logic [     Slots-1:0] fwd_request;
  logic [     Slots-1:0] fwd_grant;
  logic [     SlotW-1:0] fwd_grant_idx;
  logic                  fwd_grant_valid;
  logic                  fwd_load;
  logic                  fwd_issue;
  logic [           1:0] fwd_due_q;
  logic [FillCountW-1:0] fwd_count;
  logic                  fwd_room;

  for (genvar s = 0; s < Slots; s++) begin : g_fwd_request
    assign fwd_request[s] = state_q[s] == SLOT_FWD;
  end

  blr_rr_arb #(
      .N(Slots)
  ) u_fwd_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (fwd_request),
      .advance_i    (fwd_load),
      .grant_o      (fwd_grant),
      .grant_index_o(fwd_grant_idx),
      .grant_valid_o(fwd_grant_valid)
  );

  // Forward data returns two cycles after the RAM read, so its queue slot is
  // claimed before the stage loads.
  assign fwd_room  = ((FillCountW + 1)'(fwd_count) + (FillCountW + 1)'(fwd_due_q[0]) +
      (FillCountW + 1)'(fwd_due_q[1])) < (FillCountW + 1)'(FillDepth);
  assign fwd_load = fwd_grant_valid && !fwd_q && fwd_room;
  assign fwd_issue = fwd_q && fwd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q     <= 1'b0;
      fwd_idx_q <= '0;
      fwd_id_q  <= '0;
      fwd_due_q <= '0;
    end else begin
      if (fwd_load) begin
        fwd_q     <= 1'b1;
        fwd_idx_q <= idx_q[fwd_grant_idx];
        fwd_id_q  <= home_q[fwd_grant_idx];
      end else if (fwd_issue) begin
        fwd_q <= 1'b0;
      end
      fwd_due_q <= {fwd_due_q[0], fwd_issue};
    end
  end

  assign fwd_valid_o = fwd_q;
  assign fwd_idx_o   = fwd_idx_q;
  assign fwd_id_o    = fwd_id_q;

  // ===========================================================================
  // Address stage
  // ===========================================================================
  // The candidate is checked against the write trackers one cycle after the
  // pick. A line with a write in flight waits for its B response.
  logic                      ar_cand_q;
  logic       [   SlotW-1:0] ar_cand_idx_q;
  line_addr_t                ar_cand_addr_q;
  logic       [   Slots-1:0] ar_request;
  logic       [   Slots-1:0] ar_grant;
  logic       [   SlotW-1:0] ar_grant_idx;
  logic                      ar_grant_valid;
  logic                      ar_pick;
  logic                      ar_push;
  logic                      ar_hold;
  ar_entry_t                 ar_in;
  ar_entry_t                 ar_out;
  logic                      ar_in_ready;
  logic                      ar_out_valid;
  logic       [ArCountW-1:0] ar_count;

  for (genvar s = 0; s < Slots; s++) begin : g_ar_request
    assign ar_request[s] = state_q[s] == SLOT_AR_PEND;
  end

  blr_rr_arb #(
      .N(Slots)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_request),
      .advance_i    (ar_pick),
      .grant_o      (ar_grant),
      .grant_index_o(ar_grant_idx),
      .grant_valid_o(ar_grant_valid)
  );

  assign ar_pick = ar_grant_valid && ((ar_count + ArCountW'(ar_cand_q)) < ArCountW'(ArDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_cand_q     <= 1'b0;
      ar_cand_idx_q <= '0;
    end else begin
      ar_cand_q     <= ar_pick;
      ar_cand_idx_q <= ar_grant_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_cand_addr_q <= addr_q[ar_grant_idx];
  end

  assign ar_query_addr_o = ar_cand_addr_q;
  assign ar_hold         = ar_cand_q && ar_query_hit_i;
  assign ar_push         = ar_cand_q && !ar_query_hit_i;
  assign ar_in.id        = ar_cand_idx_q;
  assign ar_in.addr      = ar_cand_addr_q;

  blr_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(ArDepth)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_out_valid),
      .out_ready_i(m_axi_arready_i && init_done_i),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  // ===========================================================================
  // Read data stage
  // ===========================================================================
  r_stage_t                     r_q;
  logic        [    LINE_W-1:0] r_data_q;
  logic                         r_known;
  logic                         r_error;
  logic                         r_leave;
  logic                         r_retire;
  fill_entry_t                  r_in;
  fill_entry_t                  r_out;
  logic                         r_in_ready;
  logic                         r_out_valid;
  logic                         r_out_ready;
  // The queue's own ready gives its room
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [FillCountW-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_known = r_q.valid && (state_q[r_q.id] == SLOT_AR_SENT);
  assign r_error = r_q.resp[1];
  assign r_leave = r_q.valid && (!r_known || r_in_ready);
  assign r_retire = r_known && r_in_ready;

  assign m_axi_rready_o = active_q && (!r_q.valid || r_leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else if (m_axi_rready_o) begin
      r_q.valid <= m_axi_rvalid_i;
      r_q.id    <= m_axi_rid_i;
      r_q.resp  <= m_axi_rresp_i;
      r_q.last  <= m_axi_rlast_i;
      r_q.user  <= m_axi_ruser_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rready_o && m_axi_rvalid_i) begin
      r_data_q <= m_axi_rdata_i;
    end
  end

  // A read error delivers the line with every granule poisoned
  assign r_in.id     = home_q[r_q.id];
  assign r_in.err    = r_error;
  assign r_in.poison = r_error ? '1 : r_q.user;
  assign r_in.data   = r_data_q;

  blr_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(FillDepth)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_retire),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_out_ready),
      .out_data_o (r_out),
      .count_o    (r_count)
  );

  // ===========================================================================
  // Forward data queue
  // ===========================================================================
  fill_entry_t f_in;
  fill_entry_t f_out;
  logic        f_in_ready;
  logic        f_out_valid;
  logic        f_out_ready;

  assign f_in.id     = fwd_data_id_i;
  assign f_in.err    = 1'b0;
  assign f_in.poison = fwd_poison_i;
  assign f_in.data   = fwd_data_i;

  blr_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(FillDepth)
  ) u_fwd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fwd_data_valid_i),
      .in_ready_o (f_in_ready),
      .in_data_i  (f_in),
      .out_valid_o(f_out_valid),
      .out_ready_i(f_out_ready),
      .out_data_o (f_out),
      .count_o    (fwd_count)
  );

  // ===========================================================================
  // Data-buffer fill
  // ===========================================================================
  logic         fwd_turn_q;
  logic         lock_q;
  logic         lock_fwd_q;
  logic         use_fwd;
  fill_entry_t  fill;
  logic         fill_take;
  mem_rd_done_t done_q;

  // An offer the data buffer has not taken keeps its source
  assign use_fwd          = lock_q ? lock_fwd_q : f_out_valid && (!r_out_valid || fwd_turn_q);
  assign fill             = use_fwd ? f_out : r_out;
  assign fill_take        = dbuf_wr_valid_o && dbuf_wr_ready_i;
  assign r_out_ready      = dbuf_wr_ready_i && !use_fwd;
  assign f_out_ready      = dbuf_wr_ready_i && use_fwd;

  assign dbuf_wr_valid_o  = r_out_valid || f_out_valid;
  assign dbuf_wr_o.id     = fill.id;
  assign dbuf_wr_o.src    = FILL_MEM;
  assign dbuf_wr_o.be     = '1;
  assign dbuf_wr_o.poison = fill.poison;
  assign dbuf_wr_o.data   = fill.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_turn_q <= 1'b0;
      lock_q     <= 1'b0;
      lock_fwd_q <= 1'b0;
      done_q     <= '0;
    end else begin
      lock_q     <= dbuf_wr_valid_o && !dbuf_wr_ready_i;
      lock_fwd_q <= use_fwd;
      if (fill_take && r_out_valid && f_out_valid) begin
        fwd_turn_q <= !use_fwd;
      end
      done_q.valid <= fill_take;
      done_q.id    <= fill.id;
      done_q.err   <= fill.err;
    end
  end

  assign mem_rd_done_o = done_q;

  // ===========================================================================
  // Slot update
  // ===========================================================================
  logic [Slots-1:0] b_wake;
  logic [Slots-1:0] wbb_ready;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assign b_wake[s]    = b_done_i && (wait_id_q[s] == b_done_id_i);
    assign wbb_ready[s] = !entry_pending_i[idx_q[s]];

    always_comb begin
      state_d[s] = state_q[s];
      unique case (state_q[s])
        SLOT_FREE: begin
          if (alloc && alloc_onehot[s]) begin
            state_d[s] = wbb_read_link_i ? SLOT_WBB_WAIT : SLOT_AR_PEND;
          end
        end
        SLOT_WBB_WAIT: begin
          if (wbb_ready[s]) begin
            state_d[s] = entry_ram_i[idx_q[s]] ? SLOT_FWD : SLOT_AR_PEND;
          end
        end
        SLOT_FWD: begin
          if (fwd_load && fwd_grant[s]) begin
            state_d[s] = SLOT_FREE;
          end
        end
        SLOT_AR_PEND: begin
          if (ar_pick && ar_grant[s]) begin
            state_d[s] = SLOT_AR_CHECK;
          end
        end
        SLOT_AR_CHECK: begin
          if (ar_cand_q && ar_cand_idx_q == SlotW'(s)) begin
            state_d[s] = ar_hold ? SLOT_B_WAIT : SLOT_AR_SENT;
          end
        end
        SLOT_B_WAIT: begin
          if (b_wake[s]) begin
            state_d[s] = SLOT_AR_PEND;
          end
        end
        SLOT_AR_SENT: begin
          if (r_retire && r_q.id == SlotW'(s)) begin
            state_d[s] = SLOT_FREE;
          end
        end
        default: state_d[s] = SLOT_FREE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      state_q      <= {Slots{SLOT_FREE}};
      wait_id_q    <= '0;
      free_count_q <= MEM_RD_FREE_W'(Slots);
    end else begin
      active_q <= 1'b1;
      state_q  <= state_d;
      if (ar_hold) begin
        wait_id_q[ar_cand_idx_q] <= ar_query_id_i;
      end
      free_count_q <= free_count_q - MEM_RD_FREE_W'(alloc) + MEM_RD_FREE_W'(fwd_load) +
          MEM_RD_FREE_W'(r_retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      home_q[alloc_idx] <= mem_rd_i.id;
      addr_q[alloc_idx] <= mem_rd_i.addr;
      part_q[alloc_idx] <= mem_rd_i.part;
      idx_q[alloc_idx]  <= wbb_read_idx_i;
    end
  end

  // Entries still needed by waiting reads
  always_comb begin
    read_ref_o = decode(fwd_q, fwd_idx_q);
    for (int unsigned s = 0; s < Slots; s++) begin
      read_ref_o = read_ref_o |
          decode(state_q[s] == SLOT_WBB_WAIT || state_q[s] == SLOT_FWD, idx_q[s]);
    end
  end

  // ===========================================================================
  // Errors and events
  // ===========================================================================
  err_report_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      evt_read_o    <= 1'b0;
      bw_rd_valid_o <= 1'b0;
      bw_rd_part_o  <= '0;
    end else begin
      err_q <= '0;
      if (r_q.valid && !r_known) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_AXI_BAD_ID;
        err_q.syndrome <= {r_q.id, r_q.resp};
      end else if (r_retire && r_error) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_AXI_RRESP;
        err_q.addr     <= addr_q[r_q.id];
        err_q.set      <= set_of(addr_q[r_q.id]);
        err_q.syndrome <= {r_q.id, r_q.resp};
      end else if (r_retire && (r_q.user != '0)) begin
        err_q.valid    <= 1'b1;
        err_q.etype    <= ERR_POISON_IN;
        err_q.addr     <= addr_q[r_q.id];
        err_q.set      <= set_of(addr_q[r_q.id]);
        err_q.syndrome <= r_q.user;
      end
      evt_read_o    <= m_axi_arvalid_o && m_axi_arready_i;
      bw_rd_valid_o <= m_axi_arvalid_o && m_axi_arready_i;
      bw_rd_part_o  <= part_q[ar_out.id];
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // AXI outputs
  // ===========================================================================
  assign m_axi_arvalid_o = ar_out_valid && init_done_i;
  assign m_axi_arid_o = ar_out.id;
  assign m_axi_araddr_o = {ar_out.addr, OFFSET_W'(0)};
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = SizeLine;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheNormal;
  assign m_axi_arprot_o = ProtData;

  assign busy_o = (free_count_q != MEM_RD_FREE_W'(Slots)) || fwd_q || (fwd_due_q != '0) ||
      ar_cand_q || ar_out_valid || r_q.valid || r_out_valid || f_out_valid || done_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  function automatic logic line_outstanding(input slot_state_e [Slots-1:0] state,
                                            input line_addr_t [Slots-1:0] addr,
                                            input line_addr_t line);
    for (int unsigned s = 0; s < Slots; s++) begin
      if (state[s] == SLOT_AR_SENT && addr[s] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [MEM_RD_FREE_W-1:0] idle_slots;

  always_comb begin
    idle_slots = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      idle_slots = idle_slots + MEM_RD_FREE_W'(slot_free[s]);
    end
  end
`endif

  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(RequestKnown, mem_rd_i.valid)
  `BLR_ASSERT_KNOWN(RValidKnown, m_axi_rvalid_i)
  `BLR_ASSERT(RequestHasSlot, mem_rd_i.valid |-> alloc_any)
  `BLR_ASSERT(FreeCountMatches, free_count_q == idle_slots)
  `BLR_ASSERT(OneReadPerLine, ar_push |-> !line_outstanding(state_q, addr_q, ar_cand_addr_q))
  `BLR_ASSERT(ArQueueHasRoom, ar_push |-> ar_in_ready)
  `BLR_ASSERT(FwdQueueHasRoom, fwd_data_valid_i |-> f_in_ready)
  `BLR_ASSERT(SingleBeat, r_q.valid |-> r_q.last)
  `BLR_ASSERT(ArStable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                        (m_axi_arid_o) && $stable(m_axi_araddr_o))
  `BLR_ASSERT(FillStable, dbuf_wr_valid_o && !dbuf_wr_ready_i |=> dbuf_wr_valid_o && $stable
                          (dbuf_wr_o))
  `BLR_ASSERT(QuietBeforeInit, !init_done_i |-> !m_axi_arvalid_o)
  `BLR_COVER(AllSlotsBusy, free_count_q == '0)
  `BLR_COVER(ReadWaitsForB, ar_hold)
  `BLR_COVER(ForwardIssued, fwd_issue)
  `BLR_COVER(ReadError, r_retire && r_error)
  `BLR_COVER(ReadPoison, r_retire && !r_error && (r_q.user != '0))
  `BLR_COVER(UnknownRid, r_q.valid && !r_known)
  `BLR_COVER(FillContention, r_out_valid && f_out_valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
