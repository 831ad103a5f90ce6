// =============================================================================
// blr_tests_perf.svh : hit and miss throughput against the targets
// =============================================================================

// =============================================================================
// Stage counters, filled by blr_perf_probe and blr_perf_entry_probe
// =============================================================================
localparam int PC_CYCLE       = 0;
localparam int PC_PICK        = 1;
localparam int PC_PASS        = 2;
localparam int PC_REPLAY      = 3;
localparam int PC_ALLOC       = 4;
localparam int PC_ALLOC_WAIT  = 5;
localparam int PC_REQ         = 6;
localparam int PC_DATO        = 7;
localparam int PC_DAT_HDR     = 8;
localparam int PC_DAT_WAIT    = 9;
localparam int PC_RSP_WAIT    = 10;
localparam int PC_BANK_CMD    = 11;
localparam int PC_TRK_OCC     = 12;
localparam int PC_MEM_RD_BUSY = 13;
localparam int PC_ZERO_REQ    = 14;
localparam int PC_ZERO_RSPI0  = 15;
localparam int PC_ZERO_RSPI1  = 16;
localparam int PC_ZERO_DATI   = 17;
localparam int PC_ZERO_SNP    = 18;
localparam int PC_ZERO_RSP    = 19;
localparam int PC_ZERO_DATO   = 20;
localparam int PC_TRK_WAIT    = 21;
localparam int PC_NO_ADMIT    = 22;
localparam int PC_OWED        = 23;
localparam int PC_HELD        = 24;
localparam int PC_RETRY       = 25;
localparam int PC_GRANT       = 26;
localparam int PC_SNPO        = 27;
localparam int PC_RSPO        = 28;
localparam int PC_BI_BUSY     = 29;
localparam int PC_KINDS       = 30;

bit     perf_on = 1'b0;
longint perf_cnt[4][PC_KINDS];

// Cycles in which more trackers were held for resends than were free, and
// the cycles checked, counted while held_check_on is set
bit     held_check_on = 1'b0;
longint held_over[4];
longint held_checked[4];
longint held_first_over[4] = '{-1, -1, -1, -1};
longint perf_replay[4][8];
longint perf_bank_q[4][BANKS];
longint perf_state[4][16];

// Tracker life by phase, added when a tracker retires inside the window
localparam int PL_RETIRED   = 0;
localparam int PL_LIFE      = 1;
localparam int PL_MISSES    = 2;
localparam int PL_TO_PASS   = 3;
localparam int PL_TO_AR     = 4;
localparam int PL_TO_LAST_R = 5;
localparam int PL_TO_DATA   = 6;
localparam int PL_TO_ACK    = 7;
localparam int PL_TO_FREE   = 8;
localparam int PL_MISS_LIFE = 9;
localparam int PL_KINDS     = 10;

longint perf_life[4][PL_KINDS];
longint perf_ar_at[4][TRACKERS];
longint perf_r_at[4][TRACKERS];

// PCrdGrant to resend, and REQ-in flits by kind
localparam int PH_GRANTS     = 0;
localparam int PH_ARRIVE_SUM = 1;
localparam int PH_ARRIVE_N   = 2;
localparam int PH_ALLOC_SUM  = 3;
localparam int PH_ALLOC_N    = 4;
localparam int PH_REQ_NEW    = 5;
localparam int PH_REQ_RESEND = 6;
localparam int PH_KINDS      = 7;

longint perf_hold[4][PH_KINDS];

function automatic void perf_life_add(int s, longint alloc_at, longint pass_at, longint ar_at,
                                      longint r_at, longint data_at, longint ack_at,
                                      longint free_at);
  perf_life[s][PL_RETIRED]++;
  perf_life[s][PL_LIFE] += free_at - alloc_at;

  // Read misses only: every stamp present and in order
  if (pass_at >= alloc_at && ar_at >= pass_at && r_at >= ar_at && data_at >= r_at &&
      ack_at >= data_at) begin
    perf_life[s][PL_MISSES]++;
    perf_life[s][PL_TO_PASS]   += pass_at - alloc_at;
    perf_life[s][PL_TO_AR]     += ar_at - pass_at;
    perf_life[s][PL_TO_LAST_R] += r_at - ar_at;
    perf_life[s][PL_TO_DATA]   += data_at - r_at;
    perf_life[s][PL_TO_ACK]    += ack_at - data_at;
    perf_life[s][PL_TO_FREE]   += free_at - ack_at;
    perf_life[s][PL_MISS_LIFE] += free_at - alloc_at;
  end
