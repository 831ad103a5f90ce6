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
// reset.
class blr_test_evt_stash extends blr_test_random;

  localparam logic [11:0] EvtPulls    = 12'h430;
  localparam logic [11:0] EvtDeclines = 12'h434;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops         = 1200;
    cfg.io_issue_pm = 120;
    cfg.stash_pm    = 600;
  endfunction

  task read_counters(output logic [31:0] pulls[4], output logic [31:0] declines[4]);
    for (int s = 0; s < 4; s++) begin
      env.apb[s].read(EvtPulls, pulls[s]);
      env.apb[s].read(EvtDeclines, declines[s]);
    end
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
    env.apb[0].expect_read(12'h004, 32'h3, 32'h7);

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
    env.check_stash_events("after random traffic");
    $display("stash answers seen: pulls %0d %0d %0d %0d, declines %0d %0d %0d %0d",
             env.stash_pulls[0], env.stash_pulls[1], env.stash_pulls[2], env.stash_pulls[3],
             env.stash_declines[0], env.stash_declines[1], env.stash_declines[2], env.stash_declines[3]);
  endtask
endclass
