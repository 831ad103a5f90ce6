// =============================================================================
// blr_tests_cover.svh : protocol error and queue-full directed tests
// =============================================================================

// =============================================================================
// Protocol error log of slice 0
// =============================================================================
virtual class blr_test_err_log extends blr_test;

  localparam logic [11:0] ErrStatus      = ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * 2);
  localparam logic [11:0] ErrAddrLo      = ERR_ADDR_LO_OFFSET + 12'(ERR_ADDR_LO_STRIDE * 2);
  localparam logic [11:0] ErrAddrHi      = ERR_ADDR_HI_OFFSET + 12'(ERR_ADDR_HI_STRIDE * 2);
  localparam logic [11:0] ErrLoc         = ERR_LOC_OFFSET + 12'(ERR_LOC_STRIDE * 2);
  localparam logic [11:0] EvtErrors      = EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 8);
  localparam logic [11:0] ErrStatusFatal = ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * 1);

  logic [31:0] evt_base;
  longint      injected;

  // Flits that no transaction of the slice expects
  function void send_rsp(int unsigned s, logic [1:0] op, logic [NODE_W-1:0] src, int unsigned home_id);
    rspi_flit_t f;
    f.opcode = rspi_op_e'(op);
    f.src_id = src;
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.pull   = 1'b0;
    env.mesh.send_rspi(s, f);
    injected++;
  endfunction

  function void send_dat(int unsigned s, logic [1:0] op, logic [NODE_W-1:0] src, int unsigned home_id);
    dati_flit_t f;
    f.opcode = dati_op_e'(op);
    f.src_id = src;
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.cancel = 1'b0;
    f.be     = '1;
    f.poison = '0;
    f.data   = rand_line();
    env.mesh.send_dati(s, f);
    injected++;
  endfunction

  task read_error_events(output logic [31:0] d);
    env.apb[0].read(EvtErrors, d);
  endtask

  task mark_error_events();
    read_error_events(evt_base);
    injected = 0;
  endtask

  // EVT_CNT[8] counts every logged error, also two in one cycle
  task expect_error_events(string what);
    logic [31:0] d;
    read_error_events(d);
    check(longint'(d - evt_base) == injected,
          $sformatf("%s: EVT_CNT[8] rose by %0d, %0d errors were caused", what, d - evt_base, injected));
  endtask

  // The syndrome of ERR_BAD_RSP and ERR_BAD_DAT (the home ID) is not compared
  // by this task.
  // With a transfer held at the memory the links never go quiet, so the
  // caller then asks for a fixed wait instead.
  task expect_log(err_type_e t, int unsigned count, bit overflow, string what, bit quiet = 1);
    logic [31:0] mask = (t == ERR_AXI_BAD_ID) ? 32'hFFFF_FFF3 : 32'hFFFF_00F3;
    if (quiet) env.wait_quiet();
    else env.cycles(64);
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, {16'(count), 8'h00, 4'(t), 2'b00, overflow, 1'b1}, mask);
    env.apb[0].expect_read(ErrAddrLo, 32'h0);
    env.apb[0].expect_read(ErrAddrHi, 32'h0);
    env.apb[0].expect_read(ErrLoc, 32'h0);
    env.apb[0].expect_read(IRQ_STATUS_OFFSET, 32'h4, 32'h4);
    $display("NOTE [%0d] %s: log 2 checked for %s", tb_cycle, what, t.name());
  endtask

  task clear_log();
    env.apb[0].write(ErrStatus, 32'h1);
    env.apb[0].write(IRQ_STATUS_OFFSET, 32'h4);
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'hFFFF_0003);
  endtask

  // Error logs cleared after a checked error
  virtual task clear_logs();
    clear_log();
    mark_error_events();
  endtask

  // Log 2 holds count errors of type t, the first for home_id, with the
  // overflow bit exactly when there is more than one, and log 1 is empty.
  // The syndrome of ERR_BAD_RSP and ERR_BAD_DAT is the home ID (section
  // 8.3). The address fields are not compared, because section 11 does not
  // say whether a flit for a live home ID can be located.
  task expect_home_errors(err_type_e t, int unsigned home_id, int unsigned count, string what);
    logic [31:0] status;
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].read(ErrStatus, status);
    check(status[0] === 1'b1 && status[1] === (count > 1) && status[7:4] == 4'(t) &&
          status[15:8] == 8'(home_id) && status[31:16] == 16'(count),
          $sformatf("%s: log 2 reads %08h (type %0d, home ID %0d, count %0d, overflow %0b), expected %0d %s from home ID %0d",
                    what, status, status[7:4], status[15:8], status[31:16], status[1], count, t.name(), home_id));
    env.apb[0].read(ErrStatusFatal, status);
    check(!status[0], $sformatf("%s: log 1 reads %08h (type %0d), expected empty", what, status, status[7:4]));
    env.apb[0].expect_read(IRQ_STATUS_OFFSET, 32'h4, 32'h4);
    expect_error_events(what);
    clear_logs();
  endtask

  // One bad flit or beat at a time: logged once, counted once
  task expect_one(err_type_e t, string what);
    expect_log(t, 1, 1'b0, what);
    expect_error_events(what);
    clear_log();
    mark_error_events();
  endtask

  // Credits of slice 0's inbound lanes all back with the mesh
  task expect_credits_back(string what);
    env.wait_quiet();
    env.cycles(8);
    check(env.mesh.crd_rspi[0][0] == RSP_IN_SLOTS && env.mesh.crd_rspi[0][1] == RSP_IN_SLOTS,
          $sformatf("%s: RSP credits %0d and %0d of %0d", what, env.mesh.crd_rspi[0][0],
                    env.mesh.crd_rspi[0][1], RSP_IN_SLOTS));
    check(env.mesh.crd_dati[0] == DAT_IN_SLOTS,
          $sformatf("%s: DAT credits %0d of %0d", what, env.mesh.crd_dati[0], DAT_IN_SLOTS));
  endtask

  // Snoops, memory reads and write-backs on slice 0 after the errors
  task traffic_after(int unsigned first);
    line_addr_t x[$];
    for (int i = 0; i < 12; i++) x.push_back(line_of(0, first + i));
    foreach (x[i]) store(i % 4, x[i]);
    foreach (x[i]) load((i + 1) % 4, x[i]);
    foreach (x[i]) store((i + 2) % 4, x[i]);
    foreach (x[i]) evict((i + 2) % 4, x[i]);
    foreach (x[i]) load(4 + i % 4, x[i]);
  endtask

endclass

// =============================================================================
// RSP and DAT flits for home IDs with nothing outstanding
// =============================================================================
class blr_test_bad_flits extends blr_test_err_log;

  virtual task body();
    logic [NODE_W-1:0] n0 = NODE_W'(env.cl[0].node_id);
    logic [NODE_W-1:0] n2 = NODE_W'(env.cl[2].node_id);
    line_addr_t        x = line_of(0, 40);
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();

    // Dropped by the ingress: home ID out of range or unknown opcode
    send_rsp(0, 2'(RSPI_COMP_ACK), n0, 120);
    expect_one(ERR_BAD_RSP, "CompAck for home ID 120");
    send_rsp(0, 2'(RSPI_SNP_RESP), n0, 125);
    expect_one(ERR_BAD_RSP, "SnpResp for home ID 125");
    send_rsp(0, 2'd2, n0, 3);
    expect_one(ERR_BAD_RSP, "RSP with opcode 2");
    send_dat(0, 2'(DATI_WRITE_DATA), n0, 100);
    expect_one(ERR_BAD_DAT, "WriteData for home ID 100");
    send_dat(0, 2'(DATI_SNP_RESP_DATA), n0, 117);
    expect_one(ERR_BAD_DAT, "SnpRespData for home ID 117");
    send_dat(0, 2'd3, n0, 4);
    expect_one(ERR_BAD_DAT, "DAT with opcode 3");

    // Home IDs in range with nothing outstanding
    send_rsp(0, 2'(RSPI_COMP_ACK), n0, 10);
    expect_one(ERR_BAD_RSP, "CompAck for idle tracker 10");
    send_rsp(0, 2'(RSPI_SNP_RESP), n0, 40);
    expect_one(ERR_BAD_RSP, "SnpResp for home ID 40 with no snoop");
    send_dat(0, 2'(DATI_WRITE_DATA), n0, 20);
    expect_one(ERR_BAD_DAT, "WriteData for idle tracker 20");

    // A SnpResp from a cluster that the live snoop did not target
    store(1, x);
    begin
      longint t0 = tb_cycle;
      bit     seen = 0;
      load(0, x, 0);
      while (!seen && tb_cycle - t0 < 2000) begin
        foreach (env.mesh.snp_stop[0][i])
          if (!seen && env.mesh.snp_stop[0][i].f.addr == x) begin
            send_rsp(0, 2'(RSPI_SNP_RESP), n2, env.mesh.snp_stop[0][i].f.txn_id);
            seen = 1;
          end
        foreach (env.mesh.snp_q[0][i])
          if (!seen && env.mesh.snp_q[0][i].f.addr == x) begin
            send_rsp(0, 2'(RSPI_SNP_RESP), n2, env.mesh.snp_q[0][i].f.txn_id);
            seen = 1;
          end
        if (!seen) env.cycles(1);
      end
      check(seen, "no snoop of the line to cluster 1 was seen");
      wait_line(0, x);
      expect_state(0, x, ST_S, "after the stray SnpResp");
      expect_state(1, x, ST_S, "after the stray SnpResp");
    end
    expect_one(ERR_BAD_RSP, "SnpResp from cluster 2 for a snoop of cluster 1");
    expect_credits_back("after the bad flits");

    // Traffic continues, and leaves the log empty
    traffic_after(60);
    env.wait_quiet();
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events("traffic after the bad flits");
    env.final_check();
  endtask
endclass

// =============================================================================
// SnpRespData for a home ID with no snoop outstanding
// =============================================================================
class blr_test_bad_snp_dat extends blr_test_err_log;

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();

    send_dat(0, 2'(DATI_SNP_RESP_DATA), NODE_W'(env.cl[0].node_id), 50);
    expect_one(ERR_BAD_DAT, "SnpRespData for home ID 50 with no snoop");
    expect_credits_back("after the SnpRespData");

    traffic_after(60);
    env.wait_quiet();
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events("traffic after the SnpRespData");
    env.final_check();
  endtask
endclass

// =============================================================================
// Snoop answers dropped in one cycle
// =============================================================================
// Cycles in which a snoop collector of slice s reported two or more dropped
// answers, and the ports of the latest one (blr_snoop_err_probe)
longint                   snp_bad_cycles[4];
logic [SNP_ERR_PORTS-1:0] snp_bad_ports [4];

// Answers that section 11 of the interface specification drops reach slice
// 0 together: two SnpResps for home IDs with no snoop outstanding on the two
// RSP lanes, two SnpResps for a live snoop from two clusters that it did not
// target, a SnpResp with a SnpRespData, then all three. A SnpRespData for a
// home ID with no snoop outstanding may be dropped ahead of the snoop engine,
// so only the SnpResp pairs must reach it in one cycle. The DAT path through
// the ingress is longer than the RSP path, so the SnpRespData is sent at
// every offset of a sweep, and the probe tells whether an offset brought it
// to the snoop engine with the SnpResp.
class blr_test_two_bad_snp extends blr_test_err_log;

  localparam int    MaxOffset = 12;
  localparam int    DataPort  = RSP_IN_LANES;
  localparam logic [SNP_ERR_PORTS-1:0] LanePorts = '1 >> 1;

  // Log 2 after n answers dropped together. When the answers differ in
  // type, either may be logged as the first error. A second error sets
  // overflow, also in the cycle of the first.
  task expect_together(int unsigned n, bit rsp_only, string what);
    logic [31:0] d;
    err_type_e   t;
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].read(ErrStatus, d);
    t = err_type_e'(d[7:4]);
    check(d[0] === 1'b1, $sformatf("%s: log 2 not valid (%08h)", what, d));
    check(d[3:2] === 2'b00, $sformatf("%s: reserved bits of the log set (%08h)", what, d));
    check(d[1] === (n > 1), $sformatf("%s: log 2 overflow %0b after %0d errors", what, d[1], n));
    check(d[31:16] === 16'(n), $sformatf("%s: log 2 counts %0d, expected %0d", what, d[31:16], n));
    check(t == ERR_BAD_RSP || (!rsp_only && t == ERR_BAD_DAT),
          $sformatf("%s: log 2 holds %s", what, t.name()));
    env.apb[0].expect_read(ErrAddrLo, 32'h0);
    env.apb[0].expect_read(ErrAddrHi, 32'h0);
    env.apb[0].expect_read(ErrLoc, 32'h0);
    env.apb[0].expect_read(IRQ_STATUS_OFFSET, 32'h4, 32'h4);
    expect_error_events(what);
    clear_log();
    mark_error_events();
  endtask

  // SnpResps for home IDs 40 and 41 and a SnpRespData for home ID 50. A
  // positive offset sends the SnpRespData that many cycles ahead of the
  // SnpResps, a negative one behind them.
  task drop(int unsigned rsps, bit with_dat, int offset);
    logic [NODE_W-1:0] n0 = NODE_W'(env.cl[0].node_id);
    logic [NODE_W-1:0] n1 = NODE_W'(env.cl[1].node_id);
    if (with_dat && offset >= 0) begin
      send_dat(0, 2'(DATI_SNP_RESP_DATA), n0, 50);
      if (offset > 0) env.cycles(offset);
    end
    for (int k = 0; k < rsps; k++) send_rsp(0, 2'(RSPI_SNP_RESP), k == 0 ? n0 : n1, 40 + k);
    if (with_dat && offset < 0) begin
      env.cycles(-offset);
      send_dat(0, 2'(DATI_SNP_RESP_DATA), n0, 50);
    end
  endtask

  // SnpResps from clusters 2 and 3 for a read of cluster 1 whose snoop of
  // cluster 0 is held in the mesh
  task live_pair();
    line_addr_t        x = line_of(0, 48);
    logic [NODE_W-1:0] n0 = NODE_W'(env.cl[0].node_id);
    logic [NODE_W-1:0] n2 = NODE_W'(env.cl[2].node_id);
    logic [NODE_W-1:0] n3 = NODE_W'(env.cl[3].node_id);
    int                home_id = -1;
    longint            base;
    longint            t0;
    store(0, x);
    env.wait_quiet();
    env.mesh.hold_snp_to[n0] = 1'b1;
    load(1, x, 0);
    t0 = tb_cycle;
    while (home_id < 0 && tb_cycle - t0 < 2000) begin
      foreach (env.mesh.snp_stop[0][i])
        if (env.mesh.snp_stop[0][i].f.addr == x && env.mesh.snp_stop[0][i].f.tgt_id == n0)
          home_id = int'(env.mesh.snp_stop[0][i].f.txn_id);
      foreach (env.mesh.snp_q[0][i])
        if (env.mesh.snp_q[0][i].f.addr == x && env.mesh.snp_q[0][i].f.tgt_id == n0)
          home_id = int'(env.mesh.snp_q[0][i].f.txn_id);
      if (home_id < 0) env.cycles(1);
    end
    check(home_id >= 0, "no snoop of the line to cluster 0 was seen");
    base = snp_bad_cycles[0];
    if (home_id >= 0) begin
      send_rsp(0, 2'(RSPI_SNP_RESP), n2, home_id);
      send_rsp(0, 2'(RSPI_SNP_RESP), n3, home_id);
      env.cycles(4 * cfg.lat);
    end
    env.mesh.hold_snp_to[n0] = 1'b0;
    wait_line(1, x);
    expect_state(0, x, ST_S, "after the SnpResps of clusters that were not snooped");
    expect_state(1, x, ST_S, "after the SnpResps of clusters that were not snooped");
    expect_together(2, 1'b1, "SnpResps of clusters 2 and 3 for a snoop of cluster 0");
    check(snp_bad_cycles[0] == base + 1 && snp_bad_ports[0] == LanePorts,
          $sformatf("SnpResps of clusters 2 and 3: %0d cycles with two drops, ports %b",
                    snp_bad_cycles[0] - base, snp_bad_ports[0]));
  endtask

  virtual task body();
    int unsigned jitter = cfg.jitter;
    int unsigned bp_pm = cfg.bp_pm;
    int          hit = MaxOffset + 1;
    longint      base;
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();

    // Flits sent in one cycle reach the slice in one cycle
    cfg.jitter = 0;
    cfg.bp_pm  = 0;

    // Two SnpResps on the two lanes
    base = snp_bad_cycles[0];
    drop(2, 1'b0, 0);
    expect_together(2, 1'b1, "two SnpResps in one cycle");
    check(snp_bad_cycles[0] == base + 1 && snp_bad_ports[0] == LanePorts,
          $sformatf("two SnpResps: %0d cycles with two drops, ports %b", snp_bad_cycles[0] - base,
                    snp_bad_ports[0]));

    // Two SnpResps for a live snoop from clusters that it did not target
    live_pair();

    // A SnpResp and a SnpRespData, at every offset
    for (int offset = -MaxOffset; offset <= MaxOffset; offset++) begin
      base = snp_bad_cycles[0];
      drop(1, 1'b1, offset);
      expect_together(2, 1'b0, $sformatf("SnpResp and SnpRespData at offset %0d", offset));
      if (snp_bad_cycles[0] != base) begin
        check(snp_bad_cycles[0] == base + 1 && snp_bad_ports[0][DataPort] &&
              $countones(snp_bad_ports[0]) == 2,
              $sformatf("offset %0d: %0d cycles with two drops, ports %b", offset,
                        snp_bad_cycles[0] - base, snp_bad_ports[0]));
        if (hit > MaxOffset) hit = offset;
      end
    end
    if (hit <= MaxOffset)
      $display("NOTE [%0d] SnpResp and SnpRespData dropped together by the snoop engine at offset %0d",
               tb_cycle, hit);
    else
      $display("NOTE [%0d] no offset brought the SnpRespData to the snoop engine with the SnpResp",
               tb_cycle);

    // All three, at that offset or together. The two lanes must meet, and the
    // SnpRespData with them when an offset brought it to the snoop engine.
    base = snp_bad_cycles[0];
    drop(2, 1'b1, hit <= MaxOffset ? hit : 0);
    expect_together(3, 1'b0, "two SnpResps and a SnpRespData in one cycle");
    check(snp_bad_cycles[0] == base + 1 &&
          (hit <= MaxOffset ? snp_bad_ports[0] == '1 : snp_bad_ports[0] == LanePorts),
          $sformatf("three answers: %0d cycles with two drops, ports %b", snp_bad_cycles[0] - base,
                    snp_bad_ports[0]));

    cfg.jitter = jitter;
    cfg.bp_pm  = bp_pm;
    expect_credits_back("after the dropped answers");

    // Reads and writes continue with the right data, and leave the log empty
    traffic_after(60);
    env.wait_quiet();
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events("traffic after the dropped answers");
    env.final_check();
  endtask
endclass

// =============================================================================
// R and B beats whose ID has nothing outstanding
// =============================================================================
virtual class blr_test_axi_stray extends blr_test_err_log;

  localparam logic [11:0] EvtReads  = EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 6);
  localparam logic [11:0] EvtWrites = EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 7);

  task stray(bit is_read, int unsigned id);
    longint t0 = tb_cycle;
    longint taken = env.mem[0].strays_taken;
    if (is_read) env.mem[0].stray_rid.push_back(AXI_ID_W'(id));
    else env.mem[0].stray_bid.push_back(AXI_ID_W'(id));
    injected++;
    while (env.mem[0].strays_taken == taken && tb_cycle - t0 < 1000) env.cycles(1);
    check(env.mem[0].strays_taken == taken + 1,
          $sformatf("stray %s ID %0d not accepted", is_read ? "R" : "B", id));
  endtask

  // One stray beat on every ID that has nothing outstanding
  task stray_all(bit is_read, string what);
    int unsigned n = 0;
    for (int id = 0; id < 64; id++)
      if (!(is_read ? env.mem[0].rd_id_busy[id] : env.mem[0].wr_id_busy[id])) begin
        stray(is_read, id);
        n++;
      end
    $display("NOTE [%0d] %s: %0d beats, the slowest taken %0d cycles after its valid",
             tb_cycle, what, n, env.mem[0].stray_wait_max);
    env.mem[0].stray_wait_max = 0;
    expect_log(ERR_AXI_BAD_ID, n, n > 1, what, 1'b0);
    expect_error_events(what);
    clear_log();
    mark_error_events();
  endtask

  // Memory reads and, with allocation off, memory writes after the strays
  task memory_traffic(int unsigned first);
    logic [31:0] rd0, wr0, rd1, wr1;
    line_addr_t  y;
    env.apb[0].read(EvtReads, rd0);
    env.apb[0].read(EvtWrites, wr0);
    traffic_after(first);
    env.apb[0].write(CTRL_OFFSET, 32'h2);
    for (int i = 0; i < 4; i++) begin
      y = line_of(0, first + 20 + i);
      store(1, y);
      evict(1, y);
      load(2, y);
    end
    env.wait_quiet();
    env.apb[0].write(CTRL_OFFSET, 32'h3);
    env.apb[0].read(EvtReads, rd1);
    env.apb[0].read(EvtWrites, wr1);
    check(rd1 != rd0 && wr1 != wr0, $sformatf("%0d memory reads and %0d writes after the stray beats",
                                              rd1 - rd0, wr1 - wr0));
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events("traffic after the stray beats");
  endtask

endclass

// Strays while a read or write of another ID is outstanding
class blr_test_axi_bad_id extends blr_test_axi_stray;

  virtual task body();
    line_addr_t r = line_of(0, 44);
    line_addr_t w = line_of(0, 45);
    int unsigned rd_lat;
    longint      t0;
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();

    // A read held at the memory
    rd_lat = cfg.rd_lat;
    cfg.rd_lat = 3000;
    load(2, r, 0);
    t0 = tb_cycle;
    while (env.mem[0].rd_pend.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
    cfg.rd_lat = rd_lat;
    check(env.mem[0].rd_pend.size() == 1, "the read of the line was not held at the memory");
    stray_all(1, "R beats with a read of another ID outstanding");
    check(env.cl[2].by_line.exists(r), "the held read finished before the stray beats were checked");
    wait_line(2, r);

    // A write held at the memory, with allocation off so the write-back goes there
    env.apb[0].write(CTRL_OFFSET, 32'h2);
    store(3, w);
    env.mem[0].hold_writes = 1;
    env.cl[3].evict_line(w);
    t0 = tb_cycle;
    while (env.mem[0].wr_pend.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.mem[0].wr_pend.size() == 1, "the write of the line was not held at the memory");
    stray_all(0, "B beats with a write of another ID outstanding");
    check(env.mem[0].wr_pend.size() == 1, "the held write finished before the stray beats were checked");
    env.mem[0].hold_writes = 0;
    wait_line(3, w);
    env.wait_quiet();
    env.apb[0].write(CTRL_OFFSET, 32'h3);

    memory_traffic(60);
    env.final_check();
  endtask
endclass

// Strays with nothing outstanding at all, as after a reset of the slice alone
class blr_test_axi_bad_id_idle extends blr_test_axi_stray;

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();

    stray(1, 5);
    expect_one(ERR_AXI_BAD_ID, "R beat with RID 5, nothing outstanding");
    stray(0, 9);
    expect_one(ERR_AXI_BAD_ID, "B beat with BID 9, nothing outstanding");
    stray_all(1, "R beat on every ID, nothing outstanding");
    stray_all(0, "B beat on every ID, nothing outstanding");

    memory_traffic(60);
    env.final_check();
  endtask
endclass

// =============================================================================
// Error count of a log saturating between two clears
// =============================================================================
class blr_test_err_count_saturate extends blr_test_err_log;

  localparam int unsigned CountMax = 16'hFFFF;
  localparam int unsigned Errors   = CountMax + 1000;

  // CompAck flits for a home ID out of range, fed as fast as the credits allow
  task flood(int unsigned n);
    logic [NODE_W-1:0] src = NODE_W'(env.cl[0].node_id);
    int unsigned       sent = 0;
    longint            t0 = tb_cycle;
    while (sent < n) begin
      while (sent < n && env.mesh.rspi_q[0].size() < 32) begin
        send_rsp(0, 2'(RSPI_COMP_ACK), src, 127);
        sent++;
      end
      env.cycles(1);
      tb_last_progress = tb_cycle;
    end
    env.wait_quiet();
    $display("NOTE [%0d] %0d bad CompAck flits in %0d cycles", tb_cycle, n, tb_cycle - t0);
  endtask

  virtual task body();
    start();
    clear_log();
    mark_error_events();

    flood(1000);
    expect_log(ERR_BAD_RSP, 1000, 1'b1, "1,000 bad CompAck flits");
    expect_error_events("1,000 bad CompAck flits");

    flood(Errors - 1000);
    expect_log(ERR_BAD_RSP, CountMax, 1'b1, "count saturated");
    expect_error_events("errors past the count");
    clear_log();
    mark_error_events();

    flood(3);
    expect_log(ERR_BAD_RSP, 3, 1'b1, "count after the clear");
    expect_error_events("count after the clear");
    clear_log();
    expect_credits_back("after the flood");
    traffic_after(20);
    env.final_check();
  endtask
endclass

// =============================================================================
// Snoop issue queue of pass requests filled while SNP credits are held
// =============================================================================
class blr_test_snp_queue_full extends blr_test;

  localparam int unsigned Lines = 32;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets    = 32;
    cfg.c_ways    = 8;
    cfg.c_max_out = Lines;
  endfunction

  virtual task body();
    line_addr_t  x[$];
    longint      snoops0;
    logic [31:0] evt0, evt1;
    int unsigned waiting;
    int unsigned credits;
    start();
    for (int i = 0; i < Lines; i++) begin
      x.push_back(line_of(0, 200 + i));
      store(1, x[i]);
    end
    env.wait_quiet();

    // The slice keeps the SNP credits it already holds, so the first
    // out_slots snoops leave and the rest wait in the slice
    env.mesh.hold_snp_crd[0] = 1;
    env.cycles(4);
    credits = env.mesh.held[0][0];
    env.apb[0].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 2), evt0);
    snoops0 = env.mesh.snp_count[0];
    foreach (x[i]) load(0, x[i], 0);
    for (int t = 0; t < 400; t++) begin
      env.cycles(1);
      tb_last_progress = tb_cycle;
    end
    env.apb[0].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 2), evt1);
    waiting = env.cl[0].outstanding();
    check(credits == cfg.out_slots, $sformatf("slice 0 holds %0d SNP credits, the stop has %0d slots",
                                              credits, cfg.out_slots));
    check(env.mesh.snp_count[0] - snoops0 == credits && env.mesh.held[0][0] == 0,
          $sformatf("%0d SNP flits left and %0d credits unused of the %0d the slice held",
                    env.mesh.snp_count[0] - snoops0, env.mesh.held[0][0], credits));
    check(evt1 - evt0 == credits, $sformatf("EVT_CNT[2] rose by %0d", evt1 - evt0));
    check(waiting == Lines - credits,
          $sformatf("%0d reads wait for a snoop, expected %0d", waiting, Lines - credits));
    $display("NOTE [%0d] %0d reads wait behind %0d snoops sent", tb_cycle, waiting, credits);

    env.mesh.hold_snp_crd[0] = 0;
    foreach (x[i]) wait_line(0, x[i]);
    foreach (x[i]) begin
      expect_state(0, x[i], ST_S, "after the held snoops");
      expect_state(1, x[i], ST_S, "after the held snoops");
    end
    check(env.mesh.snp_count[0] - snoops0 == Lines,
          $sformatf("%0d SNP flits for %0d reads", env.mesh.snp_count[0] - snoops0, Lines));
    env.final_check();
  endtask
endclass

// =============================================================================
// Scrub repairs while every cluster keeps slice 0's REQ queue full
// =============================================================================
class blr_test_scrub_offer extends blr_test;

  localparam int unsigned Lines    = 48;
  localparam int unsigned Rounds   = 150;
  localparam int unsigned Interval = 8;

  blr_scrub_kit kit;
  line_addr_t   x[$];
  int unsigned  finished;

  // Each cluster cycles through more lines than its cache holds, so almost
  // every load is a ReadShared to slice 0
  task automatic loads(int unsigned c);
    for (int k = 0; k < Rounds; k++) load(c, x[(c * 5 + k) % Lines], 0);
    finished++;
  endtask

  virtual task body();
    int          ids[$];
    int unsigned rows[$];
    ram_row_t    good[$];
    longint      bound;
    longint      took;
    logic [31:0] status;
    start();
    kit = new(env);
    for (int i = 0; i < Lines; i++) begin
      x.push_back(line_of(0, 400 + i));
      load(i % CLUSTERS, x[i]);
    end
    env.wait_quiet();

    // One flipped bit per line, in a different granule and position
    foreach (x[i]) begin
      int       w;
      ram_row_t v;
      arrays_read(env, 0, set_of(x[i]));
      w = llc_way_of(0, x[i]);
      if (w < 0) begin
        tb_error($sformatf("0x%011h is not in the LLC by the tag array", x[i]));
        continue;
      end
      ids.push_back(kit.data_ram(0, set_of(x[i]), w));
      rows.push_back(kit.data_row(set_of(x[i]), w));
      kit.backdoor(ids[$], rows[$], v);
      good.push_back(v);
      kit.flip(ids[$], rows[$], GRAN_CW * (i % GRANULES) + (i * 7) % GRAN_CW);
    end
    for (int k = 0; k < 3; k++) kit.clear_log(0, k);
    kit.scrub_on(0, Interval);

    finished = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      automatic int unsigned k = c;
      fork loads(k); join_none
    end
    while (finished < CLUSTERS) env.cycles(1);
    env.wait_quiet();

    // Every flipped row is written back as it was before the flip
    bound = kit.walk_bound(0, kit.valid_lines(0));
    foreach (ids[i]) begin
      kit.wait_row(ids[i], rows[i], good[i], bound, took);
      check(took >= 0, $sformatf("row of 0x%011h not repaired within %0d cycles", x[i], bound));
    end
    kit.scrub_off(0);
    env.apb[0].read(ERR_STATUS_OFFSET, status);
    check(status[0] && status[7:4] == 4'(ERR_DATA_CE),
          $sformatf("ERR_STATUS[0] 0x%08h, expected a logged ERR_DATA_CE", status));
    check(status[31:16] >= Lines, $sformatf("%0d corrected errors counted for %0d flips", status[31:16], Lines));
    kit.clear_log(0, 0);
    env.final_check();
  endtask
endclass
