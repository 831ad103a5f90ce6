// =============================================================================
// blr_test_base.svh : test base class and stimulus helpers
// =============================================================================

class blr_test;

  blr_env    env;
  blr_tb_cfg cfg;

  virtual function void configure(blr_tb_cfg cfg);
  endfunction

  virtual task body();
    start();
    env.final_check();
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task start();
    env.cycles(8);
    env.wait_ready();
  endtask

  function void check(bit cond, string msg);
    if (!cond) tb_error(msg);
  endfunction

  // Line n of a region that the hash sends to slice s
  function line_addr_t line_of(int unsigned s, int unsigned n, line_addr_t base = 42'h100000);
    line_addr_t la = base;
    int unsigned k = 0;
    forever begin
      if (cfg.slice_of(la) == s) begin
        if (k == n) return la;
        k++;
      end
      la++;
    end
  endfunction

  // n lines of slice s whose set index is set, by building the tag
  function void lines_in_set(int unsigned s, set_t set, int unsigned n, ref line_addr_t q[$],
                             input int unsigned first_tag = 16'h4000);
    tag_t t = tag_t'(first_tag);
    q.delete();
    while (q.size() < n) begin
      line_addr_t la = addr_of(t, set);
      if (cfg.slice_of(la) == s && set_of(la) == set) q.push_back(la);
      t++;
    end
  endfunction

  // Ends the run when the test has not finished within limit cycles. The
  // environment's watchdog sees only traffic that the agents hold, so a test
  // that waits while the slice holds the work must set its own limit.
  task automatic cycle_limit(longint limit);
    fork
      begin
        env.cycles(int'(limit));
        tb_error($sformatf("test did not finish within %0d cycles", limit));
        env.dump_outstanding();
        $display("TEST FAILED");
        $finish;
      end
    join_none
  endtask

  // The agents going quiet does not show that the slice has written its WBB
  // lines to memory, and no port tells when it has. RETENTION is accepted only
  // by an idle slice, which holds no WBB line and no AXI transfer, so it is
  // asked for until accepted and the slice is then taken back to where it was.
  task wait_slice_done(int unsigned s, string what, int unsigned limit = 20000);
    longint      t0;
    bit          ok = 0;
    int unsigned denied = 0;
    pwr_state_e  from = env.pmu[s].state;
    env.wait_quiet();
    t0 = tb_cycle;
    while (!ok && tb_cycle - t0 < limit) begin
      env.pmu[s].request(PWR_RETENTION, ok);
      if (!ok) begin
        denied++;
        env.cycles(16);
      end
    end
    check(ok, $sformatf("%s: slice %0d was not idle within %0d cycles", what, s, limit));
    if (!ok) return;
    $display("NOTE [%0d] %s: slice %0d accepted RETENTION %0d cycles after the agents went quiet, %0d denials",
             tb_cycle, what, s, tb_cycle - t0, denied);
    env.pmu[s].request(from, ok);
    check(ok, $sformatf("%s: slice %0d refused to leave RETENTION for %s", what, s, from.name()));
    check(!env.mem[s].busy(), $sformatf("%s: slice %0d was idle with a memory transfer outstanding", what, s));
  endtask

  task wait_line(int unsigned c, line_addr_t la, int unsigned limit = 50000);
    longint t0 = tb_cycle;
    while (env.cl[c].by_line.exists(la)) begin
      env.cycles(1);
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("cluster %0d: request for 0x%011h not done in %0d cycles", c, la, limit));
        return;
      end
    end
  endtask

  task access(int unsigned c, line_addr_t la, bit is_store, bit wait_done = 1);
    longint t0 = tb_cycle;
    while (!env.cl[c].access(la, is_store)) begin
      env.cycles(1);
      if (tb_cycle - t0 > 50000) begin
        tb_error($sformatf("cluster %0d: access to 0x%011h never issued", c, la));
        return;
      end
    end
    if (wait_done) wait_line(c, la);
  endtask

  task load(int unsigned c, line_addr_t la, bit wait_done = 1);
    access(c, la, 1'b0, wait_done);
  endtask

  task store(int unsigned c, line_addr_t la, bit wait_done = 1);
    access(c, la, 1'b1, wait_done);
  endtask

  task evict(int unsigned c, line_addr_t la);
    if (env.cl[c].state_of(la) != ST_I && !env.cl[c].by_line.exists(la)) env.cl[c].evict_line(la);
    wait_line(c, la);
  endtask

  task io_write(line_addr_t la, logic [LINE_BYTES-1:0] be, int stash_tgt = -1, bit wait_done = 1,
                logic [GRANULES-1:0] poison = '0);
    void'(env.io.write(la, be, stash_tgt, poison));
    if (wait_done) io_wait(la);
  endtask

  task io_wait(line_addr_t la);
    longint t0 = tb_cycle;
    while (env.io.busy_line.exists(la)) begin
      env.cycles(1);
      if (tb_cycle - t0 > 50000) begin
        tb_error($sformatf("io write to 0x%011h not done", la));
        return;
      end
    end
  endtask

  function void expect_state(int unsigned c, line_addr_t la, line_state_e st, string when);
    if (env.cl[c].state_of(la) != st)
      tb_error($sformatf("%s: cluster %0d holds 0x%011h in %s, expected %s", when, c, la,
                         env.cl[c].state_of(la).name(), st.name()));
  endfunction

  function longint total_completed();
    longint n = env.io.completed;
    for (int c = 0; c < CLUSTERS; c++) n += env.cl[c].completed;
    return n;
  endfunction

  function longint snoops_sent();
    longint n = 0;
    for (int s = 0; s < 4; s++) n += env.mesh.snp_count[s];
    return n;
  endfunction

endclass
