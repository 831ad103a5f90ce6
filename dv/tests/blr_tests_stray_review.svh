// =============================================================================
// blr_tests_stray_review.svh : stray snoop data next to answers that count
// =============================================================================

// =============================================================================
// Stray SnpRespData dropped just ahead of a genuine one
// =============================================================================
// A read of cluster 11 snoops cluster 10, which holds the line in M. The snoop
// is held in the mesh and slice 0's DAT-in port is held shut. A stray
// SnpRespData is queued first, the snoop is let through, and cluster 10's
// answer is queued behind the stray, so the two reach the slice in back-to-back
// cycles. The stray either comes from cluster 10 for a home ID that did not
// snoop it, or from cluster 0 for the read's own home ID. A last round puts a
// cancelled CBWriteData of cluster 10 in the stray's place.
class blr_test_stray_snp_data_after_cancel extends blr_test_stray;

  typedef enum int unsigned {
    OTHER_HOME_ID,
    OTHER_CLUSTER
  } stray_kind_e;

  int unsigned rounds;

  task round(stray_kind_e kind);
    line_addr_t        z = line_of(0, 500 + rounds);
    logic [LINE_W-1:0] stray = rand_line();
    int                home_id;
    int unsigned       stray_id;
    int unsigned       stray_cluster;
    longint            t0;
    string             what = $sformatf("stray (%s) ahead of snoop data", kind.name());
    rounds++;

    store(10, z);
    env.wait_quiet();
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b1;
    load(11, z, 0);
    find_snoop(10, z, home_id);
    if (home_id < 0) begin
      env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
      return;
    end

    // Stray first, then the genuine answer behind it
    env.mesh.hold_dati[0] = 1'b1;
    if (kind == OTHER_HOME_ID) begin
      stray_cluster = 10;
      stray_id      = (home_id + 1) % TRACKERS;
    end else begin
      stray_cluster = 0;
      stray_id      = home_id;
    end
    send_snp_data(0, stray_cluster, stray_id, stray);
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
    t0 = tb_cycle;
    while (env.mesh.dati_q[0].size() < 2 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.mesh.dati_q[0].size() == 2,
          $sformatf("%s: %0d DAT flits queued, expected the stray and the answer", what,
                    env.mesh.dati_q[0].size()));
    check(env.mesh.dati_q[0][env.mesh.dati_q[0].size() - 1].f.opcode == DATI_SNP_RESP_DATA &&
          env.mesh.dati_q[0][env.mesh.dati_q[0].size() - 1].f.txn_id == HOME_ID_W'(home_id),
          $sformatf("%s: cluster 10 did not answer home ID %0d with SnpRespData", what, home_id));
    env.mesh.hold_dati[0] = 1'b0;

    // The answer counts, the stray is logged once
    wait_line(11, z);
    check(env.cl[11].last_dbid[z] == HOME_ID_W'(home_id),
          $sformatf("%s: the read completed with home ID %0d, the snoop carried %0d", what,
                    env.cl[11].last_dbid[z], home_id));
    expect_golden(11, z, stray, what);
    expect_state(10, z, ST_S, what);
    expect_state(11, z, ST_S, what);
    wait_dat_credit(what);
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, {16'd1, 8'(stray_id), 4'(ERR_BAD_DAT), 4'b0001}, 32'hFFFF_FFF3);
    expect_one(ERR_BAD_DAT, what);
  endtask

  // Cluster 10's WriteBack of A gives its data to a held snoop, and its
  // cancelled CBWriteData is then queued ahead of its SnpRespData for B
  task cancel_round();
    line_addr_t        a = line_of(0, 520);
    line_addr_t        b = line_of(0, 521);
    logic [LINE_W-1:0] none = '0;
    int                home_a;
    int                home_b;
    longint            t0;
    string             what = "cancelled CBWriteData ahead of snoop data";

    store(10, a);
    store(10, b);
    env.wait_quiet();
    env.cl[10].hold_cb_data = 1'b1;
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b1;
    load(11, a, 0);
    find_snoop(10, a, home_a);
    env.cl[10].evict_line(a);
    env.cycles(8 * cfg.lat + 40);
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
    wait_line(11, a);
    t0 = tb_cycle;
    while (env.cl[10].held_cb.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.cl[10].held_cb.size() == 1 && env.cl[10].held_cb[0].cancel,
          $sformatf("%s: cluster 10 holds %0d CBWriteData, expected one cancelled", what,
                    env.cl[10].held_cb.size()));

    // Cancel first, then the answer for B behind it
    env.mesh.hold_dati[0] = 1'b1;
    env.cl[10].release_cb_data();
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b1;
    load(12, b, 0);
    find_snoop(10, b, home_b);
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
    t0 = tb_cycle;
    while (env.mesh.dati_q[0].size() < 2 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.mesh.dati_q[0].size() == 2 && env.mesh.dati_q[0][0].f.cancel &&
          env.mesh.dati_q[0][1].f.opcode == DATI_SNP_RESP_DATA &&
          env.mesh.dati_q[0][1].f.txn_id == HOME_ID_W'(home_b),
          $sformatf("%s: %0d DAT flits queued, expected the cancel and the answer for home ID %0d", what,
                    env.mesh.dati_q[0].size(), home_b));
    env.mesh.hold_dati[0] = 1'b0;

    // Both complete and nothing is logged
    wait_line(12, b);
    wait_line(10, a);
    expect_golden(11, a, none, what);
    expect_golden(12, b, none, what);
    expect_state(10, b, ST_S, what);
    expect_state(12, b, ST_S, what);
    wait_dat_credit(what);
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, 32'h0, 32'h1);
    expect_error_events(what);
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    round(OTHER_HOME_ID);
    round(OTHER_CLUSTER);
    cancel_round();

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass

