// =============================================================================
// blr_tests_events_reset.svh : stash event counters and one-edge reset
// =============================================================================

// =============================================================================
// EVT_CNT[12] and EVT_CNT[13] against the SnpStash answers at the ports
// =============================================================================
// An I/O StashWrite of a line that no cluster holds is pulled by cluster 3.
// A second one, to another such line, is declined by cluster 6, whose cache
// set for that line is full. Around each, every slice's two counters are read
// while the agents are quiet and must rise by the pulls and declines that
// crossed its RSP-in ports. Random traffic with more StashWrites follows, and
// at its end the counters of every slice must equal every answer seen since
// reset, with at least one pull and one decline in all.
class blr_test_evt_stash extends blr_test_random;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops                = 1200;
    cfg.io_issue_pm        = 120;
    cfg.stash_pm           = 600;
    cfg.stash_both_answers = 1;
  endfunction

  task read_counters(output logic [31:0] pulls[4], output logic [31:0] declines[4]);
    for (int s = 0; s < 4; s++) env.read_stash_events(s, pulls[s], declines[s]);
  endtask

  task stash_round(string what, int unsigned s, line_addr_t la, int unsigned target, bit expect_pull);
    logic [31:0] pulls0[4];
    logic [31:0] declines0[4];
    logic [31:0] pulls1[4];
    logic [31:0] declines1[4];
    longint      seen_sent[4];
    longint      seen_pulls[4];
    longint      seen_declines[4];

    // Fresh line
    for (int c = 0; c < CLUSTERS; c++) expect_state(c, la, ST_I, {what, ", before the StashWrite"});

    env.wait_quiet();
    read_counters(pulls0, declines0);
    for (int n = 0; n < 4; n++) begin
      seen_sent[n]     = env.stash_sent[n];
      seen_pulls[n]    = env.stash_pulls[n];
      seen_declines[n] = env.stash_declines[n];
    end

    io_write(la, '1, target);
    env.wait_quiet();
    env.cycles(32);
    read_counters(pulls1, declines1);

    // The stimulus gave the answer asked for
    for (int n = 0; n < 4; n++) begin
      seen_sent[n]     = env.stash_sent[n] - seen_sent[n];
      seen_pulls[n]    = env.stash_pulls[n] - seen_pulls[n];
      seen_declines[n] = env.stash_declines[n] - seen_declines[n];
    end
    check(seen_sent[s] == 1 && seen_pulls[s] == longint'(expect_pull) && seen_declines[s] == longint'(!expect_pull),
          $sformatf("%s: slice %0d sent %0d SnpStash, answered by %0d pulls and %0d declines",
                    what, s, seen_sent[s], seen_pulls[s], seen_declines[s]));
    expect_state(target, la, expect_pull ? ST_E : ST_I, what);

    // Each slice's counters rose by what its ports saw
    for (int n = 0; n < 4; n++) begin
      $display("%s: slice %0d EVT_CNT[12] %0d to %0d, %0d pulls; EVT_CNT[13] %0d to %0d, %0d declines",
               what, n, pulls0[n], pulls1[n], seen_pulls[n], declines0[n], declines1[n], seen_declines[n]);
      check(pulls1[n] - pulls0[n] == 32'(seen_pulls[n]),
            $sformatf("%s: slice %0d EVT_CNT[12] rose by %0d, %0d pulls crossed its RSP-in ports",
                      what, n, pulls1[n] - pulls0[n], seen_pulls[n]));
      check(declines1[n] - declines0[n] == 32'(seen_declines[n]),
            $sformatf("%s: slice %0d EVT_CNT[13] rose by %0d, %0d declines crossed its RSP-in ports",
                      what, n, declines1[n] - declines0[n], seen_declines[n]));
    end
  endtask

  virtual task body();
    line_addr_t y;
    line_addr_t q[$];
    start();
    env.apb[0].expect_read(CTRL_OFFSET, 32'h3, 32'h7);

    // Pull by cluster 3
    stash_round("pull", 0, line_of(0, 70), 3, 1);

    // Decline by cluster 6, whose set for the line is full
    y = line_of(0, 71);
    for (line_addr_t x = y + 1; q.size() < cfg.c_ways; x++)
      if (env.cl[6].cset(x) == env.cl[6].cset(y)) q.push_back(x);
    foreach (q[i]) load(6, q[i]);
    stash_round("decline", 0, y, 6, 0);

    // Random traffic, then every answer since reset
    make_pool();
    traffic(cfg.ops);
    env.final_check();
    $display("stash answers seen: pulls %0d %0d %0d %0d, declines %0d %0d %0d %0d",
             env.stash_pulls[0], env.stash_pulls[1], env.stash_pulls[2], env.stash_pulls[3],
             env.stash_declines[0], env.stash_declines[1], env.stash_declines[2], env.stash_declines[3]);
  endtask
endclass

// =============================================================================
// Reset held low across exactly one rising edge, in mid-traffic
// =============================================================================
// Six clusters and two I/O nodes send random traffic. Four times, at a
// different point each time, rst_ni falls 2 units after an edge and rises 2
// units after the next, so exactly one rising edge sees it low. The fall is
// taken only in a cycle in which the port monitor below holds a request
// accepted on REQ in and not yet answered, a snoop not yet answered, or a
// data flit is in the mesh, and a fall that finds none of them fails. The
// mesh stops, memories and agents are reset with the slices. An APB read of
// every slice has its setup phase in the first cycle after reset, the
// registers with a reset value are read back in the sweep, the port checks
// of the domain reset test apply, and the traffic then resumes under the
// scoreboard and the home model.
class blr_test_reset_one_edge extends blr_test_reset;

  int unsigned active[6] = '{0, 3, 5, 8, 10, 14};
  blr_io_agent io2;
  longint      low_edges;
  bit          count_edges;

  // Open requests and snoops at the ports, by slice, node and ID
  bit          req_open[int unsigned];
  bit          snp_open[int unsigned];
  int unsigned live_falls;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops = 2000;
  endfunction

  function longint writes_done();
    return env.io.writes_done + io2.writes_done;
  endfunction

  function longint ops_done();
    longint n = writes_done();
    foreach (active[i]) n += env.cl[active[i]].completed;
    return n;
  endfunction

  task run_ops(longint ops);
    longint target = ops_done() + ops;
    longint t0 = tb_cycle;
    foreach (active[i]) env.cl[active[i]].mode = blr_cluster::MODE_RANDOM;
    env.io.active = 1;
    io2.active    = 1;
    while (ops_done() < target) begin
      env.cycles(10);
      if (tb_cycle - t0 > 200000) begin
        tb_error($sformatf("%0d of %0d operations done in 200000 cycles", ops_done() - target + ops, ops));
        return;
      end
    end
  endtask

  // Rising edges that see rst_ni low. The driver changes rst_ni 2 units after
  // an edge, so the value at the edge is that of the cycle before.
  task edge_monitor();
    forever begin
      @(posedge env.vif[0].clk_i);
      if (count_edges && env.vif[0].rst_ni === 1'b0) low_edges++;
    end
  endtask

  // ===========================================================================
  // Traffic in flight at the fall of rst_ni
  // ===========================================================================
  function int unsigned port_key(int unsigned s, int unsigned node, int unsigned id);
    return s * 65536 + node * 256 + id;
  endfunction

  // A request is open from REQ in until the first RSP out other than
  // PCrdGrant, or DAT out, that echoes its TxnID to its node. A snoop is open
  // from SNP out until its target's SnpResp or SnpRespData with its home ID.
  // Answers are taken before new flits of the same cycle. A stash CompData
  // that matches an open request closes it early, which only undercounts.
  task flight_monitor();
    forever begin
      @(posedge env.vif[0].clk_i);
      #8;
      for (int s = 0; s < cfg.slices; s++) begin
        virtual blr_slice_if v = env.vif[s];
        if (v.rst_ni !== 1'b1) continue;

        // Answers
        if (v.rsp_valid === 1'b1 && v.rsp_flit.opcode != RSP_PCRD_GRANT)
          req_open.delete(port_key(s, v.rsp_flit.tgt_id, v.rsp_flit.txn_id));
        if (v.dato_valid === 1'b1) req_open.delete(port_key(s, v.dato_flit.tgt_id, v.dato_flit.txn_id));
        for (int l = 0; l < RSP_IN_LANES; l++)
          if (v.rspi_valid[l] === 1'b1 && v.rspi_flit[l].opcode == RSPI_SNP_RESP)
            snp_open.delete(port_key(s, v.rspi_flit[l].src_id, v.rspi_flit[l].txn_id));
        if (v.dati_valid === 1'b1 && v.dati_flit.opcode == DATI_SNP_RESP_DATA)
          snp_open.delete(port_key(s, v.dati_flit.src_id, v.dati_flit.txn_id));

        // New requests and snoops
        if (v.req_valid === 1'b1) req_open[port_key(s, v.req_flit.src_id, v.req_flit.txn_id)] = 1'b1;
        if (v.snp_valid === 1'b1) snp_open[port_key(s, v.snp_flit.tgt_id, v.snp_flit.txn_id)] = 1'b1;
      end
    end
  endtask

  function int unsigned data_in_mesh();
    int unsigned n = 0;
    for (int s = 0; s < cfg.slices; s++)
      n += env.mesh.dati_q[s].size() + env.mesh.dato_stop[s].size() + env.mesh.dato_q[s].size();
    return n;
  endfunction

  function int unsigned agent_outstanding();
    int unsigned n = env.io.outstanding() + io2.outstanding();
    foreach (active[i]) n += env.cl[active[i]].outstanding();
    return n;
  endfunction

  // Each cycle is looked at 1 unit after its edge, before the driver phase
  // at 2 units, where the reset falls and the agents and the mesh are
  // cleared. The monitor last sampled 8 units after the previous edge, so
  // the counts are those of the fall. A fall in another cycle than the one
  // counted fails.
  task fall_in_traffic(string what, int unsigned limit = 5000);
    int unsigned reqs;
    int unsigned snoops;
    int unsigned data;
    int unsigned agents;
    longint      t0 = tb_cycle;
    longint      cycle;
    realtime     looked;

    forever begin
      #1;
      reqs   = req_open.size();
      snoops = snp_open.size();
      data   = data_in_mesh();
      agents = agent_outstanding();
      if (reqs + snoops + data > 0 || tb_cycle - t0 >= limit) break;
      @(posedge env.vif[0].clk_i);
    end
    cycle  = tb_cycle + 1;
    looked = $realtime;

    // An open request at the ports is outstanding at its requester too
    foreach (req_open[k]) begin
      blr_requester requester;
      int unsigned  node = (k / 256) % 256;
      if (!$cast(requester, env.mesh.nodes[node]) || !requester.by_txn.exists(k % 256))
        tb_error($sformatf("%s: slice %0d holds txn %0d of node %0d open, which its requester does not", what,
                           k / 65536, k % 256, node));
    end

    env.reset_hold = 1;
    @(negedge env.vif[0].rst_ni);
    check($realtime - looked == 1.0 && tb_cycle == cycle,
          $sformatf("%s: rst_ni fell at %0t in cycle %0d, the traffic was counted at %0t for cycle %0d", what,
                    $realtime, tb_cycle, looked, cycle));

    // Reset forgets every open request and snoop
    req_open.delete();
    snp_open.delete();

    $display("NOTE [%0d] %s: rst_ni falls with %0d requests accepted and unanswered, %0d snoops unanswered, %0d data flits in the mesh, %0d agent transactions outstanding",
             tb_cycle, what, reqs, snoops, data, agents);
    if (reqs + snoops + data > 0) live_falls++;
    else tb_error($sformatf("%s: no request, snoop or data flit in flight when rst_ni fell, %0d cycles into the wait for traffic",
                            what, tb_cycle - t0));
  endtask

  task one_edge_reset(int unsigned r);
    string what = $sformatf("one-edge reset %0d", r);
    longint resets0 = env.reset_count;

    // The port monitor takes its first sample in the next cycle, before the
    // pulse, which lasts one cycle
    watch_ports = 1;
    fork
      port_monitor();
    join_none
    env.cycles(1);
    low_edges   = 0;
    count_edges = 1;
    fall_in_traffic(what);
    while (env.vif[0].rst_ni !== 1'b1) @(posedge env.vif[0].clk_i);
    $display("NOTE [%0d] %s: rst_ni back high, %0d clusters and I/O nodes reset", tb_cycle, what,
             CLUSTERS + 2);

    // This edge is the first after rst_ni rose, so the first transfer of each
    // slice has its setup phase in the first cycle after reset
    fork
      after_reset(0, 1'b0, what);
      after_reset(1, 1'b1, what);
      after_reset(2, 1'b0, what);
      after_reset(3, 1'b1, what);
    join
    count_edges = 0;
    check(low_edges == 1, $sformatf("%s: %0d rising edges saw rst_ni low, expected one", what, low_edges));
    check(env.reset_count == resets0 + 1, $sformatf("%s: the domain was reset %0d times", what,
                                                    env.reset_count - resets0));

    env.wait_ready();
    env.cycles(40);
    watch_ports = 0;
    for (int s = 0; s < 4; s++) begin
      check_credit_order(s, what);
      $display("%s: slice %0d first credit in cycle %0d, first request in cycle %0d", what, s,
               first_credit[s], first_req[s]);
    end
    env.cycles(2);
  endtask

  virtual task body();
    line_addr_t even[$];
    line_addr_t odd[$];
    start();
    make_pool();

    // Two I/O nodes on disjoint halves of the pool, so that each keeps its
    // one write per line
    io2 = env.add_io(cfg.io_node + 2);
    foreach (hot[i]) if (i % 2) odd.push_back(hot[i]); else even.push_back(hot[i]);
    env.io.pool = even;
    io2.pool    = odd;
    fork
      edge_monitor();
      flight_monitor();
    join_none

    for (int r = 0; r < 4; r++) begin
      run_ops(urand(150, 450));
      env.cycles(urand(0, 60));
      one_edge_reset(r);
    end
    run_ops(cfg.ops / 4);
    env.final_check();
    check(live_falls == 4, $sformatf("%0d of 4 one-edge resets fell with traffic in flight", live_falls));
    $display("one-edge resets %0d, %0d with traffic in flight, cluster and I/O operations %0d, I/O writes %0d",
             env.reset_count - 1, live_falls, ops_done(), writes_done());
  endtask
endclass
