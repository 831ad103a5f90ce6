// =============================================================================
// blr_tests_perf.svh : hit and miss throughput against the targets
// =============================================================================

class blr_test_perf extends blr_test;

  int unsigned window = 4000;

  // Cluster caches are 256 KiB at full size, scaled with the set count
  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_ways     = 8;
    cfg.c_sets     = SETS / 4;
    cfg.c_max_out  = 32;
    cfg.lat        = 8;
    cfg.jitter     = 2;
    cfg.bp_pm      = 0;
    cfg.rd_lat     = 100;
    cfg.wr_lat     = 100;
    cfg.mem_jitter = 0;
    cfg.ready_pm   = 1000;
    cfg.watchdog   = 50000;
    void'($value$plusargs("window=%d", window));
  endfunction

  function void report(string name, real target, bit is_target);
    real    rate[4];
    real    worst = 1.0e9;
    longint mem_reads = 0;
    for (int s = 0; s < 4; s++) begin
      longint lo = 64'h7FFF_FFFF_FFFF_FFFF;
      longint hi = 0;
      rate[s] = real'(env.mesh.dato_count[s]) / window;
      if (rate[s] < worst) worst = rate[s];
      for (int b = 0; b < BANKS; b++) begin
        if (env.mesh.bank_reads[s][b] < lo) lo = env.mesh.bank_reads[s][b];
        if (env.mesh.bank_reads[s][b] > hi) hi = env.mesh.bank_reads[s][b];
      end
      $display("RESULT %s_slice%0d %0.3f target %0.2f", name, s, rate[s], target);
      $display("RESULT bank_balance_slice%0d %0.3f (min/max reads per bank)", s,
               hi == 0 ? 0.0 : real'(lo) / real'(hi));
    end
    $display("RESULT %s_per_slice %0.3f target %0.2f sets %0d window %0d evict_notice %0d hash %0d",
             name, worst, target, SETS, window, cfg.evict_notice, cfg.hash_mode);
    if (is_target && !cfg.evict_notice && worst < target)
      tb_error($sformatf("%s %0.3f per cycle per slice is below the target %0.2f", name, worst, target));
    if (cfg.evict_notice) $display("figure only: clusters send Evict for clean lines");
  endfunction

endclass

// Every line resident, random reads from 16 clusters
class blr_test_hit_rate extends blr_test_perf;
  int unsigned per_set = 12;

  virtual task body();
    line_addr_t ws[$];
    line_addr_t q[$];
    int unsigned next = 0;
    longint      reads0[4];
    start();
    void'($value$plusargs("per_set=%d", per_set));
    for (int s = 0; s < 4; s++)
      for (int x = 0; x < SETS; x++) begin
        lines_in_set(s, set_t'(x), per_set, q);
        foreach (q[i]) ws.push_back(q[i]);
      end

    // Warm the LLC with one read of every line
    while (next < ws.size()) begin
      for (int c = 0; c < CLUSTERS && next < ws.size(); c++)
        if (env.cl[c].access(ws[next], 1'b0)) next++;
      env.cycles(1);
    end
    env.wait_quiet();

    for (int c = 0; c < CLUSTERS; c++) begin
      env.cl[c].pool = ws;
      env.cl[c].mode = blr_cluster::MODE_READS;
    end
    env.cycles(1000);
    env.mesh.clear_counts();
    for (int s = 0; s < 4; s++) reads0[s] = env.mem[s].reads;
    env.cycles(window);
    report("hit_rate", 0.85, 1);
    for (int s = 0; s < 4; s++)
      $display("RESULT memory_reads_in_window_slice%0d %0d (0 when every line is resident)", s,
               env.mem[s].reads - reads0[s]);
    env.final_check(0);
  endtask
endclass

// Streaming read misses with a 100-cycle memory and a full snoop filter
class blr_test_miss_rate extends blr_test_perf;
  virtual task body();
    longint reads;
    longint retries0 = 0;
    longint retries1 = 0;
    start();
    for (int c = 0; c < CLUSTERS; c++) begin
      env.cl[c].stream_next = 42'h40_0000 + line_addr_t'(c) * 42'h10_0000;
      env.cl[c].mode        = blr_cluster::MODE_STREAM;
    end

    // Steady state: every SF set has been filled once over
    do begin
      env.cycles(500);
      reads = 0;
      for (int s = 0; s < 4; s++) reads += env.mem[s].reads;
    end while (reads < 4 * SETS * WAYS * 5 / 4);
    env.mesh.clear_counts();
    for (int c = 0; c < CLUSTERS; c++) retries0 += env.cl[c].retry_acks;
    env.cycles(window);
    report("miss_lines", 0.5, 1);
    for (int c = 0; c < CLUSTERS; c++) retries1 += env.cl[c].retry_acks;
    for (int s = 0; s < 4; s++)
      $display("RESULT snoops_per_cycle_slice%0d %0.3f", s, real'(env.mesh.snp_count[s]) / window);
    $display("RESULT retry_acks_in_window %0d", retries1 - retries0);
    env.final_check(0);
  endtask
endclass
