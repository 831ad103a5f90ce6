// =============================================================================
// blr_tests_stash_events.svh : stash event counters and EVT_CTRL
// =============================================================================

// =============================================================================
// Stash rounds on slice 0, read from its port log
// =============================================================================
virtual class blr_test_stash_evt extends blr_test_err_log;

  localparam longint      Limit   = 2000;

  typedef blr_port_log::rspi_rec_t rspi_rec_t;

  blr_port_log ports;
  longint      since;
  int unsigned next_line = 200;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.jitter       = 0;
    cfg.bp_pm        = 0;
    cfg.evict_notice = 1;
  endfunction

  // Slice 0's port log is kept from here to the end of the test
  task begin_test();
    start();
    ports      = env.port_log[0];
    ports.keep = 1'b1;
    clear_log();
    mark_error_events();
  endtask

  function void setup_error(string msg);
    tb_error({"setup: ", msg});
  endfunction

  function line_addr_t fresh_line();
    return line_of(0, next_line++);
  endfunction

  // Home IDs are reused, so the lookups see only the flits of this round
  function void mark_round();
    since = tb_cycle;
  endfunction

  function int snoop_home(int unsigned c, line_addr_t la, snp_op_e op);
    foreach (ports.snp[i])
      if (ports.snp[i].cycle >= since && ports.snp[i].f.tgt_id == NODE_W'(c) && ports.snp[i].f.addr == la
          && ports.snp[i].f.opcode == op)
        return int'(ports.snp[i].f.txn_id);
    return -1;
  endfunction

  task wait_snoop(int unsigned c, line_addr_t la, snp_op_e op, output int home_id);
    longint t0 = tb_cycle;
    home_id = snoop_home(c, la, op);
    while (home_id < 0 && tb_cycle - t0 < Limit) begin
      env.cycles(1);
      home_id = snoop_home(c, la, op);
    end
    if (home_id < 0)
      setup_error($sformatf("no %s to cluster %0d for 0x%011h crossed the SNP port", op.name(), c, la));
  endtask

  // Answers of node src for home ID h at the RSP-in ports, in port order
  function void answers(int unsigned src, int home_id, ref rspi_rec_t q[$]);
    q.delete();
    foreach (ports.rspi[i])
      if (ports.rspi[i].cycle >= since && ports.rspi[i].f.opcode == RSPI_SNP_RESP
          && ports.rspi[i].f.src_id == NODE_W'(src) && int'(ports.rspi[i].f.txn_id) == home_id)
        q.push_back(ports.rspi[i]);
  endfunction

  task wait_answers(int unsigned src, int home_id, int unsigned n, string what, ref rspi_rec_t q[$]);
    longint t0 = tb_cycle;
    answers(src, home_id, q);
    while (q.size() < n && tb_cycle - t0 < Limit) begin
      env.cycles(1);
      answers(src, home_id, q);
    end
    if (q.size() < n)
      setup_error($sformatf("%s: %0d of %0d SnpResps from node %0d for home ID %0d crossed the RSP-in ports",
                            what, q.size(), n, src, home_id));
  endtask

  // A SnpStash held in the mesh, due and waiting for its target
  function bit snoop_waiting(int unsigned c, line_addr_t la);
    foreach (env.mesh.snp_q[0][i])
      if (env.mesh.snp_q[0][i].f.tgt_id == NODE_W'(c) && env.mesh.snp_q[0][i].f.addr == la
          && env.mesh.snp_q[0][i].due <= tb_cycle) return 1;
    return 0;
  endfunction

  task wait_held(int unsigned c, line_addr_t la);
    longint t0 = tb_cycle;
    while (!snoop_waiting(c, la) && tb_cycle - t0 < Limit) env.cycles(1);
    if (!snoop_waiting(c, la))
      setup_error($sformatf("the SnpStash to cluster %0d for 0x%011h is not held in the mesh", c, la));
  endtask

  // Stash answer, as a target or another node would send it
  function void send_answer(int unsigned src, int home_id, bit pull);
    rspi_flit_t f;
    f.opcode = RSPI_SNP_RESP;
    f.src_id = NODE_W'(src);
    f.txn_id = HOME_ID_W'(home_id);
    f.resp   = ST_I;
    f.pull   = pull;
    env.mesh.send_rspi(0, f);
    injected++;
  endfunction

  // Target state for the answer wanted
  // The cluster agent declines when the set of the line is full, and pulls
  // into a free slot otherwise. The filling lines are taken far above the
  // stashed ones, so that no later stash line is held by a cluster.
  task prepare_target(int unsigned c, line_addr_t la, bit pull);
    line_addr_t q[$];
    drop_all(c);
    if (pull) return;
    for (line_addr_t x = la + 42'h40_0000; q.size() < cfg.c_ways; x++)
      if (env.cl[c].cset(x) == env.cl[c].cset(la)) q.push_back(x);
    foreach (q[i]) load(c, q[i]);
  endtask

  task drop_all(int unsigned c);
    line_addr_t q[$];
    foreach (env.cl[c].st[la]) q.push_back(la);
    foreach (q[i]) evict(c, q[i]);
    env.wait_quiet();
  endtask

  task read_events(output logic [31:0] pulls, output logic [31:0] declines);
    env.read_stash_events(0, pulls, declines);
  endtask

  task read_all_events(output logic [31:0] d[16]);
    for (int n = 0; n < 16; n++) env.apb[0].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * n), d[n]);
  endtask

  task expect_events(logic [31:0] pulls, logic [31:0] declines, string what);
    logic [31:0] p;
    logic [31:0] d;
    read_events(p, d);
    check(p == pulls && d == declines,
          $sformatf("%s: EVT_CNT[12] %0d and EVT_CNT[13] %0d, expected %0d and %0d", what, p, d, pulls,
                    declines));
  endtask

  // Unheld StashWrite answered as asked, counted as seen at the ports
  task stash_round(int unsigned c, bit pull, string what);
    line_addr_t  x = fresh_line();
    logic [31:0] p0, d0;
    int          home_id;
    rspi_rec_t   q[$];
    prepare_target(c, x, pull);
    read_events(p0, d0);
    mark_round();
    io_write(x, '1, c);
    wait_snoop(c, x, SNP_STASH, home_id);
    wait_answers(c, home_id, 1, what, q);
    env.wait_quiet();
    if (q.size() == 0) return;
    if (q[0].f.pull != pull)
      setup_error($sformatf("%s: cluster %0d answered pull %0b", what, c, q[0].f.pull));
    expect_events(p0 + 32'(q[0].f.pull), d0 + 32'(!q[0].f.pull), what);
  endtask

endclass

// =============================================================================
// Two SnpStash answers taken in one cycle
// =============================================================================
// Clusters 2 and 5 are the targets of two StashWrites to slice 0. Both
// SnpStash are held in the mesh and released together, and the answers must
// cross the two RSP-in lanes in one cycle. A round whose answers the mesh did
// not align is repeated, at most four times. The rounds give two pulls, two
// declines, and a pull with a decline, and the counters must rise by both.
class blr_test_evt_stash_same_cycle extends blr_test_stash_evt;

  localparam int unsigned Tries = 4;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.stash_events = 1;
  endfunction

  task pair_round(bit pull_a, bit pull_b, string what, output bit aligned);
    int unsigned ca = 2;
    int unsigned cb = 5;
    line_addr_t  xa = fresh_line();
    line_addr_t  xb = fresh_line();
    logic [31:0] p0, d0;
    int          ha, hb;
    rspi_rec_t   qa[$], qb[$];
    int unsigned pulls, declines;

    aligned = 0;
    prepare_target(ca, xa, pull_a);
    prepare_target(cb, xb, pull_b);
    read_events(p0, d0);
    mark_round();

    // Both snoops held, then released in one cycle
    env.mesh.hold_snp_to[ca] = 1'b1;
    env.mesh.hold_snp_to[cb] = 1'b1;
    void'(env.io.write(xa, '1, ca));
    void'(env.io.write(xb, '1, cb));
    io_wait(xa);
    io_wait(xb);
    wait_snoop(ca, xa, SNP_STASH, ha);
    wait_snoop(cb, xb, SNP_STASH, hb);
    wait_held(ca, xa);
    wait_held(cb, xb);
    env.mesh.hold_snp_to[ca] = 1'b0;
    env.mesh.hold_snp_to[cb] = 1'b0;
    if (ha < 0 || hb < 0) return;

    wait_answers(ca, ha, 1, what, qa);
    wait_answers(cb, hb, 1, what, qb);
    env.wait_quiet();
    if (qa.size() == 0 || qb.size() == 0) return;
    if (qa[0].f.pull != pull_a || qb[0].f.pull != pull_b)
      setup_error($sformatf("%s: answers pull %0b and %0b", what, qa[0].f.pull, qb[0].f.pull));

    // Counters against the answers at the ports, aligned or not
    pulls    = int'(qa[0].f.pull) + int'(qb[0].f.pull);
    declines = 2 - pulls;
    expect_events(p0 + pulls, d0 + declines, what);
    aligned = qa[0].cycle == qb[0].cycle && qa[0].lane != qb[0].lane;
    $display("NOTE [%0d] %s: answers in cycles %0d and %0d on lanes %0d and %0d", tb_cycle, what,
             qa[0].cycle, qb[0].cycle, qa[0].lane, qb[0].lane);
  endtask

  task case_round(bit pull_a, bit pull_b, string what);
    bit aligned = 0;
    for (int t = 0; t < Tries && !aligned; t++)
      pair_round(pull_a, pull_b, $sformatf("%s, try %0d", what, t), aligned);
    if (!aligned) setup_error($sformatf("%s: the answers never crossed in one cycle in %0d tries", what, Tries));
  endtask

  virtual task body();
    begin_test();
    case_round(1'b1, 1'b1, "two pulls");
    case_round(1'b0, 1'b0, "two declines");
    case_round(1'b1, 1'b0, "a pull and a decline");
    env.final_check();
  endtask
