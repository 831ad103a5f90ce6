// =============================================================================
// tb_mem_port.sv : memory port WBB join and drain unit test
// =============================================================================

module tb_mem_port;

  import blr_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Rounds = 48;
  localparam int unsigned WaitLimit = 2000;
  localparam int unsigned WriteLatency = 20;
  localparam logic [HOME_ID_W-1:0] CopyId = 7'd5;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  wbb_match_t                                 match;
  logic         [ MEM_RD_FREE_W-1:0]          rd_free;
  logic         [   WBB_ENTRIES-1:0]          wbb_free;
  wbb_lane_t    [     WBB_LANES-1:0]          rsv;
  logic         [     WBB_LANES-1:0][WBB_W-1:0] rsv_idx;
  wbb_lane_t    [          WAYS-1:0]          drain;
  logic         [          WAYS-1:0][WBB_W-1:0] drain_idx;
  logic                                       fill_valid;
  wbb_fill_t                                  fill;
  logic                                       fill_ready;
  logic                                       copy_valid;
  wbb_copy_t                                  copy;
  logic                                       copy_ready;
  logic                                       dbuf_rd_valid;
  logic         [     HOME_ID_W-1:0]          dbuf_rd_id;
  logic         [        LINE_W-1:0]          dbuf_rd_data;
  logic         [      GRANULES-1:0]          dbuf_rd_poison;
  logic                                       dbuf_wr_valid;
  dbuf_wr_t                                   dbuf_wr;
  mem_rd_done_t                               rd_done;
  err_report_t  [ MEM_ERR_PORTS-1:0]          err;
  logic                                       evt_read;
  logic                                       evt_write;
  logic                                       idle;
  logic         [    AXI_WR_TRK-1:0]          wr_live;
  logic                                       busy;
  logic                                       bw_rd_valid;
  logic         [        PART_W-1:0]          bw_rd_part;
  logic                                       bw_wr_valid;
  logic         [        PART_W-1:0]          bw_wr_part;

  logic                  awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic                  arvalid, arready, rvalid, rready, rlast;
  logic [  AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [           7:0] awlen, arlen;
  logic [           2:0] awsize, arsize, awprot, arprot;
  logic [           1:0] awburst, arburst, bresp, rresp;
  logic [           3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic [AXI_USER_W-1:0] wuser, ruser;

  blr_mem_port u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (1'b1),
      .match_valid_i    (1'b0),
      .match_addr_i     ('0),
      .match_o          (match),
      .rd_free_o        (rd_free),
      .wbb_free_o       (wbb_free),
      .mem_rd_i         ('0),
      .wbb_rsv_i        (rsv),
      .wbb_rsv_idx_o    (rsv_idx),
      .wbb_drain_i      (drain),
      .wbb_drain_idx_o  (drain_idx),
      .wbb_fill_valid_i (fill_valid),
      .wbb_fill_i       (fill),
      .wbb_fill_ready_o (fill_ready),
      .wbb_copy_valid_i (copy_valid),
      .wbb_copy_i       (copy),
      .wbb_copy_ready_o (copy_ready),
      .dbuf_rd_valid_o  (dbuf_rd_valid),
      .dbuf_rd_id_o     (dbuf_rd_id),
      .dbuf_rd_ready_i  (1'b1),
      .dbuf_rd_data_i   (dbuf_rd_data),
      .dbuf_rd_poison_i (dbuf_rd_poison),
      .dbuf_wr_valid_o  (dbuf_wr_valid),
      .dbuf_wr_o        (dbuf_wr),
      .dbuf_wr_ready_i  (1'b1),
      .mem_rd_done_o    (rd_done),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wuser_o    (wuser),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_ruser_i    (ruser),
      .err_o            (err),
      .evt_mem_read_o   (evt_read),
      .evt_mem_write_o  (evt_write),
      .idle_o           (idle),
      .wr_live_o        (wr_live),
      .busy_o           (busy),
      .bw_rd_valid_o    (bw_rd_valid),
      .bw_rd_part_o     (bw_rd_part),
      .bw_wr_valid_o    (bw_wr_valid),
      .bw_wr_part_o     (bw_wr_part)
  );

  // ===========================================================================
  // Memory
  // ===========================================================================
  // Write addresses and data pair up in order (W follows the AW order). A
  // write is stored when both have arrived, and its B follows after a fixed
  // latency. hold_writes keeps AW and W ready low.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          addr;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_USER_W-1:0] poison;
  } w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          addr;
    longint unsigned     due;
  } b_t;

  aw_t               aw_q      [$];
  w_t                w_q       [$];
  b_t                b_q       [$];
  logic [LINE_W-1:0] memory    [line_addr_t];
  int unsigned       writes_of [line_addr_t];
  logic              line_busy [line_addr_t];
  logic              hold_writes;
  logic              b_taken;

  longint unsigned   cycle;
  int unsigned       errors;

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  `include "blr_unit_tb.svh"

  // Driven at the falling edge, taken at the rising edge
  task automatic drive_memory();
    if (b_taken) begin
      void'(b_q.pop_front());
      b_taken = 1'b0;
    end
    awready = !hold_writes;
    wready  = !hold_writes;
    arready = 1'b1;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    ruser   = '0;
    bvalid  = b_q.size() > 0 && b_q[0].due <= cycle;
    bid     = bvalid ? b_q[0].id : '0;
    bresp   = 2'b00;
  endtask

  task automatic take_memory();
    line_addr_t la;
    if (awvalid && awready) begin
      la = line_addr_t'(awaddr >> OFFSET_W);
      if (line_busy.exists(la)) fail($sformatf("write of line %h while another transfer to it is outstanding", la));
      line_busy[la] = 1'b1;
      aw_q.push_back('{id: awid, addr: la});
    end
    if (wvalid && wready) w_q.push_back('{data: wdata, poison: wuser});
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      aw_t a;
      w_t  w;
      a = aw_q.pop_front();
      w = w_q.pop_front();
      memory[a.addr] = w.data;
      writes_of[a.addr] = writes_of.exists(a.addr) ? writes_of[a.addr] + 1 : 1;
      b_q.push_back('{id: a.id, addr: a.addr, due: cycle + WriteLatency});
    end
    if (bvalid && bready) begin
      line_busy.delete(b_q[0].addr);
      b_taken = 1'b1;
    end
    if (arvalid && arready) fail("memory read with no read requested");
  endtask

  // ===========================================================================
  // Data buffer, fill and copy ports
  // ===========================================================================
  logic [LINE_W-1:0] copy_data;
  longint unsigned   copy_due;
  logic              copy_pending;

  task automatic drive_dbuf();
    dbuf_rd_data   = '0;
    dbuf_rd_poison = '0;
    if (copy_pending && copy_due == cycle) begin
      dbuf_rd_data = copy_data;
      copy_pending = 1'b0;
    end
  endtask

  task automatic take_dbuf();
    if (dbuf_rd_valid) begin
      if (dbuf_rd_id != CopyId) fail($sformatf("data buffer read of ID %0d, expected %0d", dbuf_rd_id, CopyId));
      copy_pending = 1'b1;
      copy_due     = cycle + 2;
    end
  endtask

  task automatic step();
    for (int p = 0; p < MEM_ERR_PORTS; p++)
      if (err[p].valid) fail($sformatf("error report %s on port %0d", err[p].etype.name(), p));
    drive_memory();
    drive_dbuf();
    #1;
    take_memory();
    take_dbuf();
    @(negedge clk);
    cycle++;
    rsv   = '0;
    drain = '0;
  endtask

  // Lowest entry that wbb_free_o offers, other than those given
  function automatic logic [WBB_W-1:0] free_entry(logic [WBB_ENTRIES-1:0] taken);
    for (int e = 0; e < WBB_ENTRIES; e++) if (wbb_free[e] && !taken[e]) return WBB_W'(e);
    $fatal(1, "no free WBB entry offered");
    return '0;
  endfunction

  task automatic send_fill(logic [WBB_W-1:0] idx, logic [LINE_W-1:0] data);
    int unsigned waited;
    fill_valid = 1'b1;
    fill       = '{idx: idx, poison: '0, data: data};
    waited     = 0;
    #1;
    while (!fill_ready) begin
      step();
      #1;
      if (++waited > WaitLimit) $fatal(1, "fill of entry %0d not taken", idx);
    end
    step();
    fill_valid = 1'b0;
  endtask

  task automatic send_copy(logic [WBB_W-1:0] idx, logic [LINE_W-1:0] data);
    int unsigned waited;
    copy_valid = 1'b1;
    copy       = '{id: CopyId, idx: idx, no_data: 1'b0};
    copy_data  = data;
    waited     = 0;
    #1;
    while (!copy_ready) begin
      step();
      #1;
      if (++waited > WaitLimit) $fatal(1, "copy into entry %0d not taken", idx);
    end
    step();
    copy_valid = 1'b0;
  endtask

  task automatic wait_idle(string what);
    int unsigned waited;
    waited = 0;
    while (!(idle && b_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && !copy_pending)) begin
      step();
      if (++waited > WaitLimit) $fatal(1, "%s: memory port not idle after %0d cycles", what, WaitLimit);
    end
    repeat (4) step();
  endtask

  // ===========================================================================
  // Victim and tracker line of one line (Bolster-LLC Memory Port and
  // Maintenance Engine, section 3.1, rule 7)
  // ===========================================================================
  // Lane 0 reserves an entry for the dirty LLC victim V, and a later pass
  // reserves lane 1 for the BI of V, which must join that entry. The BI's
  // tracker line is copied before or after the victim line arrives, and
  // memory must end with the tracker line either way.
  int unsigned dropped_cases;
  int unsigned ordered_cases;

  task automatic victim_round(int unsigned round);
    line_addr_t        v;
    logic [WBB_W-1:0]  entry;
    logic [LINE_W-1:0] older;
    logic [LINE_W-1:0] newer;
    logic              copy_first;
    int unsigned       gap;

    v          = line_addr_t'(42'h100000 + 64 * round);
    older      = random_line();
    newer      = random_line();
    copy_first = $urandom_range(1) == 1;
    gap        = 1 + $urandom_range(2);

    rsv[0] = '{valid: 1'b1, reuse: 1'b0, from_bank: 1'b1, idx: free_entry('0), addr: v, part: '0};
    #1;
    entry = rsv_idx[0];
    if (entry != rsv[0].idx) fail($sformatf("victim lane got entry %0d, proposed %0d", entry, rsv[0].idx));
    step();
    repeat (gap - 1) step();

    rsv[1] = '{valid: 1'b1, reuse: 1'b0, from_bank: 1'b0, idx: free_entry('0), addr: v, part: '0};
    #1;
    if (rsv_idx[1] != entry)
      fail($sformatf("BI lane for the victim's line got entry %0d, not the victim's entry %0d", rsv_idx[1], entry));
    step();

    if (copy_first) begin
      send_copy(entry, newer);
      repeat ($urandom_range(4, 8)) step();
      send_fill(entry, older);
      dropped_cases++;
    end else begin
      send_fill(entry, older);
      repeat ($urandom_range(2)) step();
      send_copy(entry, newer);
      ordered_cases++;
    end
    wait_idle("victim round");

    if (!memory.exists(v) || memory[v] !== newer)
      fail($sformatf("round %0d (%s first): memory does not hold the BI's line", round,
                     copy_first ? "tracker line" : "victim"));
  endtask

  // ===========================================================================
  // Drain of a line whose older data waits in the WBB (rules 2 and 3)
  // ===========================================================================
  // With memory writes held, victim lines of other lines take the write
  // trackers' queue first, so the victim line of Y stays unsent in its entry.
  // A drain lane for Y must get that entry, and the drain's line overwrites
  // the older one, so one AXI write carries the drained line.
  localparam int unsigned Fillers = 6;

  int unsigned redirected_cases;

  task automatic victim_line(line_addr_t addr, logic [LINE_W-1:0] data, output logic [WBB_W-1:0] entry);
    rsv[0] = '{valid: 1'b1, reuse: 1'b0, from_bank: 1'b1, idx: free_entry('0), addr: addr, part: '0};
    #1;
    entry = rsv_idx[0];
    step();
    send_fill(entry, data);
  endtask

  task automatic drain_round(int unsigned round);
    line_addr_t        y;
    line_addr_t        other;
    logic [WBB_W-1:0]  entry;
    logic [WBB_W-1:0]  other_entry;
    logic [LINE_W-1:0] older;
    logic [LINE_W-1:0] newer;
    logic [LINE_W-1:0] other_data;
    int unsigned       way;
    int unsigned       other_way;
    line_addr_t        fillers     [Fillers];
    logic [LINE_W-1:0] filler_data [Fillers];
    logic [WBB_W-1:0]  filler_entry;

    y          = line_addr_t'(42'h200000 + 64 * round);
    other      = line_addr_t'(42'h300000 + 64 * round);
    older      = random_line();
    newer      = random_line();
    other_data = random_line();
    way        = round % WAYS;
    other_way  = (way + 1 + round % (WAYS - 1)) % WAYS;

    hold_writes = 1'b1;
    for (int k = 0; k < Fillers; k++) begin
      fillers[k]      = line_addr_t'(42'h400000 + 64 * (Fillers * round + k));
      filler_data[k]  = random_line();
      victim_line(fillers[k], filler_data[k], filler_entry);
    end
    victim_line(y, older, entry);
    repeat ($urandom_range(8, 14)) step();

    drain[way]       = '{valid: 1'b1, reuse: 1'b0, from_bank: 1'b1, idx: '0, addr: y, part: '0};
    drain[way].idx   = free_entry('0);
    drain[other_way] = '{valid: 1'b1, reuse: 1'b0, from_bank: 1'b1, idx: '0, addr: other, part: '0};
    drain[other_way].idx = free_entry(WBB_ENTRIES'(1) << drain[way].idx);
    #1;
    if (drain_idx[way] != entry)
      fail($sformatf("drain lane for a line with an entry got entry %0d, not %0d", drain_idx[way], entry));
    else redirected_cases++;
    other_entry = drain_idx[other_way];
    if (other_entry == entry) fail("drain lane for another line got the same entry");
    step();
    send_fill(entry, newer);
    send_fill(other_entry, other_data);
    repeat (4) step();
    if (writes_of.exists(y)) fail("a write of the line left while writes were held");

    hold_writes = 1'b0;
    wait_idle("drain round");
    if (!memory.exists(y) || memory[y] !== newer) fail($sformatf("round %0d: memory does not hold the drained line", round));
    if (!writes_of.exists(y) || writes_of[y] != 1)
      fail($sformatf("round %0d: %0d writes of the line, expected one", round, writes_of.exists(y) ? writes_of[y] : 0));
    if (!memory.exists(other) || memory[other] !== other_data)
      fail($sformatf("round %0d: memory does not hold the other drained line", round));
    for (int k = 0; k < Fillers; k++)
      if (!memory.exists(fillers[k]) || memory[fillers[k]] !== filler_data[k])
        fail($sformatf("round %0d: memory does not hold victim line %0d", round, k));
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors           = 0;
    cycle            = 0;
    hold_writes      = 1'b0;
    b_taken          = 1'b0;
    copy_pending     = 1'b0;
    dropped_cases    = 0;
    ordered_cases    = 0;
    redirected_cases = 0;
    rst_n            = 1'b0;
    rsv              = '0;
    drain            = '0;
    fill_valid       = 1'b0;
    fill             = '0;
    copy_valid       = 1'b0;
    copy             = '0;
    drive_memory();
    drive_dbuf();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int r = 0; r < Rounds; r++) victim_round(r);
    $display("victim: %0d rounds with the tracker line first, %0d with the victim first", dropped_cases,
             ordered_cases);
    if (dropped_cases == 0 || ordered_cases == 0) fail("a victim round order was never run");
    for (int r = 0; r < Rounds; r++) drain_round(r);
    $display("drain: %0d drain lanes given the entry of their line", redirected_cases);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
