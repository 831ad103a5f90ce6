// =============================================================================
// blr_tests_stray_write.svh : stray WriteData and CBWriteData at live home IDs
// =============================================================================

// =============================================================================
// Stray write data helpers
// =============================================================================
virtual class blr_test_stray_write extends blr_test_stray;

  int unsigned errors_at;
  int unsigned rounds_failed;
  string       round_name;

  function void send_dat_flit(int unsigned s, dati_op_e op, int unsigned src, int unsigned home_id,
                              logic [LINE_BYTES-1:0] be, logic [GRANULES-1:0] poison,
                              logic [LINE_W-1:0] data, bit cancel = 1'b0);
    dati_flit_t f;
    f.opcode = op;
    f.src_id = NODE_W'(src);
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.cancel = cancel;
    f.be     = be;
    f.poison = poison;
    f.data   = data;
    env.mesh.send_dati(s, f);
    injected++;
  endfunction

  // WriteData or CBWriteData to slice 0 from node src, which has no request
  // for the home ID
  function void send_write_data(dati_op_e op, int unsigned src, int unsigned home_id,
                                logic [LINE_BYTES-1:0] be, logic [LINE_W-1:0] data);
    send_dat_flit(0, op, src, home_id, (op == DATI_WRITE_DATA) ? be : '1, '0, data);
  endfunction

  // A line value that differs from the golden one in every granule
  function logic [LINE_W-1:0] stray_for(line_addr_t la);
    logic [LINE_W-1:0] gold = env.sb.get(la).data;
    logic [LINE_W-1:0] line;
    bit                clash;
    do begin
      line  = rand_line();
      clash = 0;
      for (int g = 0; g < GRANULES; g++) clash |= line[64*g+:64] === gold[64*g+:64];
    end while (clash);
    return line;
  endfunction

  // Every DAT flit of slice 0 has left the mesh and its credit is back.
  // Sending alone does not take a credit, so the wait starts once the mesh
  // queue is empty.
  task wait_dat_taken(string what, int unsigned limit = 2000);
    longint t0 = tb_cycle;
    while (env.mesh.dati_q[0].size() != 0 && tb_cycle - t0 < limit) env.cycles(1);
    check(env.mesh.dati_q[0].size() == 0,
          $sformatf("%s: %0d DAT flits still in the mesh after %0d cycles", what,
                    env.mesh.dati_q[0].size(), limit));
    env.cycles(1);
    wait_dat_credit(what);
  endtask

  // Log 2 holds exactly one ERR_BAD_DAT, for home_id
  task expect_stray_logged(int unsigned home_id, string what);
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, {16'd1, 8'(home_id), 4'(ERR_BAD_DAT), 4'b0001}, 32'hFFFF_FFF3);
    expect_one(ERR_BAD_DAT, what);
  endtask

  // Home ID in the DBIDResp to the I/O agent's request txn, while it waits in
  // slice 0's mesh stop or in the mesh
  task find_dbid(int unsigned txn, output int home_id, input int unsigned limit = 2000);
    logic [NODE_W-1:0] io = NODE_W'(cfg.io_node);
    longint            t0 = tb_cycle;
    home_id = -1;
    while (home_id < 0 && tb_cycle - t0 < limit) begin
      foreach (env.mesh.rsp_stop[0][i])
        if (env.mesh.rsp_stop[0][i].f.opcode == RSP_DBID && env.mesh.rsp_stop[0][i].f.tgt_id == io &&
            env.mesh.rsp_stop[0][i].f.txn_id == TXN_W'(txn))
          home_id = int'(env.mesh.rsp_stop[0][i].f.dbid);
      foreach (env.mesh.rsp_q[0][i])
        if (env.mesh.rsp_q[0][i].f.opcode == RSP_DBID && env.mesh.rsp_q[0][i].f.tgt_id == io &&
            env.mesh.rsp_q[0][i].f.txn_id == TXN_W'(txn))
          home_id = int'(env.mesh.rsp_q[0][i].f.dbid);
      if (home_id < 0) env.cycles(1);
    end
    check(home_id >= 0, $sformatf("no DBIDResp for I/O txn %0d in %0d cycles", txn, limit));
  endtask

  function int io_txn_of(line_addr_t la);
    foreach (env.io.by_txn[t]) if (env.io.by_txn[t].la == la) return int'(t);
    return -1;
  endfunction

  // Round results, so that the log tells which rounds fail
  function void round_begin(string name);
    round_name = name;
    errors_at  = tb_errors;
    $display("NOTE [%0d] round start: %s", tb_cycle, name);
  endfunction

  function void round_end();
    if (tb_errors == errors_at) $display("ROUND PASS %s", round_name);
    else begin
      rounds_failed++;
      $display("ROUND FAIL %s (%0d errors)", round_name, tb_errors - errors_at);
    end
  endfunction

endclass

// =============================================================================
// Stray write data for the home ID of a read waiting for its snoop answer
// =============================================================================
// Cluster 0 reads a line alone and gets E. Cluster 1 then reads it, and the
// SnpShared to cluster 0 is held in the mesh for 200 cycles. Five cycles
// after the SnpShared has left the slice, the I/O node, which has nothing
// outstanding, sends write data for the snoop's home ID: WriteData with every
// byte enable, WriteData with half of them, and CBWriteData. Memory reads
// take 300 cycles throughout.
class blr_test_stray_write_data_live extends blr_test_stray_write;

  localparam int unsigned MemLatency = 300;
  localparam int unsigned AnswerHold = 200;
  localparam int unsigned StrayDelay = 5;
  localparam line_addr_t  FirstLine  = 42'h480_0000;

  typedef enum int unsigned {
    FULL_WRITE_DATA,
    HALF_WRITE_DATA,
    CB_WRITE_DATA
  } stray_kind_e;

  int unsigned rounds;

  task round(stray_kind_e kind);
    line_addr_t            la = line_of(0, rounds, FirstLine);
    logic [LINE_W-1:0]     stray = stray_for(la);
    logic [LINE_BYTES-1:0] be = (kind == HALF_WRITE_DATA) ? {32{2'b01}} : '1;
    dati_op_e              op = (kind == CB_WRITE_DATA) ? DATI_CB_WRITE_DATA : DATI_WRITE_DATA;
    int unsigned           n0 = env.cl[0].node_id;
    int                    home_id;
    longint                found_at;
    string                 what = $sformatf("%s for the home ID of a held SnpShared, line 0x%011h",
                                            kind.name(), la);
    rounds++;
    round_begin(what);
    check(env.io.outstanding() == 0, $sformatf("%s: the I/O agent has requests outstanding", what));

    // Cluster 0 alone gets E
    cfg.rd_lat = MemLatency;
    load(0, la);
    expect_state(0, la, ST_E, what);
    expect_golden(0, la, stray, what);

    // Cluster 1's read snoops cluster 0, and the snoop waits in the mesh
    env.mesh.hold_snp_to[n0] = 1'b1;
    load(1, la, 0);
    find_snoop(0, la, home_id);
    found_at = tb_cycle;
    if (home_id < 0) begin
      env.mesh.hold_snp_to[n0] = 1'b0;
      cfg.rd_lat = saved_rd_lat;
      round_end();
      return;
    end

    // The snoop was sampled leaving the slice one cycle before it was found
    env.cycles(StrayDelay - 1);
    send_write_data(op, cfg.io_node, home_id, be, stray);
    wait_dat_taken(what);
    check(env.cl[1].by_line.exists(la), $sformatf("%s: the read completed before its stray was taken", what));

    // Cluster 0 answers SnpResp ST_S without data
    while (tb_cycle < found_at + AnswerHold) env.cycles(1);
    env.mesh.hold_snp_to[n0] = 1'b0;
    wait_line(1, la);
    cfg.rd_lat = saved_rd_lat;
    check(env.cl[1].last_dbid[la] == HOME_ID_W'(home_id),
          $sformatf("%s: the read completed with home ID %0d, the snoop carried %0d", what,
                    env.cl[1].last_dbid[la], home_id));
    expect_golden(1, la, stray, what);
    expect_golden(0, la, stray, what);
    expect_state(0, la, ST_S, what);
    expect_state(1, la, ST_S, what);
    expect_stray_logged(home_id, what);
    expect_credits_back(what);
    round_end();
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    round(FULL_WRITE_DATA);
    round(HALF_WRITE_DATA);
    round(CB_WRITE_DATA);
    $display("NOTE [%0d] %0d of %0d rounds failed", tb_cycle, rounds_failed, rounds);

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass

// =============================================================================
// Stray write data held while its free home ID is taken again
// =============================================================================
// A read of cluster 12 held at its CompAck gives home ID h. A stray for h is
// queued with slice 0's DAT-in port held shut, the CompAck retires h, and a
// new transaction takes h before the stray is let in. The new transaction is
// either a read miss of cluster 13 whose fill is held at the memory, or an I/O
// WriteUnique whose DBIDResp is kept in the slice by spending its RSP credits
// on Evicts, so that the stray arrives before the DBIDResp has been sent and
// the genuine WriteData after it.
class blr_test_stray_write_data_realloc extends blr_test_stray_write;

  localparam int unsigned FillLatency = 1500;

  int unsigned rounds;

  task hold_home_id(line_addr_t a, output int unsigned home_id);
    env.cl[12].hold_ack = 1'b1;
    load(12, a);
    home_id = env.cl[12].last_dbid[a];
    check(env.cl[12].held_ack.size() == 1,
          $sformatf("setup: %0d CompAcks of cluster 12 held, expected one", env.cl[12].held_ack.size()));
  endtask

  task retire_home_id();
    env.cycles(2 * cfg.lat);
    env.cl[12].release_acks();
    env.cycles(4 * cfg.lat);
  endtask

  task read_round(dati_op_e op);
    line_addr_t        a = line_of(0, 800 + 2 * rounds);
    line_addr_t        b = line_of(0, 801 + 2 * rounds);
    logic [LINE_W-1:0] stray = stray_for(b);
    int unsigned       home_id;
    string             what = $sformatf("%s held until a read miss took its home ID", op.name());
    rounds++;
    round_begin(what);

    hold_home_id(a, home_id);
    env.mesh.hold_dati[0] = 1'b1;
    send_write_data(op, cfg.io_node, home_id, '1, stray);
    retire_home_id();

    // Read miss with its fill held, then the stray
    cfg.rd_lat = FillLatency;
    load(13, b, 0);
    wait_read_at_memory(what);
    cfg.rd_lat = saved_rd_lat;
    env.mesh.hold_dati[0] = 1'b0;
    wait_dat_taken(what);
    check(env.cl[13].by_line.exists(b), $sformatf("%s: the read completed before its stray was taken", what));

    wait_line(13, b, FillLatency + 2000);
    check(env.cl[13].last_dbid[b] == HOME_ID_W'(home_id),
          $sformatf("%s: the read took home ID %0d, the stray went to %0d", what, env.cl[13].last_dbid[b],
                    home_id));
    expect_golden(13, b, stray, what);
    expect_stray_logged(home_id, what);
    expect_credits_back(what);
    round_end();
  endtask

  task write_round(dati_op_e op, int unsigned stray_src, logic [LINE_BYTES-1:0] be);
    line_addr_t        a = line_of(0, 800 + 2 * rounds);
    line_addr_t        w = line_of(0, 801 + 2 * rounds);
    line_addr_t        ev[$];
    logic [LINE_W-1:0] stray = stray_for(w);
    int unsigned       home_id;
    int unsigned       credits;
    int                txn;
    int                dbid;
    string             form = "full";
    string             what;
    if (be != '1) form = "partial";
    what = $sformatf("%s from node %0d held until a %s WriteUnique took its home ID", op.name(), stray_src, form);
    rounds++;
    round_begin(what);

    // Clean lines whose Evicts spend the slice's RSP credits
    for (int i = 0; i < 8; i++) begin
      ev.push_back(line_of(0, 900 + 8 * rounds + i));
      load(i, ev[i]);
    end
    env.wait_quiet();
    env.mesh.hold_rsp_crd[0] = 1'b1;
    env.cycles(4);
    credits = env.mesh.held[0][1];
    cfg.evict_notice = 1;
    for (int i = 0; i < credits && i < ev.size(); i++) evict(i, ev[i]);
    cfg.evict_notice = 0;
    env.cycles(2 * cfg.lat);
    check(env.mesh.held[0][1] == 0, $sformatf("setup: slice 0 still holds %0d RSP credits", env.mesh.held[0][1]));

    // Home ID taken, stray queued, home ID retired
    hold_home_id(a, home_id);
    env.mesh.hold_dati[0] = 1'b1;
    send_write_data(op, stray_src, home_id, '1, stray);
    retire_home_id();

    // The WriteUnique takes the home ID, and its DBIDResp waits for a credit
    io_write(w, be, -1, 0);
    txn = io_txn_of(w);
    env.cycles(8 * cfg.lat + 32);
    check(txn >= 0 && !env.io.by_txn[txn].got_dbid, $sformatf("%s: DBIDResp sent without an RSP credit", what));
    env.mesh.hold_dati[0] = 1'b0;
    wait_dat_taken(what);

    // DBIDResp, then the genuine WriteData
    env.mesh.hold_rsp_crd[0] = 1'b0;
    if (txn >= 0) begin
      find_dbid(txn, dbid);
      check(dbid == int'(home_id),
            $sformatf("%s: the WriteUnique took home ID %0d, the stray went to %0d", what, dbid, home_id));
    end
    io_wait(w);
    load(14, w);
    expect_golden(14, w, stray, what);
    expect_stray_logged(home_id, what);
    expect_credits_back(what);
    round_end();
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    read_round(DATI_WRITE_DATA);
    read_round(DATI_CB_WRITE_DATA);
    write_round(DATI_WRITE_DATA, env.cl[9].node_id, {32{2'b10}});
    write_round(DATI_CB_WRITE_DATA, cfg.io_node, {32{2'b01}});
    write_round(DATI_WRITE_DATA, cfg.io_node, '1);
    $display("NOTE [%0d] %0d of %0d rounds failed", tb_cycle, rounds_failed, rounds);

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass

// =============================================================================
// Stray write data back to back with genuine DAT traffic
// =============================================================================
// Four reads of slice 0 wait for snoops held in the mesh: two holders in M,
// which answer with SnpRespData, and two in E. With the DAT-in port held shut,
// the queue is filled in this order: strays for the first two reads, the
// genuine SnpRespData of the first holder, a stray for the third read, a
// WriteData from cluster 9 for the home ID of an I/O WriteUnique whose
// DBIDResp has left, that write's own WriteData directly behind it, and a
// stray for the fourth read. The seven flits then enter in seven consecutive
// cycles.
//
// Write data is matched by its home ID and opcode alone, whatever its source,
// so the first of the pair at the port is the write's data and the second is
// dropped and logged. The queue places cluster 9's flit first, and the test
// takes the order seen at the port to choose the line the write must leave.
class blr_test_stray_write_data_burst extends blr_test_stray_write;

  localparam int unsigned Readers = 4;

  int unsigned rounds;
  int unsigned pair_first;
  int unsigned own_first;

  // Index of the DAT flit of slice 0's mesh queue for home_id from src, or -1
  function int queued(int unsigned home_id, int unsigned src);
    foreach (env.mesh.dati_q[0][i])
      if (env.mesh.dati_q[0][i].f.txn_id == HOME_ID_W'(home_id) && env.mesh.dati_q[0][i].f.src_id == NODE_W'(src))
        return i;
    return -1;
  endfunction

  task wait_queued(int unsigned n, string what);
    longint t0 = tb_cycle;
    while (env.mesh.dati_q[0].size() < n && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.mesh.dati_q[0].size() == n,
          $sformatf("%s: %0d DAT flits queued, expected %0d", what, env.mesh.dati_q[0].size(), n));
  endtask

  task round(bit swap);
    line_addr_t            z[Readers];
    int                    home[Readers];
    logic [LINE_W-1:0]     stray[Readers];
    dati_op_e              op[Readers];
    logic [LINE_BYTES-1:0] be[Readers];
    int unsigned           src[Readers];
    int unsigned           first = 1000 + 8 * rounds;
    line_addr_t            w = line_of(0, first + Readers);
    logic [LINE_W-1:0]     pair = stray_for(w);
    logic [LINE_W-1:0]     own = 'x;
    logic [LINE_W-1:0]     kept;
    logic [LINE_W-1:0]     written;
    int unsigned           n9 = env.cl[9].node_id;
    int                    txn;
    int                    hw;
    longint                pair_at = -1;
    longint                own_at = -1;
    bit                    pair_ahead;
    int unsigned           flits = 0;
    string                 what = $sformatf("burst round %0d", rounds);
    rounds++;
    round_begin(what);

    // Holders: clusters 0 and 2 in M, 4 and 6 in E. Readers 1, 3, 5 and 7.
    for (int k = 0; k < Readers; k++) begin
      z[k] = line_of(0, first + k);
      if (k < 2) store(2 * k, z[k]);
      else load(2 * k, z[k]);
    end
    env.wait_quiet();
    for (int k = 0; k < Readers; k++) env.mesh.hold_snp_to[env.cl[2 * k].node_id] = 1'b1;
    for (int k = 0; k < Readers; k++) load(2 * k + 1, z[k], 0);
    for (int k = 0; k < Readers; k++) begin
      find_snoop(2 * k, z[k], home[k]);
      stray[k] = stray_for(z[k]);
      op[k]    = ((k % 2 == 1) ^ swap) ? DATI_CB_WRITE_DATA : DATI_WRITE_DATA;
      be[k]    = (k == 2) ? {32{2'b01}} : '1;
      src[k]   = ((k % 2 == 0) ^ swap) ? cfg.io_node : n9;
    end
    foreach (home[k])
      if (home[k] < 0) begin
        for (int j = 0; j < Readers; j++) env.mesh.hold_snp_to[env.cl[2 * j].node_id] = 1'b0;
        round_end();
        return;
      end

    // Strays and genuine data queued with the port held shut
    env.mesh.hold_dati[0] = 1'b1;
    send_write_data(op[0], src[0], home[0], be[0], stray[0]);
    send_write_data(op[1], src[1], home[1], be[1], stray[1]);
    env.mesh.hold_snp_to[env.cl[0].node_id] = 1'b0;
    wait_queued(3, {what, ", SnpRespData of cluster 0"});
    send_write_data(op[2], src[2], home[2], be[2], stray[2]);
    void'(env.io.write(w, '1, -1));
    txn = io_txn_of(w);
    find_dbid(txn, hw);
    if (hw < 0) begin
      env.mesh.hold_dati[0] = 1'b0;
      for (int j = 0; j < Readers; j++) env.mesh.hold_snp_to[env.cl[2 * j].node_id] = 1'b0;
      round_end();
      return;
    end
    send_write_data(DATI_WRITE_DATA, n9, hw, '1, pair);
    wait_queued(6, {what, ", WriteData of the WriteUnique"});
    send_write_data(op[3], src[3], home[3], be[3], stray[3]);
    wait_queued(7, what);
    check(queued(hw, n9) == 4 && queued(hw, cfg.io_node) == 5 && queued(home[0], env.cl[0].node_id) == 2,
          $sformatf("%s: DAT queue out of order (pair at %0d and %0d, SnpRespData at %0d)", what,
                    queued(hw, n9), queued(hw, cfg.io_node), queued(home[0], env.cl[0].node_id)));

    // Seven flits back to back on the eight credits
    env.mesh.hold_dati[0] = 1'b0;
    for (int t = 0; t < 24; t++) begin
      env.cycles(1);
      if (env.vif[0].dati_valid === 1'b1) begin
        flits++;
        if (env.vif[0].dati_flit.txn_id == HOME_ID_W'(hw) && env.vif[0].dati_flit.src_id == NODE_W'(n9))
          pair_at = tb_cycle;
        if (env.vif[0].dati_flit.txn_id == HOME_ID_W'(hw) && env.vif[0].dati_flit.src_id == NODE_W'(cfg.io_node)) begin
          own_at = tb_cycle;
          own    = env.vif[0].dati_flit.data;
        end
      end
    end
    check(flits == 7, $sformatf("%s: %0d DAT flits reached the port, expected 7", what, flits));
    check(pair_at >= 0 && own_at >= 0 && (own_at == pair_at + 1 || pair_at == own_at + 1),
          $sformatf("%s: the WriteData of cluster 9 for home ID %0d reached the port in cycle %0d and the I/O node's in %0d, expected consecutive cycles",
                    what, hw, pair_at, own_at));

    // The first of the pair at the port is the write's data
    pair_ahead = pair_at >= 0 && (own_at < 0 || pair_at < own_at);
    kept       = pair_ahead ? pair : own;
    if (pair_ahead) pair_first++;
    else own_first++;
    $display("NOTE [%0d] %s: %s WriteData for home ID %0d reached the port first", tb_cycle, what,
             pair_ahead ? "cluster 9's" : "the I/O node's", hw);

    // The other snoops answered
    for (int k = 1; k < Readers; k++) env.mesh.hold_snp_to[env.cl[2 * k].node_id] = 1'b0;
    for (int k = 0; k < Readers; k++) wait_line(2 * k + 1, z[k]);
    io_wait(w);
    for (int k = 0; k < Readers; k++) begin
      string r = $sformatf("%s, %s from node %0d for the read of cluster %0d (home ID %0d)", what,
                           op[k].name(), src[k], 2 * k + 1, home[k]);
      check(env.cl[2 * k + 1].last_dbid[z[k]] == HOME_ID_W'(home[k]),
            $sformatf("%s: the read completed with home ID %0d", r, env.cl[2 * k + 1].last_dbid[z[k]]));
      expect_golden(2 * k + 1, z[k], stray[k], r);
      expect_golden(2 * k, z[k], stray[k], r);
      expect_state(2 * k, z[k], ST_S, r);
      expect_state(2 * k + 1, z[k], ST_S, r);
    end

    // The I/O agent's Comp committed its own data, which the slice dropped
    // when cluster 9's flit came first, so the golden line is set to the
    // flit that the port order makes the write's data
    if (pair_ahead || own_at >= 0) begin
      blr_scoreboard::gold_t g = env.sb.get(w);
      g.data         = kept;
      g.maybe_poison = '0;
      g.unknown      = 1'b0;
      env.sb.gold[w] = g;
      env.sb.alts.delete(w);
    end
    load(10, w);
    written = env.cl[10].cdata.exists(w) ? env.cl[10].cdata[w] : '0;
    check(written === kept,
          $sformatf("%s: the WriteUnique's line holds %s, expected %s WriteData, which reached the port first", what,
                    written === pair ? "cluster 9's WriteData" : written === own ? "the I/O node's WriteData"
                    : "neither WriteData", pair_ahead ? "cluster 9's" : "the I/O node's"));

    // Four strays and the second flit of the pair, the first stray's home ID
    wait_dat_credit(what);
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, {16'(Readers + 1), 8'(home[0]), 4'(ERR_BAD_DAT), 4'b0011}, 32'hFFFF_FFF3);
    expect_log(ERR_BAD_DAT, Readers + 1, 1'b1, what);
    expect_error_events(what);
    clear_log();
    mark_error_events();
    expect_credits_back(what);
    round_end();
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    round(1'b0);
    round(1'b1);
    $display("NOTE [%0d] %0d of %0d rounds failed, cluster 9's WriteData first in %0d, the I/O node's in %0d",
             tb_cycle, rounds_failed, rounds, pair_first, own_first);

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass
