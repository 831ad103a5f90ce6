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
// units after the next, so exactly one rising edge sees it low. The mesh
// stops, memories and agents are reset with the slices. An APB read of every
// slice has its setup phase in the first cycle after reset, the registers
// with a reset value are read back in the sweep, the port checks of the
// domain reset test apply, and the traffic then resumes under the scoreboard
// and the home model.
class blr_test_reset_one_edge extends blr_test_reset;

  int unsigned active[6] = '{0, 3, 5, 8, 10, 14};
  blr_io_agent io2;
  longint      low_edges;
  bit          count_edges;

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
    env.reset_hold = 1;
    while (env.vif[0].rst_ni !== 1'b0) @(posedge env.vif[0].clk_i);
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
    join_none

    for (int r = 0; r < 4; r++) begin
      run_ops(urand(150, 450));
      env.cycles(urand(0, 60));
      one_edge_reset(r);
    end
    run_ops(cfg.ops / 4);
    env.final_check();
    $display("one-edge resets %0d, cluster and I/O operations %0d, I/O writes %0d", env.reset_count - 1,
             ops_done(), writes_done());
  endtask
endclass