endfunction

function automatic void perf_clear();
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < PC_KINDS; k++) perf_cnt[s][k] = 0;
    for (int k = 0; k < 8; k++) perf_replay[s][k] = 0;
    for (int k = 0; k < BANKS; k++) perf_bank_q[s][k] = 0;
    for (int k = 0; k < 16; k++) perf_state[s][k] = 0;
    for (int k = 0; k < PL_KINDS; k++) perf_life[s][k] = 0;
    for (int k = 0; k < PH_KINDS; k++) perf_hold[s][k] = 0;
  end
endfunction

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
    // Mesh-stop slots per outbound channel, for figures beyond the target run
    void'($value$plusargs("out_slots=%d", cfg.out_slots));
  endfunction

  // Counting starts and stops with the measurement window
  task measure();
    perf_clear();
    perf_on = 1'b1;
    env.cycles(window);
    perf_on = 1'b0;
  endtask

  function real mean(longint sum, longint count);
    return count == 0 ? 0.0 : real'(sum) / count;
  endfunction

  // Tracker life by phase and the Retry traffic, per slice. A miss test must
  // retire read misses in its window, or the phases cannot be given.
  function void report_life(bit misses);
    for (int s = 0; s < 4; s++) begin
      longint n;
      real    cycles;
      n = perf_life[s][PL_MISSES];
      cycles = real'(perf_cnt[s][PC_CYCLE]);
      if (misses && n == 0)
        tb_error($sformatf("no read miss of slice %0d retired in the window", s));
      $display("RESULT tracker_life_slice%0d retired %0d life %0.1f read_misses %0d miss_life %0.1f",
               s, perf_life[s][PL_RETIRED], mean(perf_life[s][PL_LIFE], perf_life[s][PL_RETIRED]),
               n, mean(perf_life[s][PL_MISS_LIFE], n));
      $display("RESULT miss_phases_slice%0d alloc_to_pass %0.1f pass_to_ar %0.1f ar_to_last_r %0.1f last_r_to_comp_data %0.1f comp_data_to_comp_ack %0.1f comp_ack_to_free %0.1f",
               s, mean(perf_life[s][PL_TO_PASS], n), mean(perf_life[s][PL_TO_AR], n),
               mean(perf_life[s][PL_TO_LAST_R], n), mean(perf_life[s][PL_TO_DATA], n),
               mean(perf_life[s][PL_TO_ACK], n), mean(perf_life[s][PL_TO_FREE], n));
      $display("RESULT retry_traffic_slice%0d req_in %0.3f req_new %0.3f req_resend %0.3f retry_ack %0.3f pcrd_grant %0.3f grant_to_resend_arrive %0.1f grant_to_resend_alloc %0.1f resends_matched %0d",
               s, frac(s, PC_REQ), real'(perf_hold[s][PH_REQ_NEW]) / cycles,
               real'(perf_hold[s][PH_REQ_RESEND]) / cycles, frac(s, PC_RETRY), frac(s, PC_GRANT),
               mean(perf_hold[s][PH_ARRIVE_SUM], perf_hold[s][PH_ARRIVE_N]),
               mean(perf_hold[s][PH_ALLOC_SUM], perf_hold[s][PH_ALLOC_N]),
               perf_hold[s][PH_ALLOC_N]);
    end
  endfunction

  function real frac(int s, int k);
    return perf_cnt[s][PC_CYCLE] == 0 ? 0.0 : real'(perf_cnt[s][k]) / perf_cnt[s][PC_CYCLE];
  endfunction

  // Per-slice stage use over the window, to name the stage that limits
  function void report_stages();
    string states[16] = '{"free", "alloc", "pre", "sleep", "pass", "gather", "respond",
                          "stash_snp", "stash_wait", "stash_data", "done", "bi_wait", "bi_snp",
                          "s13", "s14", "s15"};
    string causes[8] = '{"none", "bank_q", "snp_q", "mem_rd", "wbb", "bi", "tracker",
                         "set_busy"};
    for (int s = 0; s < 4; s++) begin
      string line;
      if (perf_cnt[s][PC_CYCLE] == 0) begin
        tb_error($sformatf("stage counters of slice %0d saw no cycle", s));
        continue;
      end
      $display("RESULT stage_slice%0d cycles %0d pick %0.3f pass %0.3f replay %0.3f alloc %0.3f alloc_stall %0.3f req_flit %0.3f dat_flit %0.3f",
               s, perf_cnt[s][PC_CYCLE], frac(s, PC_PICK), frac(s, PC_PASS), frac(s, PC_REPLAY),
               frac(s, PC_ALLOC), frac(s, PC_ALLOC_WAIT), frac(s, PC_REQ), frac(s, PC_DATO));
      $display("RESULT stage_slice%0d comp_data_hdr %0.3f comp_data_stall %0.3f trk_rsp_stall %0.3f bank_read_cmd %0.3f",
               s, frac(s, PC_DAT_HDR), frac(s, PC_DAT_WAIT), frac(s, PC_RSP_WAIT),
               frac(s, PC_BANK_CMD));
      $display("RESULT occupancy_slice%0d trackers %0.1f mem_reads %0.1f bank_q %0.2f %0.2f %0.2f %0.2f",
               s, frac(s, PC_TRK_OCC), frac(s, PC_MEM_RD_BUSY),
               real'(perf_bank_q[s][0]) / perf_cnt[s][PC_CYCLE],
               real'(perf_bank_q[s][1]) / perf_cnt[s][PC_CYCLE],
               real'(perf_bank_q[s][2]) / perf_cnt[s][PC_CYCLE],
               real'(perf_bank_q[s][3]) / perf_cnt[s][PC_CYCLE]);
      $display("RESULT credit_zero_slice%0d in req_new %0.3f rsp0 %0.3f rsp1 %0.3f dat %0.3f out snp %0.3f rsp %0.3f dat %0.3f",
               s, frac(s, PC_ZERO_REQ), frac(s, PC_ZERO_RSPI0), frac(s, PC_ZERO_RSPI1),
               frac(s, PC_ZERO_DATI), frac(s, PC_ZERO_SNP), frac(s, PC_ZERO_RSP),
               frac(s, PC_ZERO_DATO));
      $display("RESULT admission_slice%0d trk_wait %0.3f normal_closed %0.3f owed %0.3f held %0.1f retry_ack %0.3f pcrd_grant %0.3f snp_flit %0.3f rsp_flit %0.3f bi_entries %0.1f",
               s, frac(s, PC_TRK_WAIT), frac(s, PC_NO_ADMIT), frac(s, PC_OWED), frac(s, PC_HELD),
               frac(s, PC_RETRY), frac(s, PC_GRANT), frac(s, PC_SNPO), frac(s, PC_RSPO),
               frac(s, PC_BI_BUSY));
      line = "";
      for (int k = 0; k < 13; k++)
        if (perf_state[s][k] != 0)
          line = {line, $sformatf(" %s %0.1f", states[k],
                                  real'(perf_state[s][k]) / perf_cnt[s][PC_CYCLE])};
      $display("RESULT tracker_states_slice%0d%s", s, line);
      line = "";
      for (int k = 0; k < 8; k++)
        if (perf_replay[s][k] != 0)
          line = {line, $sformatf(" %s %0.3f", causes[k],
                                  real'(perf_replay[s][k]) / perf_cnt[s][PC_CYCLE])};
      $display("RESULT replay_causes_slice%0d%s", s, line == "" ? " none" : line);
    end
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
    measure();
    report_stages();
    report_life(0);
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
    measure();
    report_stages();
    report_life(1);
    report("miss_lines", 0.5, 1);
    for (int c = 0; c < CLUSTERS; c++) retries1 += env.cl[c].retry_acks;
    for (int s = 0; s < 4; s++)
      $display("RESULT snoops_per_cycle_slice%0d %0.3f", s, real'(env.mesh.snp_count[s]) / window);
    $display("RESULT retry_acks_in_window %0d", retries1 - retries0);
    env.final_check(0);
  endtask
endclass
