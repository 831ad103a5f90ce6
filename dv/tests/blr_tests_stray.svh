// =============================================================================
// blr_tests_stray.svh : stray SnpRespData for live and reused home IDs
// =============================================================================

// =============================================================================
// Stray snoop data helpers
// =============================================================================
virtual class blr_test_stray extends blr_test_err_log;

  int unsigned saved_jitter;
  int unsigned saved_bp_pm;
  int unsigned saved_rd_lat;

  // Flits sent in one cycle reach the slice in one cycle
  function void exact_mesh();
    saved_jitter = cfg.jitter;
    saved_bp_pm  = cfg.bp_pm;
    saved_rd_lat = cfg.rd_lat;
    cfg.jitter   = 0;
    cfg.bp_pm    = 0;
  endfunction

  function void restore_mesh();
    cfg.jitter = saved_jitter;
    cfg.bp_pm  = saved_bp_pm;
    cfg.rd_lat = saved_rd_lat;
  endfunction

  // SnpRespData with a full line and no poison, as a cluster in M would send
  function void send_snp_data(int unsigned s, int unsigned c, int unsigned home_id,
                              logic [LINE_W-1:0] data);
    dati_flit_t f;
    f.opcode = DATI_SNP_RESP_DATA;
    f.src_id = NODE_W'(env.cl[c].node_id);
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.cancel = 1'b0;
    f.be     = '1;
    f.poison = '0;
    f.data   = data;
    env.mesh.send_dati(s, f);
    injected++;
  endfunction

  // Every DAT credit of slice 0 back with the mesh, while other traffic may
  // still be outstanding
  task wait_dat_credit(string what, int unsigned limit = 500);
    longint t0 = tb_cycle;
    while (env.mesh.crd_dati[0] != DAT_IN_SLOTS && tb_cycle - t0 < limit) env.cycles(1);
    check(env.mesh.crd_dati[0] == DAT_IN_SLOTS,
          $sformatf("%s: DAT credits %0d of %0d after %0d cycles", what, env.mesh.crd_dati[0],
                    DAT_IN_SLOTS, limit));
  endtask

  // The requester holds the line's golden value, not the stray data
  function void expect_golden(int unsigned c, line_addr_t la, logic [LINE_W-1:0] stray, string what);
    logic [LINE_W-1:0] gold = env.sb.get(la).data;
    if (env.cl[c].state_of(la) == ST_I) begin
      tb_error($sformatf("%s: cluster %0d does not hold 0x%011h", what, c, la));
      return;
    end
    check(env.cl[c].cpois[la] == '0,
          $sformatf("%s: cluster %0d got 0x%011h with poison %02h", what, c, la, env.cl[c].cpois[la]));
    check(env.cl[c].cdata[la] === gold,
          $sformatf("%s: cluster %0d got 0x%011h %s", what, c, la,
                    env.cl[c].cdata[la] === stray ? "with the stray data" : "differing from golden"));
  endfunction

  // Home ID of the snoop of line la to cluster c waiting in slice 0's mesh
  // stop or in the mesh
  task find_snoop(int unsigned c, line_addr_t la, output int home_id, input int unsigned limit = 2000);
    longint t0 = tb_cycle;
    home_id = -1;
    while (home_id < 0 && tb_cycle - t0 < limit) begin
      foreach (env.mesh.snp_stop[0][i])
        if (env.mesh.snp_stop[0][i].f.addr == la && env.mesh.snp_stop[0][i].f.tgt_id == NODE_W'(env.cl[c].node_id))
          home_id = int'(env.mesh.snp_stop[0][i].f.txn_id);
      foreach (env.mesh.snp_q[0][i])
        if (env.mesh.snp_q[0][i].f.addr == la && env.mesh.snp_q[0][i].f.tgt_id == NODE_W'(env.cl[c].node_id))
          home_id = int'(env.mesh.snp_q[0][i].f.txn_id);
      if (home_id < 0) env.cycles(1);
    end
    check(home_id >= 0, $sformatf("no snoop of 0x%011h to cluster %0d in %0d cycles", la, c, limit));
  endtask

  task wait_read_at_memory(string what, int unsigned limit = 2000);
    longint t0 = tb_cycle;
    while (env.mem[0].rd_pend.size() == 0 && tb_cycle - t0 < limit) env.cycles(1);
    check(env.mem[0].rd_pend.size() != 0, $sformatf("%s: no memory read in %0d cycles", what, limit));
  endtask

  // Log 2 left empty by traffic after the strays
  task traffic_clean(string what);
    expect_credits_back(what);
    traffic_after(60);
    env.wait_quiet();
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events({"traffic ", what});
  endtask

endclass

// =============================================================================
// Stray SnpRespData for a live home ID with no snoop to the sender
// =============================================================================
// Two home IDs of slice 0 get a SnpRespData from cluster 0, which neither
// snooped: a read miss of cluster 8 whose fill is held at the memory, and a
// read of cluster 11 whose snoop of cluster 10 is held in the mesh.
class blr_test_stray_snp_data_live extends blr_test_stray;

  localparam int unsigned FillLatency = 1500;

  virtual task body();
    line_addr_t        probe = line_of(0, 200);
    line_addr_t        y     = line_of(0, 201);
    line_addr_t        z     = line_of(0, 202);
    logic [LINE_W-1:0] stray;
    int                home_id;
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    // Home ID of a request on the quiet slice
    load(9, probe);
    home_id = int'(env.cl[9].last_dbid[probe]);
    env.wait_quiet();

    // Read miss with its fill held at the memory
    cfg.rd_lat = FillLatency;
    load(8, y, 0);
    wait_read_at_memory("read miss of cluster 8");
    cfg.rd_lat = saved_rd_lat;
    stray = rand_line();
    send_snp_data(0, 0, home_id, stray);
    wait_dat_credit("stray for the read miss");
    check(env.cl[8].by_line.exists(y), "the read miss completed before its stray was taken");
    wait_line(8, y, FillLatency + 2000);
    check(env.cl[8].last_dbid[y] == HOME_ID_W'(home_id),
          $sformatf("the read miss took home ID %0d, the stray went to %0d", env.cl[8].last_dbid[y], home_id));
    expect_golden(8, y, stray, "read miss");
    expect_one(ERR_BAD_DAT, "SnpRespData from cluster 0 for a read miss");

    // Read snooping cluster 10, with the snoop held in the mesh
    store(10, z);
    env.wait_quiet();
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b1;
    load(11, z, 0);
    find_snoop(10, z, home_id);
    if (home_id >= 0) begin
      stray = rand_line();
      send_snp_data(0, 0, home_id, stray);
      wait_dat_credit("stray for the snooped read");
      check(env.cl[11].by_line.exists(z), "the snooped read completed before its stray was taken");
    end
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
    wait_line(11, z);
    expect_golden(11, z, stray, "snooped read");
    expect_state(10, z, ST_S, "after the stray for the snooped read");
    expect_state(11, z, ST_S, "after the stray for the snooped read");
    expect_one(ERR_BAD_DAT, "SnpRespData from cluster 0 for a snoop of cluster 10");

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass

// =============================================================================
// Stray SnpRespData around the retirement and reuse of its home ID
// =============================================================================
// A read of cluster 12 is held at its CompAck. The CompAck is then sent, a
// read miss of cluster 13 follows it by a gap, and a SnpRespData from cluster
// 0 for the home ID of the first read is sent at an offset from the CompAck,
// so that over the sweep the stray reaches the slice before the retirement,
// between it and the reuse, and after the reuse. The last part holds the
// stray at the mesh stop and lets it in once a WriteBack has taken the home
// ID again.
class blr_test_stray_snp_data_realloc extends blr_test_stray;

  localparam int          MinOffset   = -4;
  localparam int          MaxOffset   = 10;
  localparam int          MaxGap      = 4;
  localparam int unsigned FillLatency = 200;

  int unsigned rounds;
  int unsigned reused;

  task round(int gap, int offset);
    line_addr_t        a = line_of(0, 300 + 2 * rounds);
    line_addr_t        b = line_of(0, 301 + 2 * rounds);
    logic [LINE_W-1:0] stray = rand_line();
    int unsigned       home_id;
    int                first = offset < 0 ? offset : 0;
    int                last = offset > gap ? offset : gap;
    string             what = $sformatf("read %0d cycles after the CompAck, stray at %0d", gap, offset);
    rounds++;

    env.cl[12].hold_ack = 1'b1;
    load(12, a);
    home_id = env.cl[12].last_dbid[a];
    check(env.cl[12].held_ack.size() == 1, $sformatf("%s: %0d CompAcks held", what, env.cl[12].held_ack.size()));
    expect_golden(12, a, stray, what);

    // CompAck, read miss and stray, each in its own cycle of the window
    cfg.rd_lat = FillLatency;
    for (int t = first; t <= last; t++) begin
      if (t == 0) env.cl[12].release_acks();
      if (t == gap) load(13, b, 0);
      if (t == offset) send_snp_data(0, 0, home_id, stray);
      env.cycles(1);
    end
    wait_line(13, b);
    cfg.rd_lat = saved_rd_lat;
    if (env.cl[13].last_dbid[b] == HOME_ID_W'(home_id)) reused++;
    expect_golden(13, b, stray, what);
    expect_one(ERR_BAD_DAT, what);
    expect_credits_back(what);
  endtask

  // The stray waits at the mesh stop until a WriteBack of cluster 14 has
  // taken its home ID again
  task held_until_reuse();
    line_addr_t        w = line_of(0, 400);
    line_addr_t        a = line_of(0, 401);
    logic [LINE_W-1:0] stray = rand_line();
    int unsigned       home_id;
    longint            t0;
    string             what = "stray held at the mesh stop until a WriteBack took its home ID";

    store(14, w);
    env.wait_quiet();
    env.cl[12].hold_ack = 1'b1;
    load(12, a);
    home_id = env.cl[12].last_dbid[a];

    env.mesh.hold_dati[0] = 1'b1;
    send_snp_data(0, 0, home_id, stray);
    env.cycles(2 * cfg.lat);
    env.cl[12].release_acks();
    env.cycles(4 * cfg.lat);

    env.cl[14].hold_cb_data = 1'b1;
    env.cl[14].evict_line(w);
    t0 = tb_cycle;
    while (env.cl[14].held_cb.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.cl[14].held_cb.size() == 1, $sformatf("%s: no CompDBIDResp for the WriteBack", what));
    if (env.cl[14].held_cb.size() == 1)
      check(env.cl[14].held_cb[0].txn_id == HOME_ID_W'(home_id),
            $sformatf("%s: the WriteBack took home ID %0d, the stray went to %0d", what,
                      env.cl[14].held_cb[0].txn_id, home_id));

    env.mesh.hold_dati[0] = 1'b0;
    wait_dat_credit(what);
    env.cl[14].release_cb_data();
    env.wait_quiet();
    expect_one(ERR_BAD_DAT, what);
    load(15, w);
    expect_golden(15, w, stray, what);
    expect_credits_back(what);
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    for (int gap = 0; gap <= MaxGap; gap += 2)
      for (int offset = MinOffset; offset <= MaxOffset; offset++) round(gap, offset);
    $display("NOTE [%0d] %0d of %0d reads after a CompAck took the home ID that it retired", tb_cycle,
             reused, rounds);
    check(reused > 0, "no read took the home ID that the CompAck before it retired");

    held_until_reuse();

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass
