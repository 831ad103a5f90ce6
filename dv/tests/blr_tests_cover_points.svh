// =============================================================================
// blr_tests_cover_points.svh : WBB, drain and DAT-in corner cases
// =============================================================================

// =============================================================================
// SF victim whose LLC copy was just evicted dirty
// =============================================================================
// A read of X in set S by cluster 1, whose partition may allocate only in way
// 0, evicts the dirty line V there while cluster 0 holds V in M, and takes
// the last free SF way. A read of Z sent in the same cycle finds the SF set
// full and makes V the SF victim, so the BI of V sends the cluster's data
// through the WBB entry that the LLC victim reserved. Hits to other sets of
// the bank are sent first to delay the victim's array read behind the BI's
// snoop data, and the round repeats with the reads sent 0 to 7 cycles later.
class blr_test_victim_after_bi extends blr_test_power;

  localparam int unsigned QLines = 14;

  int unsigned Rounds = 32;
  int unsigned Loaders = 12;

  line_addr_t loaders[4][$];

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets    = 64;
    cfg.c_ways    = 8;
    cfg.c_max_out = 16;
    cfg.lat       = 2;
    cfg.jitter    = 0;
    cfg.bp_pm     = 0;
  endfunction

  // Lines of bank 1 in other sets, resident in the LLC and held by no cluster
  task prepare_loaders(int unsigned s);
    line_addr_t q[$];
    for (int j = 0; j < Loaders; j++) begin
      lines_in_set(s, set_t'(129 + 4 * j), 1, q, 16'h6000);
      loaders[s].push_back(q[0]);
      load(2 + j % 12, q[0]);
      env.cl[2 + j % 12].evict_line(q[0]);
      wait_line(2 + j % 12, q[0]);
    end
  endtask

  virtual task body();
    line_addr_t q[$];
    line_addr_t v;
    line_addr_t x;
    line_addr_t z;
    int unsigned gap;
    void'($value$plusargs("rounds=%d", Rounds));
    void'($value$plusargs("loaders=%d", Loaders));
    start();
    for (int s = 0; s < 4; s++) begin
      wr(s, PART_MASK_OFFSET + 12'(PART_MASK_STRIDE * 1), 32'h0000_0001);
      prepare_loaders(s);
    end

    for (int r = 0; r < Rounds; r++) begin
      int unsigned s = r % 4;
      lines_in_set(s, set_t'(5 + 8 * (r / 4)), QLines + 3, q, 16'h4000);
      v = q[0];
      x = q[QLines + 1];
      z = q[QLines + 2];

      // V first in way 0 of both the LLC and the SF, dirty and held M
      store(0, v);
      env.cl[0].evict_line(v);
      wait_line(0, v);
      store(0, v);
      for (int i = 1; i <= QLines; i++) load(1 + i, q[i]);
      env.wait_quiet();
      expect_state(0, v, ST_M, "V before the round");

      // Hits queued in bank 1, then the eviction of V and the SF eviction
      gap = r % 8;
      foreach (loaders[s][j]) load(2 + j % 12, loaders[s][j], 0);
      env.cycles(gap);
      load(1, x, 0);
      load(15, z, 0);
      wait_line(1, x);
      wait_line(15, z);
      foreach (loaders[s][j]) begin
        wait_line(2 + j % 12, loaders[s][j]);
        env.cl[2 + j % 12].evict_line(loaders[s][j]);
        wait_line(2 + j % 12, loaders[s][j]);
      end
      env.wait_quiet();

      // V left cluster 0 through the BI and its newest data reached memory
      expect_state(0, v, ST_I, "SF victim holder after the BI");
      check(writes(v) >= 1, $sformatf("round %0d: no memory write of the SF victim", r));
      memory_matches(v, $sformatf("round %0d, SF victim after its BI", r));
      load(3, v);
    end
    for (int s = 0; s < 4; s++) wr(s, PART_MASK_OFFSET + 12'(PART_MASK_STRIDE * 1), 32'h0000_FFFF);
    env.final_check();
  endtask
endclass

// =============================================================================
// Way drain of a dirty line whose older data waits in the WBB
// =============================================================================
// With memory writes held, the dirty line Y is evicted from way 12 to the
// WBB, read back into way 12 from its entry and written back dirty by its
// cluster. Draining group 3 then reads Y while its entry still holds the
// older data, so the drain's write must join that entry and memory must end
// with the newest data.
class blr_test_drain_wbb_line extends blr_test_power;

  localparam int unsigned Slice = 2;
  localparam int unsigned AwFill = 6;
  localparam int unsigned Lines = 4;
  localparam int unsigned Settle = 300;
  localparam int unsigned AcceptLimit = 50000;
  localparam longint      TestLimit = 100000;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets = 64;
    cfg.c_ways = 8;
  endfunction

  virtual task body();
    line_addr_t q[$];
    line_addr_t y[$];
    line_addr_t x[$];
    line_addr_t other[$];
    logic [LINE_W-1:0] older[$];
    int unsigned reads_before;
    bit ok;
    start();
    cycle_limit(TestLimit);

    // Partition 0 allocates only in way 12
    wr(Slice, PART_MASK_OFFSET, 32'h0000_1000);
    for (int i = 0; i < Lines; i++) begin
      lines_in_set(Slice, set_t'(40 + 16 * i), 2, q, 16'h5000);
      y.push_back(q[0]);
      x.push_back(q[1]);
      store(0, y[i]);
      env.cl[0].evict_line(y[i]);
      wait_line(0, y[i]);
    end
    env.wait_quiet();

    // Write-backs of other lines fill the memory port's AW queue
    env.mem[Slice].hold_aw = 1;
    wr(Slice, CTRL_OFFSET, 32'h2);
    for (int k = 0; k < AwFill; k++) begin
      other.push_back(line_of(Slice, 2000 + k));
      store(4 + k, other[k]);
      env.cl[4 + k].evict_line(other[k]);
    end
    env.cycles(Settle);
    wr(Slice, CTRL_OFFSET, 32'h3);

    // Each Y is evicted to the WBB by a miss on X and read back into way 12
    // from its entry, then written back dirty
    for (int i = 0; i < Lines; i++) begin
      older.push_back(env.sb.get(y[i]).data);
      load(0, x[i]);
      env.cycles(Settle / 10);
      reads_before = reads(y[i]);
      store(0, y[i]);
      check(reads(y[i]) == reads_before, $sformatf("line %0d was read from memory, not from its WBB entry", i));
      env.cl[0].evict_line(y[i]);
      wait_line(0, y[i]);
    end
    env.cycles(Settle);
    check(env.mem[Slice].hold_aw && writes_in_flight(Slice) == 0,
          "a memory write left the slice while writes were held");
    foreach (y[i])
      check(env.sb.get(y[i]).data !== older[i], $sformatf("line %0d was not written again", i));

    // Drain group 3, then release the memory writes
    env.wait_quiet(AcceptLimit);
    wr(Slice, PWR_CFG_OFFSET, 32'h0000_4008);

    // A bare wait fork would also wait for the environment's cycle loop and
    // the AXI watcher, which never end, so both branches are joined here.
    fork
      begin
        env.cycles(Settle * 4);
        env.mem[Slice].hold_aw = 0;
      end
      env.pmu[Slice].request_checked(PWR_WAYS_REDUCED, PMU_ACCEPT, ok, AcceptLimit);
    join
    check(ok, "WAYS_REDUCED denied, so the drain of the dirty lines was not run");
    env.wait_quiet();
    foreach (y[i]) begin
      check(writes(y[i]) >= 1, $sformatf("line %0d: no memory write after the drain", i));
      memory_matches(y[i], $sformatf("line %0d after the drain", i));
    end
    foreach (other[k]) memory_matches(other[k], $sformatf("write-back %0d after the drain", k));

    env.pmu[Slice].request_checked(PWR_ON, PMU_ACCEPT, ok);
    check(ok, "ON after WAYS_REDUCED denied");
    wr(Slice, PART_MASK_OFFSET, 32'h0000_FFFF);
    wr(Slice, PWR_CFG_OFFSET, 32'h0000_400C);
    foreach (y[i]) load(5, y[i]);
    env.final_check();
  endtask
endclass

// =============================================================================
// Burst of snoop data into a busy data buffer
// =============================================================================
// Reads of lines that cluster 0 holds in M send their snoop data to the
// mesh, which holds it while misses of other lines wait on memory. The snoop
// data is released when the first memory data returns, together with reads
// that hit in the LLC, so the data buffer fills from memory and the array
// while the DAT-in channel delivers a flit in every cycle.
class blr_test_dat_burst extends blr_test_power;

  localparam int unsigned Slice = 1;
  localparam int unsigned MissLatency = 400;
  localparam int unsigned ReturnLimit = 5000;

  int unsigned Rounds = 6;
  int unsigned Snooped = 32;
  int unsigned Misses = 32;
  int unsigned Hits = 32;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets     = 64;
    cfg.c_ways     = 8;
    cfg.c_max_out  = 16;
    cfg.bp_pm      = 0;
    cfg.jitter     = 0;
    cfg.mem_jitter = 0;
    cfg.ready_pm   = 1000;
  endfunction

  virtual task body();
    line_addr_t held[$];
    line_addr_t miss[$];
    line_addr_t hit[$];
    longint     t0;
    int unsigned keep;
    void'($value$plusargs("rounds=%d", Rounds));
    void'($value$plusargs("snooped=%d", Snooped));
    void'($value$plusargs("hits=%d", Hits));
    start();
    for (int r = 0; r < Rounds; r++) begin
      held.delete();
      miss.delete();
      hit.delete();
      for (int i = 0; i < Snooped; i++) begin
        held.push_back(line_of(Slice, 3000 + 100 * r + i));
        store(0, held[i]);
      end
      for (int i = 0; i < Hits; i++) begin
        hit.push_back(line_of(Slice, 9000 + 100 * r + i));
        load(8 + i % 8, hit[i]);
        env.cl[8 + i % 8].evict_line(hit[i]);
        wait_line(8 + i % 8, hit[i]);
      end
      env.wait_quiet();

      // Misses that return together, then the snooped reads with their data
      // held in the mesh
      // The memory takes its latency when it accepts the read address, so
      // the long latency stays set until every miss has been accepted
      keep = cfg.rd_lat;
      cfg.rd_lat = MissLatency;
      for (int i = 0; i < Misses; i++) begin
        miss.push_back(line_of(Slice, 6000 + 100 * r + i));
        load(8 + i % 8, miss[i], 0);
      end
      env.mesh.hold_dati[Slice] = 1;
      for (int i = 0; i < Snooped; i++) load(1 + i % 7, held[i], 0);
      t0 = tb_cycle;
      while (env.mem[Slice].rd_pend.size() < Misses && tb_cycle - t0 < ReturnLimit) env.cycles(1);
      cfg.rd_lat = keep;
      check(env.mem[Slice].rd_pend.size() >= Misses,
            $sformatf("round %0d: only %0d memory reads outstanding", r, env.mem[Slice].rd_pend.size()));

      // Release the snoop data with the first memory data
      while (env.mem[Slice].rd_pend.size() >= Misses && tb_cycle - t0 < ReturnLimit) env.cycles(1);
      check(env.mem[Slice].rd_pend.size() < Misses, $sformatf("round %0d: no memory data returned", r));
      check(env.mesh.dati_q[Slice].size() >= DAT_IN_SLOTS,
            $sformatf("round %0d: only %0d snoop data flits held", r, env.mesh.dati_q[Slice].size()));
      env.cycles(r % 3);
      env.mesh.hold_dati[Slice] = 0;
      foreach (hit[i]) load(8 + i % 8, hit[i], 0);

      foreach (held[i]) wait_line(1 + i % 7, held[i]);
      foreach (miss[i]) wait_line(8 + i % 8, miss[i]);
      foreach (hit[i]) wait_line(8 + i % 8, hit[i]);
      env.wait_quiet();
      foreach (held[i]) expect_state(0, held[i], ST_S, "M holder after a ReadShared");

      // Room in cluster 0 for the next round's lines
      foreach (held[i]) evict(0, held[i]);
    end
    env.final_check();
  endtask
endclass
