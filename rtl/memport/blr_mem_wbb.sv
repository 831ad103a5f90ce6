// =============================================================================
// blr_mem_wbb.sv : write-back buffer entries, RAM and drain
// =============================================================================

`include "blr_assert.svh"

module blr_mem_wbb
  import blr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 match, registered in P2
    input  logic       match_valid_i,
    input  line_addr_t match_addr_i,
    input  logic       match_inflight_i,
    output wbb_match_t match_o,

    // Free entries for P4, reservations in P5
    output logic      [WBB_ENTRIES-1:0]            wbb_free_o,
    input  wbb_lane_t [  WBB_LANES-1:0]            wbb_rsv_i,
    output logic      [  WBB_LANES-1:0][WBB_W-1:0] wbb_rsv_idx_o,
    input  wbb_lane_t [       WAYS-1:0]            wbb_drain_i,
    output logic      [       WAYS-1:0][WBB_W-1:0] wbb_drain_idx_o,

    // Dirty victim from the data array
    input  logic      wbb_fill_valid_i,
    input  wbb_fill_t wbb_fill_i,
    output logic      wbb_fill_ready_o,

    // Tracker line or release
    input  logic      wbb_copy_valid_i,
    input  wbb_copy_t wbb_copy_i,
    output logic      wbb_copy_ready_o,

    // Data-buffer read, data two cycles after the request
    output logic                 dbuf_rd_valid_o,
    output logic [HOME_ID_W-1:0] dbuf_rd_id_o,
    input  logic                 dbuf_rd_ready_i,
    input  logic [   LINE_W-1:0] dbuf_rd_data_i,
    input  logic [ GRANULES-1:0] dbuf_rd_poison_i,

    // Line lookup for a new memory read
    input  line_addr_t             read_addr_i,
    output logic                   read_link_o,
    output logic       [WBB_W-1:0] read_idx_o,

    // Entry state for reads linked to an entry
    output logic [WBB_ENTRIES-1:0] entry_pending_o,
    output logic [WBB_ENTRIES-1:0] entry_ram_o,
    input  logic [WBB_ENTRIES-1:0] read_ref_i,

    // Forward reads
    input  logic                 fwd_valid_i,
    input  logic [    WBB_W-1:0] fwd_idx_i,
    input  logic [HOME_ID_W-1:0] fwd_id_i,
    output logic                 fwd_ready_o,
    output logic                 fwd_data_valid_o,
    output logic [HOME_ID_W-1:0] fwd_data_id_o,

    // Drain to the write trackers
    output logic                    launch_valid_o,
    output line_addr_t              launch_addr_o,
    output logic       [PART_W-1:0] launch_part_o,
    input  logic                    launch_ready_i,
    output logic                    wdata_valid_o,

    // Entry data, two cycles after a forward or a launch
    output logic [  LINE_W-1:0] rdata_o,
    output logic [GRANULES-1:0] rpoison_o,

    // Write in flight for the drain candidate
    output line_addr_t                drain_query_addr_o,
    input  logic                      drain_query_hit_i,
    input  logic       [AXI_ID_W-1:0] drain_query_id_i,

    // Write response taken
    input logic                b_done_i,
    input logic [AXI_ID_W-1:0] b_done_id_i,

    output logic busy_o
);

  localparam int unsigned Entries = WBB_ENTRIES;
  // The pass lanes come first, then one drain lane per way
  localparam int unsigned Lanes = WBB_LANES + WAYS;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned RowW = GRANULES + LINE_W;
  localparam int unsigned RsvW = 2;
  // Cycles from the P2 match to the reservation in P5 of the same pass
  localparam int unsigned HoldStages = 4;

  typedef struct packed {
    logic             valid;
    logic [WBB_W-1:0] idx;
  } copy_stage_t;

  typedef struct packed {
    logic                 valid;
    logic                 fwd;
    logic [WBB_W-1:0]     idx;
    logic [HOME_ID_W-1:0] id;
  } read_stage_t;

  function automatic logic [Entries-1:0] decode(input logic valid, input logic [WBB_W-1:0] idx);
    return valid ? Entries'(1) << idx : '0;
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic       [Entries-1:0]               alloc_q;
  line_addr_t [Entries-1:0]               addr_q;
  logic       [Entries-1:0][  PART_W-1:0] part_q;
  logic       [Entries-1:0][  PART_W-1:0] data_part_q;
  logic       [Entries-1:0][    RsvW-1:0] rsv_q;
  logic       [Entries-1:0]               victim_q;
  logic       [Entries-1:0]               drop_q;
  logic       [Entries-1:0]               data_q;
  logic       [Entries-1:0]               ram_q;
  logic       [Entries-1:0]               wait_q;
  logic       [Entries-1:0][AXI_ID_W-1:0] wait_id_q;
  logic                                   active_q;

  // ===========================================================================
  // Line lookups
  // ===========================================================================
  wbb_lane_t  [  Lanes-1:0]               lane_in;
  logic       [  Lanes-1:0][   WBB_W-1:0] lane_idx;

  assign lane_in = {wbb_drain_i, wbb_rsv_i};
  assign wbb_rsv_idx_o = lane_idx[WBB_LANES-1:0];
  assign wbb_drain_idx_o = lane_idx[Lanes-1:WBB_LANES];

  logic [Entries-1:0]              match_hit;
  logic [Entries-1:0]              read_hit;
  logic [  Lanes-1:0][Entries-1:0] lane_hit;

  for (genvar e = 0; e < Entries; e++) begin : g_lookup
    assign match_hit[e] = alloc_q[e] && (addr_q[e] == match_addr_i);
    assign read_hit[e]  = alloc_q[e] && (addr_q[e] == read_addr_i);

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign lane_hit[l][e] = alloc_q[e] && (addr_q[e] == lane_in[l].addr);
    end
  end

  // ===========================================================================
  // Reservations
  // ===========================================================================
  // A lane whose line already has an entry reserves that entry, whatever
  // index P4 proposed, so a line never holds two entries.
  logic       [  Lanes-1:0]                 lane_valid;
  logic       [  Lanes-1:0]                 lane_found;
  logic       [  Lanes-1:0][     WBB_W-1:0] lane_found_idx;
  logic       [  Lanes-1:0][   Entries-1:0] lane_onehot;
  logic       [  Lanes-1:0][   Entries-1:0] lane_proposed;
  logic       [Entries-1:0]                 lane_new;
  logic       [Entries-1:0]                 lane_victim;
  logic       [Entries-1:0][LaneCountW-1:0] lane_count;
  line_addr_t [Entries-1:0]                 lane_addr;
  logic       [Entries-1:0][    PART_W-1:0] lane_part;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_target
    assign lane_valid[l] = lane_in[l].valid;
    assign lane_found[l] = |lane_hit[l];

    blr_onehot_to_bin #(
        .N(Entries)
    ) u_found_idx (
        .onehot_i(lane_hit[l]),
        .bin_o   (lane_found_idx[l])
    );

    assign lane_idx[l] = lane_found[l] ? lane_found_idx[l] : lane_in[l].idx;
    assign lane_onehot[l] = lane_found[l] ? (lane_valid[l] ? lane_hit[l] : '0) : decode(
        lane_valid[l], lane_in[l].idx
    );
    assign lane_proposed[l] = decode(lane_valid[l] && !lane_in[l].reuse, lane_in[l].idx);
  end

  // At most one lane reaches an entry, so the lane fields are OR-ed in
  // rather than chained through 18 priority muxes.
  logic       [Entries-1:0]             lane_any;
  line_addr_t [Entries-1:0]             lane_addr_or;
  logic       [Entries-1:0][PART_W-1:0] lane_part_or;

  always_comb begin
    lane_any     = '0;
    lane_victim  = '0;
    lane_count   = '0;
    lane_addr_or = '0;
    lane_part_or = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (lane_onehot[l][e]) begin
          lane_any[e]     = 1'b1;
          lane_victim[e]  = lane_victim[e] || lane_in[l].from_bank;
          lane_count[e]   = lane_count[e] + 1'b1;
          lane_addr_or[e] = lane_addr_or[e] | lane_in[l].addr;
          lane_part_or[e] = lane_part_or[e] | lane_in[l].part;
        end
      end
      lane_new[e]  = lane_any[e] && !alloc_q[e];
      lane_addr[e] = lane_any[e] ? lane_addr_or[e] : addr_q[e];
      lane_part[e] = lane_any[e] ? lane_part_or[e] : part_q[e];
    end
  end

  // Entries proposed in P5 of this cycle are no longer offered to P4
  always_comb begin
    wbb_free_o = ~alloc_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      wbb_free_o = wbb_free_o & ~lane_proposed[l];
    end
  end

  // ===========================================================================
  // Tracker copies and releases
  // ===========================================================================
  copy_stage_t               copy1_q;
  copy_stage_t               copy2_q;
  logic                      copy_take;
  logic                      copy_data;
  logic        [Entries-1:0] copy_onehot;
  logic        [Entries-1:0] copy_data_onehot;
  logic        [Entries-1:0] copy_pending;

  assign wbb_copy_ready_o = active_q && (wbb_copy_i.no_data || dbuf_rd_ready_i);
  assign copy_take        = wbb_copy_valid_i && wbb_copy_ready_o;
  assign copy_data        = copy_take && !wbb_copy_i.no_data;
  assign copy_onehot      = decode(copy_take, wbb_copy_i.idx);
  assign copy_data_onehot = decode(copy_data, wbb_copy_i.idx);
  assign copy_pending     = decode(copy1_q.valid, copy1_q.idx) | decode(copy2_q.valid, copy2_q.idx);

  assign dbuf_rd_valid_o  = active_q && wbb_copy_valid_i && !wbb_copy_i.no_data;
  assign dbuf_rd_id_o     = wbb_copy_i.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy1_q <= '0;
      copy2_q <= '0;
    end else begin
      copy1_q.valid <= copy_data;
      copy1_q.idx   <= wbb_copy_i.idx;
      copy2_q       <= copy1_q;
    end
  end

  // ===========================================================================
  // RAM write port
  // ===========================================================================
  // Copy data cannot wait, so the victim port is held off in the cycle that
  // copy data arrives. A victim line that a newer tracker line has already
  // replaced is taken and dropped.
  logic               fill_take;
  logic               fill_write;
  logic               ram_we;
  logic [  WBB_W-1:0] ram_waddr;
  logic [   RowW-1:0] ram_wdata;
  logic [Entries-1:0] write_onehot;
  logic [Entries-1:0] fill_onehot;

  assign wbb_fill_ready_o = active_q && !copy2_q.valid;
  assign fill_take = wbb_fill_valid_i && wbb_fill_ready_o;
  assign fill_write = fill_take && !drop_q[wbb_fill_i.idx];
  assign fill_onehot = decode(fill_take, wbb_fill_i.idx);

  assign ram_we = fill_write || copy2_q.valid;
  assign ram_waddr = copy2_q.valid ? copy2_q.idx : wbb_fill_i.idx;
  assign ram_wdata    = copy2_q.valid ? {dbuf_rd_poison_i, dbuf_rd_data_i} :
      {wbb_fill_i.poison, wbb_fill_i.data};
  assign write_onehot = decode(ram_we, ram_waddr);

  // ===========================================================================
  // Drain candidate
  // ===========================================================================
  logic                     drain_q;
  logic       [  WBB_W-1:0] drain_idx_q;
  line_addr_t               drain_addr_q;
  logic       [Entries-1:0] drain_onehot;
  logic       [Entries-1:0] drain_request;
  logic       [Entries-1:0] drain_grant;
  logic       [  WBB_W-1:0] drain_grant_idx;
  logic                     drain_grant_valid;
  logic                     drain_pick;

  assign drain_onehot  = decode(drain_q, drain_idx_q);
  assign drain_request = data_q & ~wait_q & ~victim_q & ~copy_pending & ~drain_onehot;
  assign drain_pick    = drain_grant_valid && launch_ready_i;

  blr_rr_arb #(
      .N(Entries)
  ) u_drain_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (drain_request),
      .advance_i    (drain_pick),
      .grant_o      (drain_grant),
      .grant_index_o(drain_grant_idx),
      .grant_valid_o(drain_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q     <= 1'b0;
      drain_idx_q <= '0;
    end else begin
      drain_q     <= drain_pick;
      drain_idx_q <= drain_grant_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (drain_grant[e]) begin
        drain_addr_q <= addr_q[e];
      end
    end
  end

  // ===========================================================================
  // Drain check and RAM read port
  // ===========================================================================
  // The candidate is checked again one cycle after the pick. A line whose
  // previous write is still in flight waits for that B response.
  logic               drain_live;
  logic               drain_stall;
  logic               drain_ready;
  logic               fwd_conflict;
  logic               fwd_first_q;
  logic               fwd_go;
  logic               launch;
  logic               ram_re;
  logic [  WBB_W-1:0] ram_raddr;
  logic [Entries-1:0] launch_onehot;
  logic [Entries-1:0] read_onehot;

  assign drain_query_addr_o = drain_addr_q;
  assign drain_live = drain_q && data_q[drain_idx_q] && !wait_q[drain_idx_q] &&
      !victim_q[drain_idx_q] && !copy_pending[drain_idx_q] && !write_onehot[drain_idx_q];
  assign drain_stall = drain_live && drain_query_hit_i;
  assign drain_ready = drain_live && !drain_query_hit_i;

  assign fwd_conflict = ram_we && (ram_waddr == fwd_idx_i);
  assign fwd_ready_o = active_q && !fwd_conflict && (!drain_ready || fwd_first_q);
  assign fwd_go = fwd_valid_i && fwd_ready_o;

  assign launch_valid_o = drain_ready && !fwd_go;
  assign launch_addr_o = drain_addr_q;
  assign launch_part_o = data_part_q[drain_idx_q];
  assign launch = launch_valid_o && launch_ready_i;
  assign launch_onehot = decode(launch, drain_idx_q);

  assign ram_re = fwd_go || launch;
  assign ram_raddr = fwd_go ? fwd_idx_i : drain_idx_q;
  assign read_onehot = decode(ram_re, ram_raddr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_first_q <= 1'b0;
    end else if (fwd_valid_i && !fwd_conflict && drain_ready) begin
      fwd_first_q <= !fwd_first_q;
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================
  read_stage_t               read1_q;
  read_stage_t               read2_q;
  logic                      ram_rvalid;
  logic        [   RowW-1:0] ram_rdata;
  logic        [Entries-1:0] read_pending;

  blr_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(RowW)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (ram_re),
      .raddr_i (ram_raddr),
      .rvalid_o(ram_rvalid),
      .rdata_o (ram_rdata),
      .we_i    (ram_we),
      .waddr_i (ram_waddr),
      .wdata_i (ram_wdata),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q <= '0;
      read2_q <= '0;
    end else begin
      read1_q.valid <= ram_re;
      read1_q.fwd   <= fwd_go;
      read1_q.idx   <= ram_raddr;
      read1_q.id    <= fwd_id_i;
      read2_q       <= read1_q;
    end
  end

  assign read_pending     = decode(read1_q.valid, read1_q.idx) | decode(read2_q.valid, read2_q.idx);

  assign fwd_data_valid_o = read2_q.valid && read2_q.fwd;
  assign fwd_data_id_o    = read2_q.id;
  assign wdata_valid_o    = read2_q.valid && !read2_q.fwd;
  assign rdata_o          = ram_rdata[LINE_W-1:0];
  assign rpoison_o        = ram_rdata[RowW-1:LINE_W];

  // ===========================================================================
  // Match hold
  // ===========================================================================
  // An entry reported in P2 stays allocated to its line until the same pass
  // has left P5, so P4 may reuse it without a free entry.
  logic [HoldStages-1:0][Entries-1:0] hold_q;
  logic [   Entries-1:0]              match_now;
  logic [   Entries-1:0]              held;

  assign match_now = match_valid_i ? match_hit : '0;

  always_comb begin
    held = match_now;
    for (int unsigned s = 0; s < HoldStages; s++) begin
      held = held | hold_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= {hold_q[HoldStages-2:0], match_now};
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================
  logic       [Entries-1:0]               alloc_d;
  line_addr_t [Entries-1:0]               addr_d;
  logic       [Entries-1:0][    RsvW-1:0] rsv_d;
  logic       [Entries-1:0]               victim_d;
  logic       [Entries-1:0]               drop_d;
  logic       [Entries-1:0]               data_d;
  logic       [Entries-1:0]               ram_d;
  logic       [Entries-1:0]               wait_d;
  logic       [Entries-1:0][AXI_ID_W-1:0] wait_id_d;
  logic       [Entries-1:0][    RsvW-1:0] rsv_taken;
  logic       [Entries-1:0]               release_ok;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      rsv_taken[e] = RsvW'(fill_onehot[e]) + RsvW'(copy_onehot[e]);

      if (lane_new[e]) begin
        alloc_d[e]   = 1'b1;
        addr_d[e]    = lane_addr[e];
        rsv_d[e]     = RsvW'(lane_count[e]);
        victim_d[e]  = lane_victim[e];
        drop_d[e]    = 1'b0;
        data_d[e]    = 1'b0;
        ram_d[e]     = 1'b0;
        wait_d[e]    = 1'b0;
        wait_id_d[e] = wait_id_q[e];
      end else begin
        alloc_d[e] = alloc_q[e];
        addr_d[e] = addr_q[e];
        rsv_d[e] = rsv_q[e] + RsvW'(lane_count[e]) - rsv_taken[e];
        victim_d[e] = (victim_q[e] && !fill_onehot[e] && !copy_data_onehot[e]) || lane_victim[e];
        drop_d[e] = (drop_q[e] || (victim_q[e] && copy_data_onehot[e])) && !fill_onehot[e];
        data_d[e] = (data_q[e] && !launch_onehot[e]) || write_onehot[e];
        ram_d[e] = ram_q[e] || write_onehot[e];
        wait_d[e]   = (wait_q[e] && !(b_done_i && wait_id_q[e] == b_done_id_i)) ||
            (drain_stall && drain_onehot[e]);
        wait_id_d[e] = (drain_stall && drain_onehot[e]) ? drain_query_id_i : wait_id_q[e];
      end

      // Free once nothing more can arrive for the line and nothing reads it
      release_ok[e] = alloc_q[e] && !lane_new[e] && (rsv_d[e] == '0) && !victim_d[e] &&
          !drop_d[e] && !data_d[e] && !copy_data_onehot[e] && !copy_pending[e] &&
          !read_onehot[e] && !read_pending[e] && !held[e] && !read_ref_i[e];
      if (release_ok[e]) begin
        alloc_d[e] = 1'b0;
        ram_d[e]   = 1'b0;
        wait_d[e]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      alloc_q   <= '0;
      rsv_q     <= '0;
      victim_q  <= '0;
      drop_q    <= '0;
      data_q    <= '0;
      ram_q     <= '0;
      wait_q    <= '0;
      wait_id_q <= '0;
    end else begin
      active_q  <= 1'b1;
      alloc_q   <= alloc_d;
      rsv_q     <= rsv_d;
      victim_q  <= victim_d;
      drop_q    <= drop_d;
      data_q    <= data_d;
      ram_q     <= ram_d;
      wait_q    <= wait_d;
      wait_id_q <= wait_id_d;
    end
  end

  // Data written into an entry takes the partition of the entry's latest
  // reservation, and its write is charged to that partition.
  always_ff @(posedge clk_i) begin
    addr_q <= addr_d;
    part_q <= lane_part;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (write_onehot[e]) begin
        data_part_q[e] <= part_q[e];
      end
    end
  end

  // ===========================================================================
  // Match result and read lookup
  // ===========================================================================
  wbb_match_t match_q;
  logic [WBB_W-1:0] match_idx;

  blr_onehot_to_bin #(
      .N(Entries)
  ) u_match_idx (
      .onehot_i(match_hit),
      .bin_o   (match_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q.hit      <= |match_now;
      match_q.idx      <= match_idx;
      match_q.data     <= |(match_now & (data_q | victim_q | copy_pending | copy_data_onehot));
      match_q.inflight <= match_valid_i && match_inflight_i;
    end
  end

  assign match_o = match_q;

  // A read links to the entry when the entry holds, or is about to receive,
  // the line's newest data.
  logic [Entries-1:0] read_link;

  assign read_link   = read_hit & (ram_q | victim_q | copy_pending | copy_data_onehot);
  assign read_link_o = |read_link;

  blr_onehot_to_bin #(
      .N(Entries)
  ) u_read_idx (
      .onehot_i(read_hit),
      .bin_o   (read_idx_o)
  );

  assign entry_pending_o = victim_q | copy_pending;
  assign entry_ram_o = ram_q;

  assign busy_o = (alloc_q != '0) || copy1_q.valid || copy2_q.valid || read1_q.valid ||
      read2_q.valid || drain_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  function automatic logic line_twice(input logic [Entries-1:0] alloc,
                                      input line_addr_t [Entries-1:0] addr);
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned f = e + 1; f < Entries; f++) begin
        if (alloc[e] && alloc[f] && addr[e] == addr[f]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic [Entries-1:0] rsv_underflow;
  logic [Entries-1:0] rsv_overflow;
  logic [Entries-1:0] lane_twice;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      rsv_underflow[e] = rsv_taken[e] > rsv_q[e];
      rsv_overflow[e]  = (32'(rsv_q[e]) + 32'(lane_count[e])) > ((1 << RsvW) - 1);
      lane_twice[e]    = lane_count[e] > LaneCountW'(1);
    end
  end
`endif

  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(LaneValidKnown, lane_valid)
  `BLR_ASSERT_KNOWN(FillValidKnown, wbb_fill_valid_i)
  `BLR_ASSERT_KNOWN(CopyValidKnown, wbb_copy_valid_i)
  `BLR_ASSERT_KNOWN(FwdValidKnown, fwd_valid_i)
  `BLR_ASSERT(OneEntryPerLine, !line_twice(alloc_q, addr_q))
  `BLR_ASSERT(OneLanePerEntry, lane_twice == '0)
  `BLR_ASSERT(
      FillExpected,
      fill_take |-> alloc_q[wbb_fill_i.idx] && (victim_q[wbb_fill_i.idx] || drop_q[wbb_fill_i.idx]))
  `BLR_ASSERT(CopyExpected, copy_take |-> alloc_q[wbb_copy_i.idx] && rsv_q[wbb_copy_i.idx] != '0)
  `BLR_ASSERT(NoReservationUnderflow, rsv_underflow == '0)
  `BLR_ASSERT(NoReservationOverflow, rsv_overflow == '0)
  `BLR_ASSERT(PendingIsReserved, ((victim_q | drop_q) & ~alloc_q) == '0)
  `BLR_ASSERT(DataIsAllocated, ((data_q | ram_q | wait_q) & ~alloc_q) == '0)
  `BLR_ASSERT(WaitHasData, (wait_q & ~data_q) == '0)
  `BLR_ASSERT(ReadDataInStep, ram_rvalid == read2_q.valid)
  `BLR_ASSERT(FwdStable, fwd_valid_i && !fwd_ready_o |=> fwd_valid_i && $stable(fwd_idx_i))
  `BLR_COVER(OverwriteInPlace, copy_data && data_q[wbb_copy_i.idx])
  `BLR_COVER(DrainWaitsForB, drain_stall)
  `BLR_COVER(VictimDropped, fill_take && !fill_write)
  `BLR_COVER(LaneRedirected, lane_valid[1] && lane_found[1] && !wbb_rsv_i[1].reuse)
  `BLR_COVER(DrainLanes, $countones(lane_valid[Lanes-1:WBB_LANES]) > 1)
  `BLR_COVER(DrainLaneRedirected,
             (lane_valid[Lanes-1:WBB_LANES] & lane_found[Lanes-1:WBB_LANES]) != '0)
  `BLR_COVER(KeptForReservation, launch && rsv_q[drain_idx_q] != '0)
  /* verilator lint_on SYNCASYNCNET */

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_check
    /* verilator lint_off SYNCASYNCNET */
    for (genvar m = l + 1; m < Lanes; m++) begin : g_pair
      `BLR_ASSERT(LaneLinesDiffer,
                  lane_valid[l] && lane_valid[m] |-> lane_in[l].addr != lane_in[m].addr)
      `BLR_ASSERT(LaneEntriesDiffer, lane_valid[l] && lane_valid[m] |-> lane_idx[l] != lane_idx[m])
    end
    `BLR_ASSERT(
        ReuseFindsEntry,
        lane_valid[l] && lane_in[l].reuse |-> lane_found[l] && lane_found_idx[l] == lane_in[l].idx)
    `BLR_ASSERT(NewEntryIsFree, lane_valid[l] && !lane_found[l] |-> !alloc_q[lane_in[l].idx])
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
