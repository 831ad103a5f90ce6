// =============================================================================
// blr_tests_power.svh : power states, way drain and energy targets
// =============================================================================

// =============================================================================
// Shared helpers of the power, maintenance and ECC tests
// =============================================================================
class blr_test_power extends blr_test;

  // AXI traffic per line, all slices
  int unsigned reads_of[line_addr_t];
  int unsigned writes_of[line_addr_t];
  longint      writes_in_flight_max[4];
  bit          watching;

  task start();
    super.start();
    if (!watching) begin
      watching = 1;
      fork
        watch_axi();
      join_none
    end
  endtask

  task automatic watch_axi();
    forever begin
      @(posedge env.vif[0].clk_i);
      #8;
      for (int s = 0; s < cfg.slices; s++) begin
        virtual blr_slice_if v = env.vif[s];
        longint n;
        if (v.rst_ni !== 1'b1) continue;
        if (v.arvalid === 1'b1 && v.arready === 1'b1) reads_of[v.araddr[PA_W-1:OFFSET_W]]++;
        if (v.awvalid === 1'b1 && v.awready === 1'b1) writes_of[v.awaddr[PA_W-1:OFFSET_W]]++;
        n = writes_in_flight(s);
        if (n > writes_in_flight_max[s]) writes_in_flight_max[s] = n;
      end
    end
  endtask

  // Write addresses accepted and not yet answered by B
  function longint writes_in_flight(int unsigned s);
    return env.mem[s].aw_q.size() + env.mem[s].wr_pend.size() + (env.mem[s].b_active ? 1 : 0);
  endfunction

  function int unsigned reads(line_addr_t la);
    return reads_of.exists(la) ? reads_of[la] : 0;
  endfunction

  function int unsigned writes(line_addr_t la);
    return writes_of.exists(la) ? writes_of[la] : 0;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  task automatic rd(int unsigned s, logic [11:0] addr, output logic [31:0] data);
    env.apb[s].read(addr, data);
  endtask

  task automatic wr(int unsigned s, logic [11:0] addr, logic [31:0] data);
    env.apb[s].write(addr, data);
  endtask

  task automatic evt(int unsigned s, int unsigned n, output longint value);
    logic [31:0] d;
    rd(s, EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * n), d);
    value = d;
  endtask

  task automatic part_occ(int unsigned s, int unsigned p, output int unsigned occ);
    logic [31:0] d;
    rd(s, PART_OCC_OFFSET + 12'(PART_OCC_STRIDE * p), d);
    occ = d[16:0];
  endtask

  task automatic expect_power(int unsigned s, pwr_state_e st, string when);
    logic [31:0] d;
    rd(s, STATUS_OFFSET, d);
    if (d[3:2] != 2'(st))
      tb_error($sformatf("slice %0d %s: STATUS.power_state %0d, expected %s", s, when, d[3:2], st.name()));
  endtask

  task automatic wait_init_done(int unsigned s, int unsigned limit = 50000);
    logic [31:0] d;
    longint      t0 = tb_cycle;
    do begin
      rd(s, STATUS_OFFSET, d);
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("slice %0d: STATUS.init_done not set in %0d cycles", s, limit));
        return;
      end
    end while (!d[0]);
  endtask

  // One request with the expected answer. An accepted change of state must
  // show in STATUS.power_state and set IRQ_STATUS[4].
  task automatic pmu(int unsigned s, pwr_state_e to, pmu_pred_e want, string when, output bit ok);
    logic [31:0] d;
    pwr_state_e  from = env.pmu[s].state;
    pmu_pred_e   table_pred = env.pmu[s].predict(to, COND_UNKNOWN, COND_UNKNOWN);
    if (table_pred != PMU_FREE && want != PMU_FREE && table_pred != want)
      tb_error($sformatf("pmu %0d: test and agent table disagree on %s to %s", s, from.name(), to.name()));
    wr(s, IRQ_STATUS_OFFSET, 32'h10);
    env.pmu[s].request_checked(to, want, ok);
    if (want != PMU_FREE && ok != (want == PMU_ACCEPT))
      $display("  (%s, slice %0d)", when, s);
    if (ok && from != to) begin
      expect_power(s, to, when);
      rd(s, IRQ_STATUS_OFFSET, d);
      if (!d[4]) tb_error($sformatf("slice %0d %s: IRQ_STATUS[4] clear after an accepted change", s, when));
      wr(s, IRQ_STATUS_OFFSET, 32'h10);
    end else if (!ok) expect_power(s, from, when);
  endtask

  // ===========================================================================
  // Maintenance
  // ===========================================================================
  task automatic maint_start(int unsigned s, int unsigned op, int unsigned part = 0,
                             line_addr_t la = '0, int unsigned set = 0, int unsigned way = 0);
    wr(s, IRQ_STATUS_OFFSET, 32'h8);
    wr(s, MAINT_ADDR_LO_OFFSET, la[31:0]);
    wr(s, MAINT_ADDR_HI_OFFSET, {4'(way), 12'(set), 6'b0, la[41:32]});
    wr(s, MAINT_CMD_OFFSET, {19'b0, 5'(part), 5'b0, 3'(op)});
  endtask

  // Returns the cycles from the call until busy read 0
  task automatic maint_wait(int unsigned s, string what, output longint cycles,
                            input bit irq_enabled = 0, input int unsigned limit = 400000);
    logic [31:0] cmd;
    logic [31:0] st;
    longint      t0 = tb_cycle;
    // Read STATUS first. An operation can end between the two reads, but busy
    // cannot rise again without a new command.
    forever begin
      rd(s, STATUS_OFFSET, st);
      rd(s, MAINT_CMD_OFFSET, cmd);
      if (!cmd[31]) break;
      if (!st[4]) tb_error($sformatf("slice %0d %s: MAINT_CMD.busy set but STATUS.maint_busy clear", s, what));
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("slice %0d %s: maintenance still busy after %0d cycles", s, what, limit));
        break;
      end
      env.cycles(20);
    end
    cycles = tb_cycle - t0;
    rd(s, STATUS_OFFSET, st);
    if (st[4]) tb_error($sformatf("slice %0d %s: STATUS.maint_busy set after MAINT_CMD.busy cleared", s, what));
    rd(s, IRQ_STATUS_OFFSET, st);
    if (!st[3]) tb_error($sformatf("slice %0d %s: IRQ_STATUS[3] clear after the operation", s, what));
    if (irq_enabled && env.vif[s].irq !== 1'b1)
      tb_error($sformatf("slice %0d %s: irq_o low with IRQ_STATUS[3] and IRQ_ENABLE[3] set", s, what));
    wr(s, IRQ_STATUS_OFFSET, 32'h8);
  endtask

  task automatic expect_maint_busy(int unsigned s, string what);
    logic [31:0] cmd;
    rd(s, MAINT_CMD_OFFSET, cmd);
    if (!cmd[31]) tb_error($sformatf("slice %0d %s: MAINT_CMD.busy not set while the operation runs", s, what));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Full-line WriteUniques from the I/O agent, many at once
  task automatic io_fill(ref line_addr_t q[$], input int unsigned max_out = 32);
    int unsigned next = 0;
    while (next < q.size()) begin
      if (env.io.outstanding() < max_out && !env.io.busy_line.exists(q[next])
          && env.io.write(q[next], '1, -1)) next++;
      else env.cycles(1);
    end
    env.wait_quiet();
  endtask

  // Reads from every cluster, many at once
  task automatic read_all(ref line_addr_t q[$]);
    int unsigned next = 0;
    while (next < q.size()) begin
      for (int c = 0; c < CLUSTERS && next < q.size(); c++)
        if (env.cl[c].access(q[next], 1'b0)) next++;
      env.cycles(1);
    end
    env.wait_quiet();
  endtask

  // A read that keeps memory busy for about lat cycles
  task automatic hold_busy(int unsigned s, int unsigned c, line_addr_t la, int unsigned lat);
    longint t0 = tb_cycle;
    int unsigned keep = cfg.rd_lat;
    cfg.rd_lat = lat;
    load(c, la, 0);
    while (env.mem[s].rd_pend.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
    cfg.rd_lat = keep;
    if (env.mem[s].rd_pend.size() == 0) tb_error($sformatf("slice %0d: no memory read for 0x%011h", s, la));
  endtask

  // An operation ends when its passes are done, and its dirty lines may still
  // be in the WBB or on the AXI port. Wait until the line has its writes and
  // no transfer outstanding, and leave a miss to the checks that follow.
  task automatic wait_written(line_addr_t la, int unsigned count, input int unsigned limit = 20000);
    int unsigned s  = cfg.slice_of(la);
    longint      t0 = tb_cycle;
    while ((writes(la) < count || env.mem[s].line_busy.exists(la)) && tb_cycle - t0 < limit) env.cycles(1);
  endtask

  function void memory_matches(line_addr_t la, string when);
    int unsigned s = cfg.slice_of(la);
    blr_scoreboard::gold_t g = env.sb.get(la);
    if (g.unknown) return;
    if (env.mem[s].peek(la) !== g.data)
      tb_error($sformatf("%s: memory holds stale data for 0x%011h", when, la));
  endfunction

  function void report_pmu();
    for (int s = 0; s < cfg.slices; s++) env.pmu[s].report();
  endfunction

endclass

// =============================================================================
// Every transition and every deny case of the power-state table
// =============================================================================
class blr_test_pwr_transitions extends blr_test_power;

  typedef struct {
    pwr_state_e to;
    pmu_pred_e  want;
  } step_t;

  virtual task body();
    bit         ok;
    step_t      idle_steps[$];
    line_addr_t a;
    start();
    idle_steps = '{
      '{PWR_ON,           PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_ACCEPT},
      '{PWR_RETENTION,    PMU_ACCEPT},
      '{PWR_ON,           PMU_DENY},
      '{PWR_OFF,          PMU_DENY},
      '{PWR_RETENTION,    PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_ACCEPT},
      '{PWR_OFF,          PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_DENY},
      '{PWR_RETENTION,    PMU_DENY},
      '{PWR_OFF,          PMU_ACCEPT},
      '{PWR_ON,           PMU_ACCEPT},
      '{PWR_RETENTION,    PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_DENY},
      '{PWR_OFF,          PMU_DENY},
      '{PWR_ON,           PMU_ACCEPT},
      '{PWR_OFF,          PMU_ACCEPT},
      '{PWR_ON,           PMU_ACCEPT},
      '{PWR_WAYS_REDUCED, PMU_ACCEPT},
      '{PWR_ON,           PMU_ACCEPT}
    };

    // Idle slice, every slice. A wrong answer puts the slice in a state the
    // list does not expect, so the rest of that slice's list is skipped.
    for (int s = 0; s < cfg.slices; s++) begin
      pwr_state_e planned = PWR_ON;
      wr(s, IRQ_ENABLE_OFFSET, 32'h10);
      foreach (idle_steps[i]) begin
        pwr_state_e from = env.pmu[s].state;
        if (from != planned) begin
          tb_error($sformatf("slice %0d: in %s, not %s, so idle steps %0d to %0d did not run", s,
                             from.name(), planned.name(), i, idle_steps.size() - 1));
          break;
        end
        pmu(s, idle_steps[i].to, idle_steps[i].want,
            $sformatf("idle step %0d %s to %s", i, from.name(), idle_steps[i].to.name()), ok);
        if (idle_steps[i].want == PMU_ACCEPT) planned = idle_steps[i].to;
        if (env.pmu[s].state == PWR_ON && from == PWR_OFF) wait_init_done(s);
      end
      wr(s, IRQ_ENABLE_OFFSET, 32'h0);
      if (env.pmu[s].state != PWR_ON) begin
        pmu(s, env.pmu[s].state == PWR_RETENTION ? env.pmu[s].before_retention : PWR_ON, PMU_ACCEPT,
            "return to ON", ok);
        if (env.pmu[s].state != PWR_ON) pmu(s, PWR_ON, PMU_ACCEPT, "return to ON", ok);
      end
    end

    // Busy: a memory read outstanding through each request
    a = line_of(0, 400);
    hold_busy(0, 0, a, 3000);
    pmu(0, PWR_RETENTION, PMU_DENY, "RETENTION with a read outstanding", ok);
    pmu(0, PWR_OFF, PMU_DENY, "OFF with a read outstanding", ok);
    pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "WAYS_REDUCED with a read outstanding", ok);
    if (env.mem[0].rd_pend.size() == 0) tb_error("the read finished before the busy cases were asked");
    pmu(0, PWR_RETENTION, PMU_DENY, "RETENTION from WAYS_REDUCED with a read outstanding", ok);
    pmu(0, PWR_OFF, PMU_DENY, "OFF from WAYS_REDUCED with a read outstanding", ok);
    pmu(0, PWR_ON, PMU_ACCEPT, "ON from WAYS_REDUCED with a read outstanding", ok);
    wait_line(0, a);

    // Interrupt follows IRQ_ENABLE[4]
    env.wait_quiet();
    wr(0, IRQ_ENABLE_OFFSET, 32'h10);
    env.pmu[0].request_checked(PWR_RETENTION, PMU_ACCEPT, ok);
    env.cycles(2);
    check(env.vif[0].irq === 1'b1, "irq_o low after a power-state change with IRQ_ENABLE[4] set");
    env.pmu[0].request_checked(PWR_ON, PMU_ACCEPT, ok);
    wr(0, IRQ_STATUS_OFFSET, 32'h10);
    wr(0, IRQ_ENABLE_OFFSET, 32'h0);
    env.cycles(2);
    check(env.vif[0].irq === 1'b0, "irq_o high after IRQ_STATUS[4] was cleared");

    load(1, a);
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// Random legal PMU sequences on every slice under random traffic
// =============================================================================
class blr_test_pwr_random extends blr_test_random;

  int unsigned steps = 16;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops                = 2500;
    cfg.stash_both_answers = 0;
    void'($value$plusargs("pmu_steps=%d", steps));
  endfunction

  // The I/O agent stays idle: WriteUniques meet the scoreboard failure of the
  // random tests, which would hide the power checks.
  virtual task body();
    start();
    make_pool();
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_RANDOM;
    fork
      env.pmu[0].random_walk(steps);
      env.pmu[1].random_walk(steps);
      env.pmu[2].random_walk(steps);
      env.pmu[3].random_walk(steps);
    join
    begin
      longint target = total_completed() + cfg.ops / 4;
      while (total_completed() < target) env.cycles(100);
    end
    for (int s = 0; s < cfg.slices; s++) env.pmu[s].report();
    for (int s = 0; s < cfg.slices; s++)
      if (env.pmu[s].state != PWR_ON && env.pmu[s].state != PWR_WAYS_REDUCED)
        tb_error($sformatf("slice %0d left in %s", s, env.pmu[s].state.name()));
    env.final_check();
  endtask

endclass

// =============================================================================
// RETENTION with flits arriving: pmu_active_o and the wake
// =============================================================================
class blr_test_pwr_retention extends blr_test_power;
  pwr_state_e home_states[2] = '{PWR_ON, PWR_WAYS_REDUCED};

  virtual task body();
    bit          ok;
    line_addr_t  q[$];
    longint      dato0;
    longint      rsp0;
    pwr_state_e  home;
    start();

    foreach (home_states[i]) begin
      home = home_states[i];
      env.wait_quiet();
      env.cycles(300);
      if (home == PWR_WAYS_REDUCED) pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "WAYS_REDUCED before RETENTION", ok);
      pmu(0, PWR_RETENTION, PMU_ACCEPT, "RETENTION while idle", ok);
      if (!ok) continue;

      // Reads to slice 0 wait in the link front
      q.delete();
      for (int c = 0; c < 8; c++) q.push_back(line_of(0, 500 + 16 * i + c));
      dato0 = env.mesh.dato_count[0];
      rsp0  = 0;
      for (int o = 0; o < 8; o++) rsp0 += env.mesh.rsp_count[0][o];
      foreach (q[c]) load(c, q[c], 0);
      begin
        longint t0 = tb_cycle;
        while (env.vif[0].pmu_active !== 1'b1 && tb_cycle - t0 < 500) env.cycles(1);
        check(env.vif[0].pmu_active === 1'b1, "pmu_active_o not raised by flits waiting in RETENTION");
      end
      env.cycles(200);
      env.apb[0].expect_read(ID_OFFSET, 32'h424C_5201);
      check(env.mesh.dato_count[0] == dato0, "CompData sent in RETENTION");
      begin
        longint rsp1 = 0;
        for (int o = 0; o < 8; o++) rsp1 += env.mesh.rsp_count[0][o];
        check(rsp1 == rsp0, "response sent in RETENTION");
      end
      foreach (q[c]) check(env.cl[c].by_line.exists(q[c]), "request completed in RETENTION");
      check(env.vif[0].pmu_active === 1'b1, "pmu_active_o dropped while flits wait");

      // The wake returns to the state RETENTION came from
      pmu(0, home == PWR_ON ? PWR_WAYS_REDUCED : PWR_ON, PMU_DENY, "RETENTION to the other state", ok);
      pmu(0, home, PMU_ACCEPT, "wake from RETENTION", ok);
      foreach (q[c]) wait_line(c, q[c]);
      env.cycles(10);
      check(env.vif[0].pmu_active === 1'b0, "pmu_active_o high after the wake");
      if (home == PWR_WAYS_REDUCED) pmu(0, PWR_ON, PMU_ACCEPT, "back to ON", ok);
    end
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// OFF with dirty lines in every cluster and in the LLC, then ON and read back
// =============================================================================
class blr_test_pwr_off_dirty extends blr_test_power;
  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets = 16;
    cfg.c_ways = 4;
  endfunction
  virtual task body();
    bit          ok;
    bit          all_off = 1;
    line_addr_t  q[$];
    int unsigned occ;
    start();

    // Dirty in the clusters: eight stores per cluster, over every slice
    for (int c = 0; c < CLUSTERS; c++)
      for (int i = 0; i < 8; i++) store(c, line_of(i % 4, 1000 + 8 * c + i), 0);
    env.wait_quiet();

    // Dirty in the LLC: write-backs and I/O writes
    for (int c = 0; c < CLUSTERS; c++)
      for (int i = 0; i < 2; i++) begin
        line_addr_t x = line_of((c + i) % 4, 1200 + 2 * c + i);
        store(c, x);
        env.cl[c].evict_line(x);
      end
    for (int s = 0; s < cfg.slices; s++)
      for (int i = 0; i < 32; i++) q.push_back(line_of(s, 1300 + i));
    io_fill(q);
    env.wait_quiet();
    env.cycles(300);

    for (int s = 0; s < cfg.slices; s++) begin
      pmu(s, PWR_OFF, PMU_ACCEPT, "OFF while idle", ok);
      all_off &= ok;
    end
    env.wait_quiet();

    // Every SF entry was back-invalidated and every dirty line written
    if (!all_off) tb_error("OFF denied, so the flush results were not checked");
    else begin
      for (int c = 0; c < CLUSTERS; c++)
        foreach (env.cl[c].st[la])
          tb_error($sformatf("cluster %0d still holds 0x%011h in %s after OFF", c, la,
                             env.cl[c].st[la].name()));
      foreach (env.sb.gold[la]) memory_matches(la, "after OFF");
    end

    for (int s = 0; s < cfg.slices && all_off; s++) begin
      pmu(s, PWR_ON, PMU_ACCEPT, "ON after OFF", ok);
      wait_init_done(s);
      for (int p = 0; p < 16; p++) begin
        part_occ(s, p, occ);
        if (occ != 0) tb_error($sformatf("slice %0d: PART_OCC[%0d] = %0d after OFF and ON", s, p, occ));
      end
    end
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// A request during the flush for OFF stops it, and the PMU is denied
// =============================================================================
class blr_test_pwr_off_abort extends blr_test_power;
  virtual task body();
    bit          ok;
    line_addr_t  q[$];
    longint      w0;
    line_addr_t  a = line_of(0, 2990);
    start();
    for (int i = 0; i < 512; i++) q.push_back(line_of(0, 2000 + i));
    io_fill(q);
    env.cycles(300);

    cfg.wr_lat = 1500;
    w0 = env.mem[0].writes;
    fork
      env.pmu[0].request_checked(PWR_OFF, PMU_DENY, ok);
      begin
        longint t0 = tb_cycle;
        while (env.mem[0].writes == w0 && tb_cycle - t0 < 5000) env.cycles(1);
        check(env.mem[0].writes != w0, "the flush for OFF wrote nothing in 5000 cycles");
        env.cycles(200);
        load(3, a, 0);
      end
    join
    cfg.wr_lat = 30;
    expect_power(0, PWR_ON, "after the flush was stopped");
    wait_line(3, a);
    env.wait_quiet();
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// Way mask shrinking while a fill to the removed way is in flight, then
// WAYS_REDUCED gating that way
// =============================================================================
class blr_test_pwr_way_fill extends blr_test_power;
  virtual task body();
    bit          ok;
    line_addr_t  q[$];
    line_addr_t  a;
    longint      hits0;
    longint      hits1;
    longint      whits0;
    longint      whits1;
    int unsigned occ;
    int unsigned r0;
    start();
    lines_in_set(0, set_t'(37), 1, q);
    a = q[0];

    // Fill reserved in way 12, the only way in partition 0's mask
    wr(0, PART_MASK_OFFSET, 32'h0000_1000);
    cfg.rd_lat = 1500;
    store(0, a, 0);
    begin
      longint t0 = tb_cycle;
      while (env.mem[0].rd_pend.size() == 0 && tb_cycle - t0 < 2000) env.cycles(1);
      check(env.mem[0].rd_pend.size() != 0, "the fill's memory read was not issued");
    end
    wr(0, PART_MASK_OFFSET, 32'h0000_00FF);
    wait_line(0, a);
    cfg.rd_lat = 40;

    // The line stays valid, hits and counts for its partition
    evt(0, 10, whits0);
    env.cl[0].evict_line(a);
    wait_line(0, a);
    env.wait_quiet();
    evt(0, 10, whits1);
    check(whits1 == whits0 + 1, "the write-back after the mask change did not hit the filled way");
    evt(0, 0, hits0);
    r0 = reads(a);
    load(1, a);
    evt(0, 0, hits1);
    check(hits1 == hits0 + 1 && reads(a) == r0, "the line filled into a removed way does not hit");
    part_occ(0, 0, occ);
    check(occ == 1, $sformatf("PART_OCC[0] = %0d with one line filled, expected 1", occ));

    // Gating group 3 drains way 12: the dirty line reaches memory
    env.wait_quiet();
    wr(0, PWR_CFG_OFFSET, 32'h0000_4008);
    pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "WAYS_REDUCED gating the filled way", ok);
    if (!ok) begin
      tb_error("WAYS_REDUCED denied, so the drain of the filled way was not checked");
      env.final_check();
      return;
    end
    env.wait_quiet();
    check(writes(a) >= 1, "the drain wrote nothing for the dirty line");
    memory_matches(a, "after the drain");
    part_occ(0, 0, occ);
    check(occ == 0, $sformatf("PART_OCC[0] = %0d after its only line was drained", occ));
    env.cl[1].evict_line(a);
    r0 = reads(a);
    load(2, a);
    check(reads(a) == r0 + 1, "read after the drain did not go to memory");

    pmu(0, PWR_ON, PMU_ACCEPT, "ON after WAYS_REDUCED", ok);
    wr(0, PART_MASK_OFFSET, 32'h0000_FFFF);
    wr(0, PWR_CFG_OFFSET, 32'h0000_400C);
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// Power-down requests during a partition flush are denied
// =============================================================================
class blr_test_pwr_maint_deny extends blr_test_power;
  virtual task body();
    bit          ok;
    longint      cyc;
    line_addr_t  mine[$];
    line_addr_t  other;
    int unsigned r0;
    start();

    // Dirty lines of partition 2 on slice 0, one clean line of partition 3
    for (int i = 0; i < 256; i++) mine.push_back(line_of(0, 3000 + i));
    foreach (mine[i]) begin
      store(2, mine[i]);
      env.cl[2].evict_line(mine[i]);
    end
    other = line_of(0, 3400);
    load(3, other);
    env.wait_quiet();
    env.cycles(300);

    cfg.wr_lat = 800;
    maint_start(0, 3, 2);
    expect_maint_busy(0, "partition flush");
    pmu(0, PWR_WAYS_REDUCED, PMU_DENY, "WAYS_REDUCED during a partition flush", ok);
    pmu(0, PWR_RETENTION, PMU_DENY, "RETENTION during a partition flush", ok);
    pmu(0, PWR_OFF, PMU_DENY, "OFF during a partition flush", ok);
    maint_wait(0, "partition flush", cyc);
    cfg.wr_lat = 30;
    env.wait_quiet();
    begin
      int unsigned stale = 0;
      foreach (mine[i]) if (env.mem[0].peek(mine[i]) !== env.sb.get(mine[i]).data) stale++;
      check(stale == 0, $sformatf("%0d of %0d dirty lines of partition 2 not in memory after the flush",
                                  stale, mine.size()));
    end

    // Partition 3 untouched, and the power-down goes through now
    r0 = reads(other);
    env.cl[3].evict_line(other);
    load(4, other);
    check(reads(other) == r0, "a line of another partition was flushed");
    env.cycles(300);
    pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "WAYS_REDUCED after the flush", ok);
    pmu(0, PWR_ON, PMU_ACCEPT, "ON", ok);
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// MAINT_CMD written in RETENTION or OFF is held until the slice is back
// =============================================================================
class blr_test_pwr_maint_held extends blr_test_power;

  task automatic dirty(int unsigned c, line_addr_t la);
    store(c, la);
    env.cl[c].evict_line(la);
    wait_line(c, la);
  endtask

  // Held: busy in both registers, no interrupt, no memory write, for a while
  task automatic expect_held(int unsigned s, string what, int unsigned cycles = 600);
    logic [31:0] cmd;
    logic [31:0] st;
    longint      w0 = env.mem[s].writes;
    for (int i = 0; i < 3; i++) begin
      rd(s, MAINT_CMD_OFFSET, cmd);
      rd(s, STATUS_OFFSET, st);
      check(cmd[31], $sformatf("slice %0d %s: MAINT_CMD.busy clear while the command is held", s, what));
      check(st[4], $sformatf("slice %0d %s: STATUS.maint_busy clear while the command is held", s, what));
      rd(s, IRQ_STATUS_OFFSET, st);
      check(!st[3], $sformatf("slice %0d %s: IRQ_STATUS[3] set while the command is held", s, what));
      env.cycles(cycles / 3);
    end
    check(env.mem[s].writes == w0, $sformatf("slice %0d %s: %0d memory writes while the command is held", s,
                                             what, env.mem[s].writes - w0));
  endtask

  virtual task body();
    bit          ok;
    longint      cyc;
    longint      w0;
    line_addr_t  a;
    line_addr_t  b;
    line_addr_t  p6[$];
    line_addr_t  p7[$];
    line_addr_t  q[$];
    int unsigned r0;
    int unsigned occ;
    int unsigned wr_before[line_addr_t];
    int unsigned rd_before[line_addr_t];
    start();
    a = line_of(0, 5000);
    b = line_of(0, 5001);

    // By address, written in RETENTION entered from ON
    dirty(1, a);
    dirty(1, b);
    env.wait_quiet();
    env.cycles(300);
    wr_before[a] = writes(a);
    wr_before[b] = writes(b);
    pmu(0, PWR_RETENTION, PMU_ACCEPT, "RETENTION from ON", ok);
    if (!ok) begin
      tb_error("RETENTION denied while idle, so the held command by address was not checked");
      env.final_check();
      return;
    end
    maint_start(0, 1, 0, a);
    expect_power(0, PWR_RETENTION, "after MAINT_CMD in RETENTION");
    expect_held(0, "op 1 in RETENTION");
    pmu(0, PWR_ON, PMU_ACCEPT, "wake to ON with a held command", ok);
    maint_wait(0, "op 1 held through RETENTION", cyc);
    wait_written(a, wr_before[a] + 1);
    check(writes(a) == wr_before[a] + 1, "the held operation by address did not write its dirty line");
    check(writes(b) == wr_before[b], "the held operation by address wrote another line");
    memory_matches(a, "after the held operation by address");
    r0 = reads(a);
    load(2, a);
    check(reads(a) == r0 + 1, "the line of the held operation by address still hits");

    // By partition, written in RETENTION entered from WAYS_REDUCED. The lines
    // are written after the drain, so they sit in the ways that stay.
    env.wait_quiet();
    pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "WAYS_REDUCED", ok);
    for (int i = 0; i < 16; i++) begin
      p6.push_back(line_of(0, 5100 + i));
      p7.push_back(line_of(0, 5200 + i));
    end
    foreach (p6[i]) dirty(6, p6[i]);
    foreach (p7[i]) dirty(7, p7[i]);
    foreach (p6[i]) wr_before[p6[i]] = writes(p6[i]);
    foreach (p7[i]) wr_before[p7[i]] = writes(p7[i]);
    env.wait_quiet();
    env.cycles(300);
    pmu(0, PWR_RETENTION, PMU_ACCEPT, "RETENTION from WAYS_REDUCED", ok);
    maint_start(0, 3, 6);
    expect_held(0, "op 3 in RETENTION");
    pmu(0, PWR_WAYS_REDUCED, PMU_ACCEPT, "wake to WAYS_REDUCED with a held command", ok);
    maint_wait(0, "op 3 held through RETENTION", cyc);
    foreach (p6[i]) wait_written(p6[i], wr_before[p6[i]] + 1);
    foreach (p6[i]) begin
      check(writes(p6[i]) == wr_before[p6[i]] + 1,
            $sformatf("partition 6 line 0x%011h not written once by the held operation", p6[i]));
      memory_matches(p6[i], "after the held operation by partition");
    end
    foreach (p7[i]) check(writes(p7[i]) == wr_before[p7[i]], "the held operation wrote a line of partition 7");
    part_occ(0, 6, occ);
    check(occ == 0, $sformatf("PART_OCC[6] = %0d after the held operation by partition", occ));
    part_occ(0, 7, occ);
    check(occ == p7.size(), $sformatf("PART_OCC[7] = %0d, expected %0d", occ, p7.size()));
    pmu(0, PWR_ON, PMU_ACCEPT, "ON", ok);

    // Full flush, written in OFF: it runs after the sweep and finds nothing
    for (int i = 0; i < 32; i++) q.push_back(line_of(0, 5300 + i));
    io_fill(q);
    env.cycles(300);
    pmu(0, PWR_OFF, PMU_ACCEPT, "OFF", ok);
    if (!ok) begin
      tb_error("OFF denied while idle, so the held full flush was not checked");
      env.final_check();
      return;
    end
    foreach (q[i]) memory_matches(q[i], "after OFF");
    w0 = env.mem[0].writes;
    maint_start(0, 4);
    expect_power(0, PWR_OFF, "after MAINT_CMD in OFF");
    expect_held(0, "op 4 in OFF");
    pmu(0, PWR_ON, PMU_ACCEPT, "ON after OFF with a held command", ok);
    maint_wait(0, "op 4 held through OFF", cyc);
    wait_init_done(0);
    check(env.mem[0].writes == w0, $sformatf("the full flush held through OFF wrote %0d lines after the sweep",
                                             env.mem[0].writes - w0));
    for (int p = 0; p < 16; p++) begin
      part_occ(0, p, occ);
      if (occ != 0) tb_error($sformatf("PART_OCC[%0d] = %0d after OFF, ON and the held flush", p, occ));
    end
    foreach (q[i]) rd_before[q[i]] = reads(q[i]);
    foreach (q[i]) load(3, q[i]);
    foreach (q[i]) check(reads(q[i]) == rd_before[q[i]] + 1, "a line hit after OFF and ON");
    report_pmu();
    env.final_check();
  endtask
endclass

// =============================================================================
// Energy: gated ways see zero enables over a random mix
// =============================================================================
// The mix is cluster traffic only, as in blr_test_pwr_random. With the
// balanced set index the pool puts about one line in each set, so the random
// part rarely fills a set beyond way group 0. The mix therefore ends with a
// directed part that loads OPEN_WAYS new lines, one at a time, into one set of
// every bank of every slice that no pool line falls in. Each of them misses
// and takes the lowest invalid ungated way, so together they write every
// ungated way of that set and enable every ungated macro.
class blr_test_pwr_gated extends blr_test_random;

  // Way groups 0 and 1 stay ungated with PWR_CFG at its reset value
  localparam int unsigned OPEN_WAYS = WAYS / 2;
  localparam int unsigned GROUP_LINES = 6;

  set_t        open_set[4][BANKS];
  line_addr_t  open_lines[4][BANKS][$];
  set_t        group_set[4][BANKS];
  int unsigned loads_left;

  // Counts at the start of the window
  longint unsigned acc0[RAM_MAX];
  longint unsigned gated0[RAM_MAX];
  longint          t0;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.lines              = 1024;
    cfg.ops                = 4000;
    cfg.stash_both_answers = 0;
  endfunction

  // One empty set per bank of every slice, with its new lines
  function void pick_open_sets();
    bit used[4][SETS];
    foreach (hot[i]) used[cfg.slice_of(hot[i])][set_of(hot[i])] = 1'b1;
    for (int s = 0; s < cfg.slices; s++)
      for (int b = 0; b < BANKS; b++) begin
        set_t empty[$];
        for (int x = 0; x < SETS; x++)
          if (bank_of(set_t'(x)) == bank_t'(b) && !used[s][x]) empty.push_back(set_t'(x));
        if (empty.size() == 0) begin
          tb_error($sformatf("slice %0d bank %0d: every set holds a pool line, so no set is left to fill", s, b));
          continue;
        end
        open_set[s][b] = empty[urand(0, empty.size() - 1)];
        lines_in_set(s, open_set[s][b], OPEN_WAYS, open_lines[s][b], 16'h3800);
      end
  endfunction

  // One set's lines in turn, each from another cluster
  task load_open_set(int unsigned s, int unsigned b);
    foreach (open_lines[s][b][i]) load((s * BANKS + b + i) % CLUSTERS, open_lines[s][b][i]);
    loads_left--;
  endtask

  task load_open_sets();
    loads_left = cfg.slices * BANKS;
    for (int s = 0; s < cfg.slices; s++)
      for (int b = 0; b < BANKS; b++) begin
        automatic int unsigned fs = s;
        automatic int unsigned fb = b;
        fork load_open_set(fs, fb); join_none
      end
    while (loads_left != 0) env.cycles(10);
  endtask

  // Ways written in one set over the window
  function bit [WAYS-1:0] ways_written(int unsigned s, set_t set);
    bit [WAYS-1:0] ways = '0;
    foreach (data_write_log[i])
      if (data_write_log[i].slice == s && data_write_log[i].set == set) ways[data_write_log[i].way] = 1'b1;
    return ways;
  endfunction

  // Sets written in one bank, the highest way written, and the six-line set
  function void report_bank(int unsigned s, int unsigned b);
    bit [WAYS-1:0] ways[int unsigned];
    int            top = -1;
    int unsigned   top_set = 0;
    int unsigned   held = 0;
    line_addr_t    group[$];
    foreach (data_write_log[i])
      if (data_write_log[i].slice == s && bank_of(set_t'(data_write_log[i].set)) == bank_t'(b)) begin
        if (!ways.exists(data_write_log[i].set)) ways[data_write_log[i].set] = '0;
        ways[data_write_log[i].set][data_write_log[i].way] = 1'b1;
        if (int'(data_write_log[i].way) > top) begin
          top     = int'(data_write_log[i].way);
          top_set = data_write_log[i].set;
        end
      end
    foreach (hot[i])
      if (cfg.slice_of(hot[i]) == s && set_of(hot[i]) == group_set[s][b]) group.push_back(hot[i]);
    foreach (group[i])
      for (int c = 0; c < CLUSTERS; c++)
        if (env.cl[c].ever_held.exists(group[i])) begin
          held++;
          break;
        end
    $display("  slice %0d bank %0d: %0d sets written, highest way %0d (set %0d); six-line set %0d: %0d of its %0d pool lines held by a cluster, ways written %016b",
             s, b, ways.size(), top, top_set, group_set[s][b], held, group.size(),
             ways.exists(group_set[s][b]) ? ways[group_set[s][b]] : '0);
  endfunction

  // A macro gated over the whole window so far
  function bit gated_since_t0(int unsigned i);
    return ram_gated_cycles[i] - gated0[i] >= longint'(tb_cycle - t0) - 4;
  endfunction

  // Ungated data macros of one slice with no enable in the window so far,
  // each named by its bank and group
  function int unsigned idle_macros(int unsigned s);
    int unsigned ids[$];
    int unsigned n = 0;
    ram_list(s, RAM_DATA, ids);
    foreach (ids[k]) begin
      int unsigned i = ids[k];
      int          index[$];
      if (gated_since_t0(i) || ram_access[i] != acc0[i]) continue;
      n++;
      ram_path_indices(i, index);
      $display("  slice %0d bank %0d group %0d: no enable", s, index[index.size()-2], index[index.size()-1]);
    end
    return n;
  endfunction

  virtual task body();
    bit ok;
    start();
    make_pool();

    // Six lines in one set of every bank of every slice. They reach way group
    // 1 on most seeds, and the report after the random part shows how far
    // each set got.
    for (int s = 0; s < cfg.slices; s++)
      for (int b = 0; b < BANKS; b++) begin
        line_addr_t group[$];
        set_t       set = set_t'(urand(0, SETS - 1));
        set[BANK_W-1:0] = bank_t'(b);
        group_set[s][b] = set;
        lines_in_set(s, set, GROUP_LINES, group, urand(16'h2000, 16'h3000));
        foreach (group[i]) hot.push_back(group[i]);
      end
    use_pool(hot);
    check(ram_count != 0, "no data-array RAM wrapper found by the power probe");
    for (int s = 0; s < cfg.slices; s++) begin
      env.pmu[s].request_checked(PWR_WAYS_REDUCED, PMU_ACCEPT, ok);
      if (ok && bank_probe_found[s] && group_gate_now[s] !== 4'b1100)
        tb_error($sformatf("slice %0d: group gates %04b in WAYS_REDUCED with PWR_CFG groups 2 and 3",
                           s, group_gate_now[s]));
    end
    env.cycles(4);
    for (int i = 0; i < ram_count; i++) begin
      acc0[i]   = ram_access[i];
      gated0[i] = ram_gated_cycles[i];
    end
    t0 = tb_cycle;
    data_write_log.delete();
    data_write_log_on = 1;

    // Random part
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_RANDOM;
    begin
      longint target = total_completed() + cfg.ops;
      while (total_completed() < target) env.cycles(100);
    end
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_IDLE;
    env.wait_quiet();
    for (int s = 0; s < cfg.slices; s++) begin
      int unsigned n = idle_macros(s);
      $display("slice %0d: %0d ungated data macros without an enable after the random part", s, n);
      for (int b = 0; b < BANKS; b++) report_bank(s, b);
    end

    // Directed part
    pick_open_sets();
    load_open_sets();
    env.wait_quiet();
    data_write_log_on = 0;
    for (int s = 0; s < cfg.slices; s++)
      for (int b = 0; b < BANKS; b++) begin
        bit [WAYS-1:0] ways = ways_written(s, open_set[s][b]);
        if (ways != WAYS'((1 << OPEN_WAYS) - 1))
          tb_error($sformatf("slice %0d set %0d: %0d new lines wrote ways %016b, expected every ungated way",
                             s, open_set[s][b], OPEN_WAYS, ways));
      end

    // Enables over the whole window
    for (int s = 0; s < cfg.slices; s++) begin
      int unsigned     ids[$];
      int unsigned     gated = 0;
      int unsigned     idle_open;
      longint unsigned gated_en = 0;
      ram_list(s, RAM_DATA, ids);
      foreach (ids[k]) begin
        int unsigned     i  = ids[k];
        longint unsigned en = ram_access[i] - acc0[i];
        if (gated_since_t0(i)) begin
          gated++;
          gated_en += en;
        end
      end
      if (env.pmu[s].state != PWR_WAYS_REDUCED) begin
        $display("RESULT gated_way_enables_slice%0d not measured (slice in %s) target 0", s,
                 env.pmu[s].state.name());
        tb_error($sformatf("slice %0d not in WAYS_REDUCED, so the gated enables were not measured", s));
        continue;
      end
      $display("RESULT gated_way_enables_slice%0d %0d target 0 (gated data macros %0d of %0d, window %0d cycles)",
               s, gated_en, gated, ids.size(), tb_cycle - t0);
      if (gated != 8)
        tb_error($sformatf("slice %0d: %0d data way-group macros gated in WAYS_REDUCED, expected 8", s, gated));
      if (gated_en != 0)
        tb_error($sformatf("slice %0d: gated ways saw %0d enables", s, gated_en));
      idle_open = idle_macros(s);
      if (idle_open != 0)
        tb_error($sformatf("slice %0d: %0d ungated data macros saw no enable over the mix", s, idle_open));
    end
    for (int s = 0; s < cfg.slices; s++)
      if (env.pmu[s].state != PWR_ON) env.pmu[s].request_checked(PWR_ON, PMU_ACCEPT, ok);
    env.final_check();
  endtask

endclass

// =============================================================================
// Energy: bank clock enables off at least 70 % of cycles at 20 % load
// =============================================================================
// Load is requests accepted per cycle per slice (EVT_CNT[9]), 0.2 being 20 %.
// The mix is cluster traffic only, as in blr_test_pwr_random.
// A fixed issue chance does not hold that load, because the share of each
// slice and the accepted count depend on the mix. The cluster issue chance is
// therefore paced every interval by the measured load, which holds the mean
// over the slices at 0.20.
class blr_test_pwr_bank_idle extends blr_test_random;

  int unsigned window = 20000;
  int unsigned pace   = 500;
  real         target = 0.20;
  real         issue_pm;
  longint      pace_count[4];
  longint      pace_cycle;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.lines              = 2048;
    cfg.c_issue_pm         = 60;
    cfg.stash_both_answers = 0;
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("issue=%d", cfg.c_issue_pm));
  endfunction

  // Pacing
  task pace_start();
    logic [31:0] d;
    for (int s = 0; s < cfg.slices; s++) begin
      env.apb[s].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 9), d);
      pace_count[s] = d;
    end
    pace_cycle = tb_cycle;
    issue_pm   = cfg.c_issue_pm;
  endtask

  task pace_step();
    logic [31:0] d;
    logic [31:0] delta;
    longint      sum = 0;
    real         load;
    for (int s = 0; s < cfg.slices; s++) begin
      env.apb[s].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 9), d);
      delta = d - pace_count[s][31:0];
      sum += delta;
      pace_count[s] = d;
    end
    load = real'(sum) / real'(cfg.slices) / real'(tb_cycle - pace_cycle);
    pace_cycle = tb_cycle;
    if (load > 0.0) issue_pm = issue_pm * target / load;
    if (issue_pm < 1.0) issue_pm = 1.0;
    if (issue_pm > 1000.0) issue_pm = 1000.0;
    cfg.c_issue_pm = $rtoi(issue_pm + 0.5);
  endtask

  task paced_cycles(longint n);
    longint stop = tb_cycle + n;
    while (tb_cycle < stop) begin
      env.cycles(stop - tb_cycle < pace ? stop - tb_cycle : pace);
      pace_step();
    end
  endtask

  virtual task body();
    logic [31:0] d;
    longint      req0[4];
    real         worst = 1.0;
    start();
    make_pool();
    for (int s = 0; s < cfg.slices; s++)
      check(bank_probe_found[s], $sformatf("slice %0d: no bank clock-enable probe in blr_data_array", s));
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_RANDOM;
    pace_start();
    paced_cycles(3000);
    for (int s = 0; s < cfg.slices; s++) begin
      env.apb[s].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 9), d);
      req0[s] = d;
      bank_counts_clear(s);
    end
    paced_cycles(window);
    for (int s = 0; s < cfg.slices; s++) begin
      real load;
      env.apb[s].read(EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 9), d);
      load = real'(longint'(d) - req0[s]) / real'(bank_cycles[s]);
      for (int b = 0; b < BANKS; b++) begin
        real off = bank_cycles[s] == 0 ? 0.0 : 1.0 - real'(bank_en_cycles[s][b]) / real'(bank_cycles[s]);
        if (off < worst) worst = off;
        $display("RESULT bank_clock_off_slice%0d_bank%0d %0.3f target 0.70 load %0.3f", s, b, off, load);
      end
      if (load < 0.15 || load > 0.25)
        tb_error($sformatf("slice %0d: load %0.3f requests per cycle, outside the 20 %% mix (0.15 to 0.25)",
                           s, load));
    end
    $display("RESULT bank_clock_off_min %0.3f target 0.70 window %0d sets %0d", worst, window, SETS);
    if (worst < 0.70) tb_error($sformatf("bank clock enables off %0.3f of cycles, target 0.70", worst));
    env.final_check();
  endtask

endclass

// =============================================================================
// Drain of 8 fully dirty ways against the drain and hit-rate targets
// =============================================================================
// At 256 sets the drain covers 2,048 lines and the target scales to 6,000
// cycles; at 2,048 sets it is 16,384 lines within 48,000 cycles.
class blr_test_pwr_drain extends blr_test_power;

  int unsigned window = 2000;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets     = 4;
    cfg.c_ways     = 2;
    cfg.c_max_out  = 16;
    cfg.lat        = 8;
    cfg.jitter     = 2;
    cfg.bp_pm      = 0;
    cfg.rd_lat     = 100;
    cfg.wr_lat     = 100;
    cfg.mem_jitter = 0;
    cfg.ready_pm   = 1000;
    cfg.watchdog   = 50000;
  endfunction

  virtual task body();
    bit          ok;
    line_addr_t  low[$];
    line_addr_t  high[$];
    line_addr_t  q[$];
    int unsigned occ;
    longint      dato0;
    longint      t_req;
    longint      t_ans;
    longint      w0;
    real         unloaded;
    real         during;
    real         limit = 48000.0 * SETS / 2048.0;
    start();
    for (int x = 0; x < SETS; x++) begin
      lines_in_set(0, set_t'(x), WAYS, q);
      for (int i = 0; i < WAYS; i++) if (i < WAYS / 2) low.push_back(q[i]); else high.push_back(q[i]);
    end

    // Ways 0 to 7 first, then ways 8 to 15 fully dirty
    io_fill(low);
    io_fill(high);
    part_occ(0, 1, occ);
    check(occ == SETS * WAYS, $sformatf("PART_OCC[1] = %0d after filling every way, expected %0d",
                                       occ, SETS * WAYS));
    env.cycles(300);

    // Unloaded hit rate on the ways that stay
    for (int c = 0; c < CLUSTERS; c++) begin
      env.cl[c].pool = low;
      env.cl[c].mode = blr_cluster::MODE_READS;
    end
    env.cycles(500);
    dato0 = env.mesh.dato_count[0];
    env.cycles(window);
    unloaded = real'(env.mesh.dato_count[0] - dato0) / window;

    // Drain groups 2 and 3 with the reads running
    wr(0, PWR_CFG_OFFSET, 32'h0000_400C);
    writes_in_flight_max[0] = 0;
    w0    = env.mem[0].writes;
    dato0 = env.mesh.dato_count[0];
    t_req = tb_cycle;
    fork
      env.pmu[0].request_checked(PWR_WAYS_REDUCED, PMU_ACCEPT, ok, 400000);
      begin
        while (env.vif[0].pmu_accept !== 1'b1 && env.vif[0].pmu_deny !== 1'b1) env.cycles(1);
        t_ans  = tb_cycle;
        during = real'(env.mesh.dato_count[0] - dato0) / real'(t_ans - t_req);
      end
    join
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_IDLE;
    env.wait_quiet();

    if (!ok) begin
      tb_error("WAYS_REDUCED denied with no maintenance running, so the drain targets were not measured");
      $display("RESULT drain_cycles not measured (WAYS_REDUCED denied) target %0d lines %0d sets %0d",
               int'(limit), SETS * WAYS / 2, SETS);
      env.final_check();
      return;
    end
    $display("RESULT drain_cycles %0d target %0d lines %0d sets %0d", t_ans - t_req, int'(limit),
             SETS * WAYS / 2, SETS);
    $display("RESULT drain_writes %0d", env.mem[0].writes - w0);
    $display("RESULT drain_writes_in_flight_max %0d limit 48", writes_in_flight_max[0]);
    $display("RESULT drain_hit_rate %0.3f unloaded %0.3f ratio %0.3f target 0.50", during, unloaded,
             unloaded == 0.0 ? 0.0 : during / unloaded);
    check(real'(t_ans - t_req) <= limit, $sformatf("drain took %0d cycles, target %0d", t_ans - t_req, int'(limit)));
    check(writes_in_flight_max[0] <= 48, $sformatf("%0d writes in flight during the drain",
                                                   writes_in_flight_max[0]));
    check(unloaded > 0.0 && during >= 0.5 * unloaded,
          $sformatf("hits during the drain %0.3f per cycle, below half of %0.3f", during, unloaded));
    foreach (high[i]) memory_matches(high[i], "after the drain");
    part_occ(0, 1, occ);
    check(occ == SETS * WAYS / 2, $sformatf("PART_OCC[1] = %0d after draining 8 ways, expected %0d",
                                           occ, SETS * WAYS / 2));
    pmu(0, PWR_ON, PMU_ACCEPT, "ON after the drain", ok);
    env.final_check();
  endtask

endclass

// =============================================================================
// Reset of the domain in mid-drain, then an access in the first cycle after it
// =============================================================================
class blr_test_pwr_reset_drain extends blr_test_power;
  virtual task body();
    bit          ok;
    line_addr_t  q[$];
    longint      w0;
    longint      t_ans = -1;
    longint      t_credit = -1;
    longint      t_reset = -1;
    start();
    for (int x = 0; x < SETS; x += 2) begin
      line_addr_t s[$];
      lines_in_set(0, set_t'(x), WAYS, s);
      for (int i = WAYS / 2; i < WAYS; i++) q.push_back(s[i]);
      for (int i = 0; i < WAYS / 2; i++) q.push_front(s[i]);
    end
    io_fill(q);
    env.cycles(300);

    // The request stays up through the reset, so it must be answered after the sweep
    cfg.wr_lat = 400;
    wr(0, PWR_CFG_OFFSET, 32'h0000_400C);
    w0 = env.mem[0].writes;
    fork
      env.pmu[0].request(PWR_WAYS_REDUCED, ok, 400000);
      begin
        while (env.vif[0].pmu_accept !== 1'b1 && env.vif[0].pmu_deny !== 1'b1) env.cycles(1);
        t_ans = tb_cycle;
      end
      begin
        longint t0 = tb_cycle;
        while (env.mem[0].writes < w0 + 20 && t_ans < 0 && tb_cycle - t0 < 20000) env.cycles(1);
        check(env.mem[0].writes >= w0 + 20, "the drain did not start writing");
        if (t_ans >= 0) tb_error("the request was answered before the reset could hit the drain");
        t_reset = tb_cycle;
        env.reset_domain(3);
        cfg.wr_lat = 30;

        // APB transfer started in the first cycle after reset
        env.apb[0].expect_read(STATUS_OFFSET, 32'h0, 32'h0000_001C);
        while (env.mesh.crd_req[0][blr_mesh::LANE_NEW] == 0) env.cycles(1);
        t_credit = tb_cycle;
      end
    join
    check(ok, "WAYS_REDUCED asked through the reset was denied");
    check(t_ans <= t_reset || t_ans >= t_credit - 8, $sformatf("request answered at cycle %0d, before the sweep ended (first credit %0d)",
                                          t_ans, t_credit));
    env.wait_ready();
    pmu(0, PWR_ON, PMU_ACCEPT, "ON after the reset", ok);

    // Traffic after the reset: memory holds the truth
    for (int i = 0; i < 64; i++) begin
      store(i % CLUSTERS, q[i * 7 % q.size()], 0);
      load((i + 5) % CLUSTERS, q[(i * 11 + 3) % q.size()], 0);
    end
    env.wait_quiet();
    report_pmu();
    env.final_check();
  endtask
endclass
