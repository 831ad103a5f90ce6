// =============================================================================
// blr_tests_power_maint.svh : maintenance and scrub meeting power and Retry
// =============================================================================

// =============================================================================
// MAINT_CMD written during the flush for OFF runs after the sweep
// =============================================================================
class blr_test_pwr_maint_off_flush extends blr_test_power;

  localparam int unsigned Lines = 512;

  virtual task body();
    bit          ok;
    bit          entering = 0;
    line_addr_t  q[$];
    logic [31:0] cmd;
    logic [31:0] st;
    logic [31:0] irq;
    longint      w0;
    longint      t0;
    longint      cyc;
    int unsigned occ;
    int unsigned rd_before[line_addr_t];
    start();
    for (int i = 0; i < Lines; i++) q.push_back(line_of(0, 6000 + i));
    io_fill(q);
    env.cycles(300);
    wr(0, IRQ_STATUS_OFFSET, 32'h8);

    // Slow memory writes keep the flush running while the command is written
    cfg.wr_lat = 1500;
    w0 = env.mem[0].writes;
    fork
      env.pmu[0].request_checked(PWR_OFF, PMU_ACCEPT, ok, 400000);
      begin
        t0 = tb_cycle;
        while (env.mem[0].writes == w0 && tb_cycle - t0 < 5000) env.cycles(1);
        check(env.mem[0].writes != w0, "the flush for OFF wrote nothing in 5000 cycles");
        env.cycles(200);
        maint_start(0, 4);
        entering = env.vif[0].pmu_accept !== 1'b1 && env.vif[0].pmu_deny !== 1'b1;
        rd(0, MAINT_CMD_OFFSET, cmd);
        check(cmd[31], "MAINT_CMD.busy clear after a command written during the flush for OFF");
      end
    join
    cfg.wr_lat = 30;
    if (!entering) begin
      tb_error("the flush for OFF ended before MAINT_CMD was written, so the case was not made");
      env.final_check();
      return;
    end
    if (!ok) begin
      tb_error("OFF denied with only an APB write during the flush, so the held command was not checked");
      env.final_check();
      return;
    end
    foreach (q[i]) memory_matches(q[i], "after OFF");

    // Held in OFF: busy in both registers, no interrupt
    for (int i = 0; i < 3; i++) begin
      rd(0, MAINT_CMD_OFFSET, cmd);
      rd(0, STATUS_OFFSET, st);
      rd(0, IRQ_STATUS_OFFSET, irq);
      check(cmd[31], "MAINT_CMD.busy clear in OFF with a command written during the flush");
      check(st[4], "STATUS.maint_busy clear in OFF with a command written during the flush");
      check(!irq[3], "IRQ_STATUS[3] set in OFF with a command written during the flush");
      env.cycles(200);
    end

    // After the wake the command runs once the sweep has ended
    w0 = env.mem[0].writes;
    pmu(0, PWR_ON, PMU_ACCEPT, "ON after OFF with a held command", ok);
    t0 = tb_cycle;
    forever begin
      rd(0, STATUS_OFFSET, st);
      rd(0, IRQ_STATUS_OFFSET, irq);
      rd(0, MAINT_CMD_OFFSET, cmd);
      if (irq[3] && !st[0]) begin
        tb_error("the held command ended before the initialization sweep did");
        break;
      end
      if (!cmd[31]) break;
      if (tb_cycle - t0 > 100000) begin
        tb_error("the held command still busy 100000 cycles after the wake");
        break;
      end
      env.cycles(10);
    end
    rd(0, STATUS_OFFSET, st);
    rd(0, IRQ_STATUS_OFFSET, irq);
    check(st[0], "MAINT_CMD.busy clear while STATUS.init_done is clear");
    check(!st[4], "STATUS.maint_busy set after MAINT_CMD.busy cleared");
    check(irq[3], "IRQ_STATUS[3] clear after the wake, so the command written during the flush never ran");
    wr(0, IRQ_STATUS_OFFSET, 32'h8);
    check(env.mem[0].writes == w0, $sformatf("%0d memory writes after the wake, the held flush must find every line invalid",
                                             env.mem[0].writes - w0));
    for (int p = 0; p < 16; p++) begin
      part_occ(0, p, occ);
      if (occ != 0) tb_error($sformatf("PART_OCC[%0d] = %0d after OFF, ON and the held flush", p, occ));
    end

    // The slice works after the held command
    for (int i = 0; i < 16; i++) rd_before[q[i]] = reads(q[i]);
    for (int i = 0; i < 16; i++) load(i % CLUSTERS, q[i]);
    for (int i = 0; i < 16; i++) check(reads(q[i]) == rd_before[q[i]] + 1, "a line hit after OFF and ON");
    maint_start(0, 1, 0, q[0]);
    maint_wait(0, "operation after the held one", cyc);
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// WAYS_REDUCED answered under saturating hits to the ways that stay
// =============================================================================
// Every cluster reads, and the I/O agent writes full lines to, the ways that
// stay in every set, near one REQ flit per cycle, so the four banks together
// have more reads and writes than their shared return path and access slots
// can take and their queues do not empty on their own. Each cluster keeps at
// most four reads outstanding, which with the I/O agent's sixteen stays
// below the trackers of the normal class, so no request is retried. The
// bound is the drain target, 48,000 cycles for 16,384 lines at 2,048 sets,
// scaled by the set count, which covers a drain of fewer lines.
class blr_test_pwr_ways_reduced_hits extends blr_test_power;

  localparam int unsigned DirtySets = 64;
  localparam int unsigned Cap       = 60000;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets      = 4;
    cfg.c_ways      = 2;
    cfg.c_max_out   = 4;
    cfg.io_issue_pm = 400;
    cfg.stash_pm    = 0;
    cfg.partial_pm  = 0;
    cfg.lat         = 8;
    cfg.jitter      = 2;
    cfg.bp_pm       = 0;
    cfg.rd_lat      = 100;
    cfg.wr_lat      = 100;
    cfg.mem_jitter  = 0;
    cfg.ready_pm    = 1000;
    cfg.watchdog    = 100000;
  endfunction

  virtual task body();
    bit          ok;
    line_addr_t  stay[$];
    line_addr_t  drain[$];
    line_addr_t  reads_pool[$];
    line_addr_t  writes_pool[$];
    line_addr_t  q[$];
    longint      t_req;
    longint      t_ans = -1;
    longint      dato0;
    longint      bound = longint'(48000) * SETS / 2048;
    int unsigned occ;
    start();

    // Ways 0 to 7 of every set hold the hot lines, and ways 8 to 15 of every
    // fourth set hold dirty lines for the drain
    for (int x = 0; x < SETS; x++) begin
      lines_in_set(0, set_t'(x), WAYS, q);
      for (int i = 0; i < WAYS / 2; i++) stay.push_back(q[i]);
      if (x % 4 == 1 && x / 4 < DirtySets) for (int i = WAYS / 2; i < WAYS; i++) drain.push_back(q[i]);
    end
    io_fill(stay);
    io_fill(drain);
    part_occ(0, 1, occ);
    check(occ == stay.size() + drain.size(), $sformatf("PART_OCC[1] = %0d after the fill, expected %0d", occ,
                                                     stay.size() + drain.size()));
    foreach (stay[i]) if (i % 8 == 5) writes_pool.push_back(stay[i]); else reads_pool.push_back(stay[i]);
    env.cycles(300);

    // Saturating reads and writes, then WAYS_REDUCED gating groups 2 and 3
    for (int c = 0; c < CLUSTERS; c++) begin
      env.cl[c].pool = reads_pool;
      env.cl[c].mode = blr_cluster::MODE_READS;
    end
    env.io.pool   = writes_pool;
    env.io.active = 1;
    env.cycles(1000);
    wr(0, PWR_CFG_OFFSET, 32'h0000_400C);
    dato0 = env.mesh.dato_count[0];
    t_req = tb_cycle;
    fork
      env.pmu[0].request_checked(PWR_WAYS_REDUCED, PMU_ACCEPT, ok, 400000);
      begin
        while (env.vif[0].pmu_accept !== 1'b1 && env.vif[0].pmu_deny !== 1'b1 && tb_cycle - t_req < Cap)
          env.cycles(1);
        if (env.vif[0].pmu_accept === 1'b1 || env.vif[0].pmu_deny === 1'b1) t_ans = tb_cycle;
        $display("RESULT ways_reduced_hit_rate %0.3f over %0d cycles", real'(env.mesh.dato_count[0] - dato0) /
                 real'(tb_cycle - t_req), tb_cycle - t_req);

        // Traffic stops at the cap so that the answer can still come
        for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_IDLE;
        env.io.active = 0;
      end
    join
    env.wait_quiet();

    if (t_ans < 0) $display("RESULT ways_reduced_answer_cycles more than %0d bound %0d", Cap, bound);
    else $display("RESULT ways_reduced_answer_cycles %0d bound %0d", t_ans - t_req, bound);
    check(ok, "WAYS_REDUCED denied with no maintenance operation running");
    check(t_ans >= 0 && t_ans - t_req <= bound,
          $sformatf("WAYS_REDUCED answered %0s cycles after the request under saturating hits, bound %0d",
                    t_ans < 0 ? $sformatf("more than %0d", Cap) : $sformatf("%0d", t_ans - t_req), bound));
    foreach (drain[i]) memory_matches(drain[i], "after the drain");
    part_occ(0, 1, occ);
    check(occ == stay.size(), $sformatf("PART_OCC[1] = %0d after the drain, expected %0d", occ, stay.size()));
    pmu(0, PWR_ON, PMU_ACCEPT, "ON after the drain", ok);
    env.final_check();
  endtask
endclass

// =============================================================================
// Full flush by MAINT_CMD: memory and BIs complete at done
// =============================================================================
// Dirty lines in the LLC and in the clusters, clean shared lines, and slow
// memory writes. At the cycle irq_o rises for the operation, memory must hold
// the latest value of every line of the slice and no cluster may hold one.
class blr_test_maint_flush_done_mem extends blr_test_power;

  line_addr_t lines[$];
  longint     t_irq = -1;
  int unsigned stale;
  int unsigned held;
  int unsigned snoops_in_flight;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets = 64;
    cfg.c_ways = 4;
  endfunction

  // Memory and cluster state at the cycle of the interrupt
  function void sample_done(int unsigned s);
    stale = 0;
    held  = 0;
    snoops_in_flight = 0;
    foreach (lines[i]) begin
      blr_scoreboard::gold_t g = env.sb.get(lines[i]);
      if (!g.unknown && env.mem[s].peek(lines[i]) !== g.data) begin
        if (stale < 8) $display("  line 0x%011h not in memory at done", lines[i]);
        stale++;
      end
      for (int c = 0; c < CLUSTERS; c++) if (env.cl[c].state_of(lines[i]) != ST_I) held++;
    end
    snoops_in_flight = env.mesh.snp_stop[s].size() + env.mesh.snp_q[s].size() + env.mesh.rspi_q[s].size()
                       + env.mesh.dati_q[s].size();
  endfunction

  virtual task body();
    line_addr_t  llc[$];
    line_addr_t  dirty[$];
    line_addr_t  shared[$];
    logic [31:0] d;
    longint      w0;
    longint      cyc;
    int unsigned s = 0;
    start();
    for (int i = 0; i < 256; i++) llc.push_back(line_of(s, 7000 + i));
    for (int i = 0; i < 96; i++) dirty.push_back(line_of(s, 7400 + i));
    for (int i = 0; i < 64; i++) shared.push_back(line_of(s, 7600 + i));
    io_fill(llc);
    foreach (dirty[i]) store(i % CLUSTERS, dirty[i], 0);
    env.wait_quiet();
    foreach (shared[i]) begin
      load(i % CLUSTERS, shared[i], 0);
      load((i + 5) % CLUSTERS, shared[i], 0);
    end
    env.wait_quiet();
    foreach (llc[i]) lines.push_back(llc[i]);
    foreach (dirty[i]) lines.push_back(dirty[i]);
    foreach (shared[i]) lines.push_back(shared[i]);
    env.cycles(300);

    // Full flush with slow memory writes, done taken from irq_o
    cfg.wr_lat = 800;
    wr(s, IRQ_STATUS_OFFSET, 32'hFF);
    wr(s, IRQ_ENABLE_OFFSET, 32'h8);
    w0 = env.mem[s].writes;
    maint_start(s, 4);
    fork
      begin
        longint t0 = tb_cycle;
        forever begin
          @(posedge env.vif[s].clk_i);
          #8;
          if (env.vif[s].irq === 1'b1) break;
          if (tb_cycle - t0 > 200000) break;
        end
        if (env.vif[s].irq === 1'b1) begin
          t_irq = tb_cycle;
          sample_done(s);
        end
      end
    join
    if (t_irq < 0) tb_error("no interrupt for the full flush in 200000 cycles");
    else begin
      $display("RESULT flush_done cycle %0d writes %0d lines_not_in_memory %0d lines_held %0d snoops_in_flight %0d",
               t_irq, env.mem[s].writes - w0, stale, held, snoops_in_flight);
      check(stale == 0, $sformatf("%0d lines of the slice not in memory when the full flush was done", stale));
      check(held == 0, $sformatf("%0d cluster copies of the slice's lines left when the full flush was done", held));
      check(snoops_in_flight == 0, $sformatf("%0d snoops or snoop answers of the flush still in the mesh at done",
                                             snoops_in_flight));
    end
    maint_wait(s, "full flush", cyc, 1);
    wr(s, IRQ_ENABLE_OFFSET, 32'h0);
    cfg.wr_lat = 30;
    env.wait_quiet();
    env.final_check();
  endtask
endclass

// =============================================================================
// Scrub pass held on the pick through OFF
// =============================================================================
// The scrub runs at its shortest interval while OFF is entered and left
// several times. After each wake no tag or SF error may be logged, and the
// data array may not be read before the sweep ends, because the sweep
// touches only the tag and SF arrays and no request is admitted before it.
class blr_test_scrub_off_pending extends blr_test_scrub_base;

  localparam int unsigned Rounds = 8;

  virtual task body();
    bit          ok;
    line_addr_t  q[$];
    longint      t_on;
    longint      t_done;
    int unsigned early_reads = 0;
    int unsigned rounds_done = 0;
    logic [31:0] d;
    start();
    for (int i = 0; i < 128; i++) q.push_back(line_of(0, 8000 + 3 * i));
    for (int k = 0; k < 3; k++) kit.clear_log(0, k);
    kit.scrub_on(0, 1);

    for (int r = 0; r < Rounds; r++) begin
      io_fill(q);
      env.cycles(urand(100, 1500));
      env.pmu[0].request(PWR_OFF, ok);
      if (!ok) begin
        $display("round %0d: OFF denied, a scrub repair or traffic was live", r);
        continue;
      end
      env.cycles(urand(20, 400));
      data_read_log.delete();
      data_read_log_on = 1;
      t_on = tb_cycle;
      pmu(0, PWR_ON, PMU_ACCEPT, "ON after OFF with the scrub on", ok);
      wait_init_done(0);
      t_done = tb_cycle;
      data_read_log_on = 0;
      rounds_done++;

      // STATUS is polled, so reads up to the poll that saw init_done count
      foreach (data_read_log[i])
        if (data_read_log[i].slice == 0 && data_read_log[i].cycle < t_done - 8) begin
          if (early_reads < 4)
            $display("  round %0d: data read of set %0d way %0d at cycle %0d, %0d after the wake request", r,
                     data_read_log[i].set, data_read_log[i].way, data_read_log[i].cycle,
                     data_read_log[i].cycle - t_on);
          early_reads++;
        end
      for (int k = 0; k < 2; k++) begin
        rd(0, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * k), d);
        if (d[0]) begin
          tb_error($sformatf("round %0d: log %0d holds error type %0d after the wake from OFF", r, k, d[7:4]));
          kit.clear_log(0, k);
        end
      end
    end
    $display("RESULT scrub_off_rounds %0d of %0d, data reads before the sweep ended %0d", rounds_done, Rounds,
             early_reads);
    check(rounds_done != 0, "OFF was never accepted, so no round ran");
    check(early_reads == 0, $sformatf("%0d data-array reads before the sweep ended", early_reads));
    kit.scrub_off(0);
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// Retry storm with scrub repairs
// =============================================================================
// Trackers run out on the storm slice while the scrub runs at its shortest
// interval over lines with flipped bits, so repairs are allocated while
// credits are owed. Every RetryAck must be followed by one PCrdGrant, every
// resend accepted, and no tracker held for a resend may be taken.
class blr_test_scrub_retry_storm extends blr_test_scrub_random;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops          = 3000;
    cfg.rerr_pm      = 0;
    cfg.berr_pm      = 0;
    cfg.evict_notice = 1;
    interval         = 1;
    storm_rd_lat     = 1500;
  endfunction

  // One flip every 2 to 12 cycles into a granule of a line of the storm slice,
  // under the same rules as in scrub_random, so that repairs are allocated
  // often while credits are owed. Evict notices keep the eviction class busy,
  // whose grants leave no tracker to spare.
  task automatic inject();
    while (injecting) begin
      line_addr_t  la = hot[urand(0, hot.size() - 1)];
      int unsigned s  = cfg.slice_of(la);
      set_t        set = set_of(la);
      int          w;
      env.cycles(urand(2, 12));
      if (!injecting) break;
      arrays_read(env, s, set);
      w = llc_way_of(s, la);
      if (w >= 0) begin
        int unsigned key = key_of(s, set, w);
        int unsigned g   = urand(0, GRANULES - 1);
        if (!flipped.exists(key)) flipped[key] = '0;
        for (int k = 0; k < GRANULES && flipped[key][g]; k++) g = (g + 1) % GRANULES;
        if (!flipped[key][g]) begin
          kit.flip(kit.data_ram(s, set, w), kit.data_row(set, w), GRAN_CW * g + urand(0, GRAN_CW - 1));
          flipped[key][g] = 1'b1;
          flips++;
        end
      end
    end
  endtask

  // Flips go to lines of the storm slice only
  virtual task body();
    longint      acks = 0;
    longint      grants = 0;
    longint      ce = 0;
    longint      over = 0;
    longint      checked = 0;
    line_addr_t  keep[$];
    start();
    make_pool();
    kit = new(env);
    foreach (hot[i]) if (cfg.slice_of(hot[i]) == storm_slice) keep.push_back(hot[i]);
    foreach (storm[i]) if (cfg.slice_of(storm[i]) == storm_slice) keep.push_back(storm[i]);
    for (int s = 0; s < cfg.slices; s++) begin
      for (int k = 0; k < 3; k++) kit.clear_log(s, k);
      kit.scrub_on(s, interval);
    end
    held_check_on = 1;
    traffic(cfg.ops / 4);
    hot = keep;
    injecting = 1;
    fork
      inject();
    join_none
    storm_traffic(cfg.ops / 2);
    injecting = 0;
    traffic(cfg.ops / 4);
    env.stop_traffic();
    held_check_on = 0;

    for (int c = 0; c < CLUSTERS; c++) begin
      acks   += env.cl[c].retry_acks;
      grants += env.cl[c].pcrd_grants;
      for (int s = 0; s < 4; s++)
        for (int k = 0; k < 2; k++)
          if (env.cl[c].retry_q[s][k].size() != 0 || env.cl[c].pcrd[s][k] != 0)
            tb_error($sformatf("cluster %0d slice %0d class %0d: %0d requests wait for a grant, %0d grants unused",
                               c, s, k, env.cl[c].retry_q[s][k].size(), env.cl[c].pcrd[s][k]));
    end
    acks   += env.io.retry_acks;
    grants += env.io.pcrd_grants;
    for (int s = 0; s < cfg.slices; s++) begin
      blr_scrub_kit::log_t l;
      kit.read_log(s, 0, l);
      ce += l.count;
      over    += held_over[s];
      checked += held_checked[s];
      if (held_over[s] != 0)
        tb_error($sformatf("slice %0d: more trackers held for resends than free in %0d cycles, first at cycle %0d",
                           s, held_over[s], held_first_over[s]));
      kit.scrub_off(s);
    end
    $display("RESULT retry_storm retry_ack %0d pcrd_grant %0d flips %0d ce_logged %0d held_over %0d of %0d cycles",
             acks, grants, flips, ce, over, checked);
    check(acks != 0, "no RetryAck, so the storm did not exhaust the trackers");
    check(acks == grants, $sformatf("%0d RetryAcks and %0d PCrdGrants", acks, grants));
    check(flips != 0 && ce != 0, "no corrected error logged, so no scrub repair met the storm");
    check(checked != 0, "the held-tracker check counted no cycle (no stage probe bound)");
    env.final_check();
  endtask
endclass
