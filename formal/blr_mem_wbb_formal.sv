// =============================================================================
// blr_mem_wbb_formal.sv : proof harness for blr_mem_wbb
// =============================================================================

module blr_mem_wbb_formal
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       match_valid_i,
    input line_addr_t match_addr_i,
    input logic       match_inflight_i,

    input wbb_lane_t [WBB_LANES-1:0] wbb_rsv_i,
    input wbb_lane_t [     WAYS-1:0] wbb_drain_i,

    input logic      wbb_fill_valid_i,
    input wbb_fill_t wbb_fill_i,
    input logic      wbb_copy_valid_i,
    input wbb_copy_t wbb_copy_i,

    input logic                 dbuf_rd_ready_i,
    input logic [   LINE_W-1:0] dbuf_rd_data_i,
    input logic [ GRANULES-1:0] dbuf_rd_poison_i,

    input line_addr_t                   read_addr_i,
    input logic       [WBB_ENTRIES-1:0] read_ref_i,

    input logic                 fwd_valid_i,
    input logic [    WBB_W-1:0] fwd_idx_i,
    input logic [HOME_ID_W-1:0] fwd_id_i,

    input logic                launch_ready_i,
    input logic                drain_query_hit_i,
    input logic [AXI_ID_W-1:0] drain_query_id_i,
    input logic                b_done_i,
    input logic [AXI_ID_W-1:0] b_done_id_i
);

  localparam int unsigned Lanes = WBB_LANES + WAYS;

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Lane environment
  // ===========================================================================
  // P5 and the drain never send one line on two lanes in a cycle, and two
  // lanes never end on one entry. The unit asserts both in simulation
  // (LaneLinesDiffer, LaneEntriesDiffer).
  wbb_lane_t [    Lanes-1:0]            lane_in;
  logic      [    Lanes-1:0][WBB_W-1:0] lane_idx;
  logic      [WBB_LANES-1:0][WBB_W-1:0] rsv_idx;
  logic      [     WAYS-1:0][WBB_W-1:0] drain_idx;
  logic                                 same_line;
  logic                                 same_entry;

  assign lane_in  = {wbb_drain_i, wbb_rsv_i};
  assign lane_idx = {drain_idx, rsv_idx};

  always_comb begin
    same_line  = 1'b0;
    same_entry = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned m = l + 1; m < Lanes; m++) begin
        if (lane_in[l].valid && lane_in[m].valid) begin
          if (lane_in[l].addr == lane_in[m].addr) same_line = 1'b1;
          if (lane_idx[l] == lane_idx[m]) same_entry = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!same_line);
      assume (!same_entry);
    end
  end

  blr_mem_wbb u_wbb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .match_valid_i     (match_valid_i),
      .match_addr_i      (match_addr_i),
      .match_inflight_i  (match_inflight_i),
      .match_o           (),
      .wbb_free_o        (),
      .wbb_rsv_i         (wbb_rsv_i),
      .wbb_rsv_idx_o     (rsv_idx),
      .wbb_drain_i       (wbb_drain_i),
      .wbb_drain_idx_o   (drain_idx),
      .wbb_fill_valid_i  (wbb_fill_valid_i),
      .wbb_fill_i        (wbb_fill_i),
      .wbb_fill_ready_o  (),
      .wbb_copy_valid_i  (wbb_copy_valid_i),
      .wbb_copy_i        (wbb_copy_i),
      .wbb_copy_ready_o  (),
      .dbuf_rd_valid_o   (),
      .dbuf_rd_id_o      (),
      .dbuf_rd_ready_i   (dbuf_rd_ready_i),
      .dbuf_rd_data_i    (dbuf_rd_data_i),
      .dbuf_rd_poison_i  (dbuf_rd_poison_i),
      .read_addr_i       (read_addr_i),
      .read_link_o       (),
      .read_idx_o        (),
      .entry_pending_o   (),
      .entry_ram_o       (),
      .read_ref_i        (read_ref_i),
      .fwd_valid_i       (fwd_valid_i),
      .fwd_idx_i         (fwd_idx_i),
      .fwd_id_i          (fwd_id_i),
      .fwd_ready_o       (),
      .fwd_data_valid_o  (),
      .fwd_data_id_o     (),
      .launch_valid_o    (),
      .launch_addr_o     (),
      .launch_part_o     (),
      .launch_ready_i    (launch_ready_i),
      .wdata_valid_o     (),
      .rdata_o           (),
      .rpoison_o         (),
      .drain_query_addr_o(),
      .drain_query_hit_i (drain_query_hit_i),
      .drain_query_id_i  (drain_query_id_i),
      .b_done_i          (b_done_i),
      .b_done_id_i       (b_done_id_i),
      .busy_o            ()
  );

endmodule