endclass

// =============================================================================
// Answers that section 11 drops or does not count as stash answers
// =============================================================================
// A pull from cluster 7 for a SnpStash of cluster 3, held in the mesh, is
// dropped and the SnpStash completes with the target's own pull or decline.
// A SnpResp with pull set answering a SnpShared and a SnpUnique is logged and
// taken as an ordinary SnpResp, so neither stash counter moves. A second
// answer for a SnpStash already answered is not expected by its home ID and
// is dropped. A duplicate pull comes while the target's CompAck is held, so
// the home ID is still live, and a duplicate decline comes after the decline.
// Every case logs one ERR_BAD_RSP with its home ID and adds one to EVT_CNT[8].
class blr_test_evt_stash_bad_answers extends blr_test_stash_evt;

  localparam int unsigned Target = 3;
  localparam int unsigned Other  = 7;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.stash_events = 1;
  endfunction

  // Pull from a node that is not the target
  task foreign_pull(bit target_pulls, string what);
    line_addr_t  x = fresh_line();
    logic [31:0] p0, d0;
    int          home_id;
    rspi_rec_t   q[$];

    prepare_target(Target, x, target_pulls);
    read_events(p0, d0);
    mark_round();
    env.mesh.hold_snp_to[Target] = 1'b1;
    io_write(x, '1, Target);
    wait_snoop(Target, x, SNP_STASH, home_id);
    if (home_id >= 0) begin
      send_answer(Other, home_id, 1'b1);
      wait_answers(Other, home_id, 1, what, q);
      env.cycles(32);
      answers(Target, home_id, q);
      if (q.size() != 0) setup_error($sformatf("%s: the target answered while its snoop was held", what));
      expect_events(p0, d0, {what, ", before the target's answer"});
    end
    env.mesh.hold_snp_to[Target] = 1'b0;
    if (home_id < 0) return;

    wait_answers(Target, home_id, 1, what, q);
    env.wait_quiet();
    if (q.size() == 0) return;
    if (q[0].f.pull != target_pulls)
      setup_error($sformatf("%s: the target answered pull %0b", what, q[0].f.pull));
    expect_events(p0 + 32'(q[0].f.pull), d0 + 32'(!q[0].f.pull), what);
    expect_state(Target, x, q[0].f.pull ? ST_E : ST_I, what);
    expect_state(Other, x, ST_I, what);
    expect_home_errors(ERR_BAD_RSP, home_id, 1, what);
  endtask

  // Pull set in the SnpResp of cluster 1 to a snoop for cluster 4's request.
  // The flit is changed in the mesh before it is driven.
  task pull_to_snoop(bit unique_req, string what);
    line_addr_t  x = fresh_line();
    snp_op_e     op = unique_req ? SNP_UNIQUE : SNP_SHARED;
    logic [31:0] p0, d0;
    int          home_id = -1;
    longint      t0;
    rspi_rec_t   q[$];

    load(1, x);
    if (env.cl[1].state_of(x) != ST_E) setup_error($sformatf("%s: cluster 1 was not granted E", what));
    env.wait_quiet();
    read_events(p0, d0);
    mark_round();
    access(4, x, unique_req, 0);
    t0 = tb_cycle;
    while (home_id < 0 && tb_cycle - t0 < Limit) begin
      env.cycles(1);
      foreach (env.mesh.rspi_q[0][i])
        if (home_id < 0 && env.mesh.rspi_q[0][i].f.opcode == RSPI_SNP_RESP
            && env.mesh.rspi_q[0][i].f.src_id == NODE_W'(1)) begin
          env.mesh.rspi_q[0][i].f.pull = 1'b1;
          home_id = int'(env.mesh.rspi_q[0][i].f.txn_id);
        end
    end
    if (home_id < 0) begin
      setup_error($sformatf("%s: no SnpResp of cluster 1 reached the mesh", what));
      return;
    end
    injected++;
    wait_line(4, x);
    env.wait_quiet();

    // The case reached: the snoop and the pulled answer at the ports
    if (snoop_home(1, x, op) != home_id)
      setup_error($sformatf("%s: no %s to cluster 1 for home ID %0d crossed the SNP port", what, op.name(),
                            home_id));
    answers(1, home_id, q);
    if (q.size() != 1 || !q[0].f.pull)
      setup_error($sformatf("%s: %0d SnpResps of cluster 1 for home ID %0d, expected one with pull set",
                            what, q.size(), home_id));

    expect_events(p0, d0, what);
    expect_state(1, x, unique_req ? ST_I : ST_S, what);
    expect_state(4, x, unique_req ? ST_M : ST_S, what);
    expect_home_errors(ERR_BAD_RSP, home_id, 1, what);
  endtask

  function bit ack_seen(int home_id, longint from, longint last);
    foreach (ports.rspi[i])
      if (ports.rspi[i].f.opcode == RSPI_COMP_ACK && int'(ports.rspi[i].f.txn_id) == home_id
          && ports.rspi[i].cycle >= from && ports.rspi[i].cycle <= last) return 1;
    return 0;
  endfunction

  // Second answer for an answered SnpStash
  task duplicate(bit pull, string what);
    line_addr_t  x = fresh_line();
    logic [31:0] p0, d0;
    int          home_id;
    rspi_rec_t   q[$];

    prepare_target(Target, x, pull);
    read_events(p0, d0);
    mark_round();
    env.cl[Target].hold_ack = pull;
    io_write(x, '1, Target);
    wait_snoop(Target, x, SNP_STASH, home_id);
    if (home_id < 0) begin
      env.cl[Target].release_acks();
      return;
    end
    wait_answers(Target, home_id, 1, what, q);
    if (q.size() != 0) begin
      send_answer(Target, home_id, q[0].f.pull);
      wait_answers(Target, home_id, 2, what, q);
    end
    if (pull && q.size() == 2 && ack_seen(home_id, q[0].cycle, q[1].cycle))
      setup_error($sformatf("%s: the CompAck for home ID %0d crossed before the second pull", what, home_id));
    if (pull) begin
      check(env.cl[Target].held_ack.size() <= 1, $sformatf("%s: the target holds %0d CompAcks", what,
                                                            env.cl[Target].held_ack.size()));
      env.cycles(32);
      env.cl[Target].release_acks();
    end
    env.wait_quiet();
    if (q.size() < 2) return;
    if (q[0].f.pull != pull) setup_error($sformatf("%s: the target answered pull %0b", what, q[0].f.pull));
    expect_events(p0 + 32'(q[0].f.pull), d0 + 32'(!q[0].f.pull), what);
    expect_state(Target, x, q[0].f.pull ? ST_E : ST_I, what);
    expect_home_errors(ERR_BAD_RSP, home_id, 1, what);
  endtask

  virtual task body();
    begin_test();
    foreign_pull(1'b1, "pull of cluster 7, the target pulls");
    foreign_pull(1'b0, "pull of cluster 7, the target declines");
    pull_to_snoop(1'b0, "pull set answering a SnpShared");
    pull_to_snoop(1'b1, "pull set answering a SnpUnique");
    duplicate(1'b1, "second pull while the CompAck is held");
    duplicate(1'b0, "second decline");
    env.final_check();
  endtask
endclass

// =============================================================================
// EVT_CTRL freeze and clear
// =============================================================================
// While freeze is set, a pull and a decline cross the ports and no counter
// moves. After freeze is cleared a pull counts again. A clear with both stash
// counters above zero leaves all sixteen at zero, and the next pull and
// decline count from there. The end comparison of section 2.5 is off, because
// the frozen answers are never counted.
//
// A counter event in the cycle of a clear is lost (section 8.3), but the
// specification gives neither the cycle in which a write to EVT_CTRL takes
// effect nor the delay from an answer at the port to its event. The sweep
// therefore releases a held pull at 32 delays around a clear, with
// EVT_CNT[12] at two or more before it, and requires EVT_CNT[12] to read 0 or
// 1 after every clear. It fails a clear that is lost or an event added to the
// old count, and must see both values. It cannot tell a lost event from one
// counted just after the clear.
class blr_test_evt_ctrl_freeze_clear extends blr_test_stash_evt;

  localparam int unsigned Sweep = 32;
  localparam int unsigned Lead  = 24;

  longint clear_cycles[$];

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.stash_events = 0;
  endfunction

  task freeze_round();
    logic [31:0] held[16];
    logic [31:0] now[16];
    logic [31:0] p0, d0;
    int          snoops = ports.snp.size();

    env.apb[0].write(EVT_CTRL_OFFSET, 32'h1);
    env.apb[0].expect_read(EVT_CTRL_OFFSET, 32'h1, 32'h3);
    read_all_events(held);
    stash_round_frozen(3, 1'b1, "pull while frozen");
    stash_round_frozen(6, 1'b0, "decline while frozen");
    if (ports.snp.size() <= snoops) setup_error("no SNP flit crossed the port while frozen");
    read_all_events(now);
    for (int n = 0; n < 16; n++)
      check(now[n] == held[n], $sformatf("EVT_CNT[%0d] moved from %0d to %0d while frozen", n,
                                             held[n], now[n]));

    env.apb[0].write(EVT_CTRL_OFFSET, 32'h0);
    env.apb[0].expect_read(EVT_CTRL_OFFSET, 32'h0, 32'h3);
    read_events(p0, d0);
    check(p0 == held[12] && d0 == held[13], "EVT_CNT[12] or [13] moved when freeze was cleared");
    stash_round(4, 1'b1, "pull after freeze");
  endtask

  // As stash_round, for counters that must not move
  task stash_round_frozen(int unsigned c, bit pull, string what);
    line_addr_t x = fresh_line();
    int         home_id;
    rspi_rec_t  q[$];
    prepare_target(c, x, pull);
    mark_round();
    io_write(x, '1, c);
    wait_snoop(c, x, SNP_STASH, home_id);
    wait_answers(c, home_id, 1, what, q);
    env.wait_quiet();
    if (q.size() != 0 && q[0].f.pull != pull)
      setup_error($sformatf("%s: cluster %0d answered pull %0b", what, c, q[0].f.pull));
  endtask

  task clear_round();
    logic [31:0] p0, d0;
    logic [31:0] all[16];

    // Idle slice, so that no write-back lands after the clear
    wait_slice_done(0, "before the clear");
    read_events(p0, d0);
    if (p0 == 0 || d0 == 0) setup_error($sformatf("EVT_CNT[12] %0d and EVT_CNT[13] %0d before the clear", p0, d0));
    env.apb[0].write(EVT_CTRL_OFFSET, 32'h2);
    env.apb[0].expect_read(EVT_CTRL_OFFSET, 32'h0, 32'h3);
    read_all_events(all);
    for (int n = 0; n < 16; n++)
      check(all[n] == 0, $sformatf("EVT_CNT[%0d] reads %0d after the clear", n, all[n]));
    stash_round(3, 1'b1, "pull after the clear");
    stash_round(6, 1'b0, "decline after the clear");
    expect_events(32'd1, 32'd1, "after the clear");
  endtask

  // Cycles of the EVT_CTRL writes with clear set, from the port log
  function void find_clears();
    clear_cycles.delete();
    foreach (ports.apb_writes[i])
      if (ports.apb_writes[i].addr == EVT_CTRL_OFFSET && ports.apb_writes[i].data[1])
        clear_cycles.push_back(ports.apb_writes[i].cycle);
  endfunction

  // Held pull released d cycles after the clear's write was started
  task sweep_round(int unsigned d, ref int offsets[$], ref bit values[$]);
    line_addr_t  x = fresh_line();
    logic [31:0] p0, d0, p1, d1;
    int          home_id;
    rspi_rec_t   q[$];
    int unsigned clears;
    string       what = $sformatf("sweep %0d", d);

    find_clears();
    clears = clear_cycles.size();

    // Two pulls, so that a kept count shows
    stash_round(8, 1'b1, {what, ", first pull"});
    stash_round(9, 1'b1, {what, ", second pull"});
    read_events(p0, d0);
    if (p0 < 2) setup_error($sformatf("%s: EVT_CNT[12] %0d and EVT_CNT[13] %0d before the clear", what, p0, d0));

    prepare_target(10, x, 1'b1);
    mark_round();
    env.mesh.hold_snp_to[10] = 1'b1;
    io_write(x, '1, 10);
    wait_snoop(10, x, SNP_STASH, home_id);
    wait_held(10, x);
    fork
      begin
        env.cycles(Lead);
        env.apb[0].write(EVT_CTRL_OFFSET, 32'h2);
      end
      begin
        env.cycles(d);
        env.mesh.hold_snp_to[10] = 1'b0;
      end
    join
    env.mesh.hold_snp_to[10] = 1'b0;
    if (home_id < 0) return;
    wait_answers(10, home_id, 1, what, q);
    env.wait_quiet();
    read_events(p1, d1);
    find_clears();
    if (q.size() == 0 || clear_cycles.size() != clears + 1) begin
      setup_error($sformatf("%s: %0d answers and %0d clears at the ports", what, q.size(),
                            clear_cycles.size() - clears));
      return;
    end
    if (!q[0].f.pull) setup_error($sformatf("%s: cluster 10 declined", what));
    check(p1 <= 1 && d1 == 0,
          $sformatf("%s: EVT_CNT[12] %0d and EVT_CNT[13] %0d after a clear with one pull in flight",
                    what, p1, d1));
    offsets.push_back(int'(q[0].cycle - clear_cycles[clears]));
    values.push_back(p1 == 1);
    $display("NOTE [%0d] %s: answer %0d cycles after the clear, EVT_CNT[12] %0d", tb_cycle, what,
             q[0].cycle - clear_cycles[clears], p1);
  endtask

  virtual task body();
    int offsets[$];
    bit values[$];
    int zeros = 0;
    begin_test();

    stash_round(3, 1'b1, "pull before freeze");
    stash_round(6, 1'b0, "decline before freeze");
    freeze_round();
    clear_round();

    for (int unsigned d = 0; d < Sweep; d++) sweep_round(d, offsets, values);
    foreach (values[i]) zeros += !values[i];
    if (zeros == 0 || zeros == values.size())
      setup_error($sformatf("the sweep read EVT_CNT[12] as 0 after %0d of %0d clears, so it did not span the event",
                            zeros, values.size()));
    env.final_check();
  endtask
endclass