// =============================================================================
// Eight stray SnpRespData flits back to back, then expected WriteData
// =============================================================================
// Slice 0's DAT-in port is held shut while eight strays are queued and an I/O
// WriteUnique of a line that no cluster holds gets its DBIDResp. The strays
// take every DAT credit, so the WriteData goes in on the first credit that a
// dropped stray returns. Half the strays carry home IDs of trackers and half
// home IDs above the BI range.
class blr_test_stray_snp_data_burst extends blr_test_stray;

  localparam int unsigned Strays = DAT_IN_SLOTS;

  int unsigned rounds;

  task round();
    line_addr_t        w = line_of(0, 600 + rounds);
    logic [LINE_W-1:0] stray;
    int unsigned       first_id;
    int unsigned       returned = 0;
    longint            t0;
    string             what = $sformatf("round %0d of %0d strays ahead of WriteData", rounds, Strays);
    rounds++;

    env.mesh.hold_dati[0] = 1'b1;
    for (int i = 0; i < Strays; i++) begin
      int unsigned id = (i % 2 == 0) ? urand(0, TRACKERS - 1) : urand(HOME_IDS, 127);
      if (i == 0) first_id = id;
      stray = rand_line();
      send_snp_data(0, i % 4, id, stray);
    end
    void'(env.io.write(w, '1, -1));
    t0 = tb_cycle;
    while (env.mesh.dati_q[0].size() < Strays + 1 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.mesh.dati_q[0].size() == Strays + 1 &&
          env.mesh.dati_q[0][Strays].f.opcode == DATI_WRITE_DATA,
          $sformatf("%s: %0d DAT flits queued, no WriteData behind the strays", what,
                    env.mesh.dati_q[0].size()));

    // One credit back per stray and one for the WriteData
    env.mesh.hold_dati[0] = 1'b0;
    t0 = tb_cycle;
    while (env.io.busy_line.exists(w) && tb_cycle - t0 < 5000) begin
      env.cycles(1);
      if (env.vif[0].dati_crd === 1'b1) returned++;
    end
    check(!env.io.busy_line.exists(w), $sformatf("%s: the WriteUnique did not complete", what));
    t0 = tb_cycle;
    while (env.mesh.crd_dati[0] != DAT_IN_SLOTS && tb_cycle - t0 < 500) begin
      env.cycles(1);
      if (env.vif[0].dati_crd === 1'b1) returned++;
    end
    check(returned == Strays + 1,
          $sformatf("%s: %0d DAT credits returned for %0d flits", what, returned, Strays + 1));
    wait_dat_credit(what);

    // Count, overflow and the first stray's home ID
    env.wait_quiet();
    env.cycles(16);
    env.apb[0].expect_read(ErrStatus, {16'(Strays), 8'(first_id), 4'(ERR_BAD_DAT), 4'b0011},
                           32'hFFFF_FFF3);
    expect_log(ERR_BAD_DAT, Strays, 1'b1, what);
    expect_error_events(what);
    clear_log();
    mark_error_events();

    // The written line reads back from a cluster
    load(rounds % CLUSTERS, w);
    expect_golden(rounds % CLUSTERS, w, stray, what);
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    for (int i = 0; i < 3; i++) round();

    restore_mesh();
    traffic_clean("after the strays");
    env.final_check();
  endtask
endclass

// =============================================================================
// SnpResp and SnpRespData from one cluster for one snoop in one cycle
// =============================================================================
// Cluster 10 holds a clean line and a store of cluster 11 snoops it. Its
// SnpResp is matched in the same cycle by a SnpRespData from cluster 10 for
// the same home ID, carrying the line's golden data, so either answer leaves
// the line correct. The specification places no order between the RSP and DAT
// channels, so whichever answer the slice takes first is counted and the
// other is dropped and logged as ERR_BAD_RSP or ERR_BAD_DAT.
class blr_test_stray_snp_resp_same_cycle extends blr_test_stray;

  int unsigned rounds;
  int unsigned data_dropped;
  int unsigned resp_dropped;

  task round();
    line_addr_t        z = line_of(0, 700 + rounds);
    logic [NODE_W-1:0] n10 = NODE_W'(env.cl[10].node_id);
    dati_flit_t        f;
    int                home_id;
    longint            due;
    longint            t0;
    bit                found = 0;
    bit                together = 0;
    logic [31:0]       status;
    string             what = $sformatf("round %0d, SnpResp and SnpRespData together", rounds);
    rounds++;

    load(10, z);
    env.wait_quiet();
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b1;
    store(11, z, 0);
    find_snoop(10, z, home_id);
    env.mesh.hold_snp_to[env.cl[10].node_id] = 1'b0;
    if (home_id < 0) return;

    // The SnpRespData goes out in the cycle of cluster 10's SnpResp
    t0 = tb_cycle;
    while (!found && tb_cycle - t0 < 2000) begin
      foreach (env.mesh.rspi_q[0][i])
        if (env.mesh.rspi_q[0][i].f.src_id == n10 && env.mesh.rspi_q[0][i].f.txn_id == HOME_ID_W'(home_id)) begin
          found = 1;
          due   = env.mesh.rspi_q[0][i].due;
        end
      if (!found) env.cycles(1);
    end
    check(found, $sformatf("%s: no SnpResp of cluster 10 for home ID %0d", what, home_id));
    if (!found) return;
    f.opcode = DATI_SNP_RESP_DATA;
    f.src_id = n10;
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.cancel = 1'b0;
    f.be     = '1;
    f.poison = '0;
    f.data   = env.sb.get(z).data;
    check(env.mesh.dati_q[0].size() == 0, $sformatf("%s: DAT flits already queued", what));
    env.mesh.dati_q[0].push_back('{due, f});
    injected++;

    // Both must be on the ports in one cycle
    t0 = tb_cycle;
    while (!together && tb_cycle - t0 < 200 && (env.mesh.dati_q[0].size() || env.vif[0].dati_valid === 1'b1)) begin
      env.cycles(1);
      if (env.vif[0].dati_valid === 1'b1 && env.vif[0].dati_flit.txn_id == HOME_ID_W'(home_id))
        for (int l = 0; l < RSP_IN_LANES; l++)
          if (env.vif[0].rspi_valid[l] === 1'b1 && env.vif[0].rspi_flit[l].src_id == n10 &&
              env.vif[0].rspi_flit[l].txn_id == HOME_ID_W'(home_id))
            together = 1;
    end
    check(together, $sformatf("%s: the SnpResp and the SnpRespData reached the slice in different cycles", what));

    // One answer counted: the store completes once with the golden line
    wait_line(11, z);
    check(env.cl[11].last_dbid[z] == HOME_ID_W'(home_id),
          $sformatf("%s: the store completed with home ID %0d, the snoop carried %0d", what,
                    env.cl[11].last_dbid[z], home_id));
    expect_state(10, z, ST_I, what);
    check(env.cl[11].state_of(z) == ST_M, $sformatf("%s: cluster 11 holds the line in %s", what,
                                                    env.cl[11].state_of(z).name()));
    expect_credits_back(what);

    // The other answer logged once with the home ID
    env.cycles(16);
    env.apb[0].read(ErrStatus, status);
    check(status[0] && !status[1] && status[31:16] == 16'd1 && status[15:8] == 8'(home_id),
          $sformatf("%s: log 2 reads %08h, expected one error for home ID %0d", what, status, home_id));
    if (status[7:4] == 4'(ERR_BAD_DAT)) data_dropped++;
    else if (status[7:4] == 4'(ERR_BAD_RSP)) resp_dropped++;
    else tb_error($sformatf("%s: log 2 holds type %0d, expected ERR_BAD_RSP or ERR_BAD_DAT", what, status[7:4]));
    expect_one(err_type_e'(status[7:4]), what);

    // The line reads back golden from another cluster
    load(12, z);
    expect_golden(12, z, '0, what);
  endtask

  virtual task body();
    start();
    traffic_after(20);
    env.wait_quiet();
    clear_log();
    mark_error_events();
    exact_mesh();

    for (int i = 0; i < 4; i++) round();
    $display("NOTE [%0d] %0d rounds dropped the SnpRespData, %0d the SnpResp", tb_cycle, data_dropped,
             resp_dropped);

    restore_mesh();
    traffic_clean("after the answer pairs");
    env.final_check();
  endtask
endclass
