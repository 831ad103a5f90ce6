// =============================================================================
// blr_tests_maint.svh : maintenance operations and ECC
// =============================================================================

// =============================================================================
// Each maintenance operation under traffic
// =============================================================================
class blr_test_maint_ops extends blr_test_power;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets = 16;
    cfg.c_ways = 4;
  endfunction

  line_addr_t bg_pool[$];

  // Background traffic on clusters 8 to 15 and the I/O agent, away from set avoid
  function void background(set_t avoid);
    line_addr_t la = 42'h6_0000;
    line_addr_t pool[$];
    while (pool.size() < 96) begin
      if (!(cfg.slice_of(la) == 0 && set_of(la) == avoid)) pool.push_back(la);
      la += 3;
    end
    for (int c = 8; c < CLUSTERS; c++) begin
      env.cl[c].pool = pool;
      env.cl[c].mode = blr_cluster::MODE_RANDOM;
    end
    env.io.pool   = pool;
    env.io.active = 1;
    bg_pool       = pool;
  endfunction

  task automatic dirty(int unsigned c, line_addr_t la);
    store(c, la);
    env.cl[c].evict_line(la);
    wait_line(c, la);
  endtask

  virtual task body();
    longint      cyc;
    line_addr_t  a;
    line_addr_t  b;
    line_addr_t  way_lines[$];
    line_addr_t  p6[$];
    line_addr_t  p7[$];
    int unsigned w0;
    int unsigned r0;
    int unsigned occ;
    int unsigned rd_before[line_addr_t];
    int unsigned wr_before[line_addr_t];
    logic [31:0] d;
    set_t        x = set_t'(77);
    start();
    a = line_of(0, 4000);
    b = line_of(0, 4001);
    while (x == set_of(a) || x == set_of(b)) x++;
    wr(0, IRQ_ENABLE_OFFSET, 32'h8);
    background(x);

    // 1: by address, a dirty and a clean line
    dirty(4, a);
    load(5, b);
    env.cl[5].evict_line(b);
    w0 = writes(a);
    maint_start(0, 1, 0, a);
    maint_wait(0, "clean and invalidate by address", cyc, 1);
    wait_written(a, w0 + 1);
    check(writes(a) == w0 + 1, "the dirty line was not written by the operation by address");
    memory_matches(a, "after the operation by address");
    r0 = reads(a);
    load(5, a);
    check(reads(a) == r0 + 1, "the line cleaned by address still hits");
    w0 = writes(b);
    maint_start(0, 1, 0, b);
    maint_wait(0, "clean and invalidate by address, clean line", cyc);
    check(writes(b) == w0, "a clean line was written to memory");
    r0 = reads(b);
    load(6, b);
    check(reads(b) == r0 + 1, "the clean line invalidated by address still hits");

    // 2: by set and way, three lines in ways 0 to 2 of an empty set
    lines_in_set(0, x, 3, way_lines, 16'h5000);
    foreach (way_lines[i]) dirty(4, way_lines[i]);
    foreach (way_lines[i]) wr_before[way_lines[i]] = writes(way_lines[i]);
    maint_start(0, 2, 0, '0, x, 1);
    maint_wait(0, "clean and invalidate by set and way", cyc);
    wait_written(way_lines[1], wr_before[way_lines[1]] + 1);
    foreach (way_lines[i]) begin
      rd_before[way_lines[i]] = reads(way_lines[i]);
      check(writes(way_lines[i]) == wr_before[way_lines[i]] + (i == 1),
            $sformatf("operation on way 1 of set %0d: way %0d written %0d times", x, i,
                      writes(way_lines[i]) - wr_before[way_lines[i]]));
      load(6, way_lines[i]);
      check(reads(way_lines[i]) == rd_before[way_lines[i]] + (i == 1),
            $sformatf("after the operation on way 1: line of way %0d read from memory %0d times", i,
                      reads(way_lines[i]) - rd_before[way_lines[i]]));
    end
    memory_matches(way_lines[1], "after the operation by set and way");

    // 3: by partition, with a command written while it runs
    for (int i = 0; i < 48; i++) begin
      p6.push_back(line_of(0, 4100 + i));
      p7.push_back(line_of(0, 4200 + i));
    end
    foreach (p6[i]) dirty(6, p6[i]);
    foreach (p7[i]) dirty(7, p7[i]);
    foreach (p6[i]) wr_before[p6[i]] = writes(p6[i]);
    foreach (p7[i]) wr_before[p7[i]] = writes(p7[i]);
    cfg.wr_lat = 300;
    maint_start(0, 3, 6);
    expect_maint_busy(0, "clean and invalidate by partition");
    wr(0, MAINT_ADDR_LO_OFFSET, way_lines[0][31:0]);
    wr(0, MAINT_ADDR_HI_OFFSET, {4'd0, 12'(x), 6'b0, way_lines[0][41:32]});
    wr(0, MAINT_CMD_OFFSET, 32'h2);
    maint_wait(0, "clean and invalidate by partition", cyc);
    cfg.wr_lat = 30;
    foreach (p6[i]) wait_written(p6[i], wr_before[p6[i]] + 1);
    foreach (p6[i]) begin
      check(writes(p6[i]) == wr_before[p6[i]] + 1, $sformatf("partition 6 line 0x%011h not written once", p6[i]));
      memory_matches(p6[i], "after the operation by partition");
    end
    foreach (p7[i]) check(writes(p7[i]) == wr_before[p7[i]], "a line of partition 7 was written");
    part_occ(0, 6, occ);
    check(occ == 0, $sformatf("PART_OCC[6] = %0d after the operation by partition", occ));
    part_occ(0, 7, occ);
    check(occ == p7.size(), $sformatf("PART_OCC[7] = %0d, expected %0d", occ, p7.size()));
    r0 = reads(way_lines[0]);
    load(5, way_lines[0]);
    check(reads(way_lines[0]) == r0, "a command written while busy was not ignored");

    // Values 5 to 7 start nothing
    wr(0, MAINT_CMD_OFFSET, 32'h5);
    rd(0, MAINT_CMD_OFFSET, d);
    check(!d[31], "MAINT_CMD op 5 started an operation");
    env.cycles(50);
    rd(0, IRQ_STATUS_OFFSET, d);
    check(!d[3], "MAINT_CMD op 5 raised IRQ_STATUS[3]");

    // 4: full flush, every LLC line and every SF entry
    // Background traffic keeps running, so wait for these loads only
    foreach (p7[i]) load(4 + i % 4, p7[i], 0);
    foreach (p7[i]) wait_line(4 + i % 4, p7[i]);
    foreach (p7[i]) wr_before[p7[i]] = writes(p7[i]);
    maint_start(0, 4);
    expect_maint_busy(0, "full flush");
    maint_wait(0, "full flush", cyc);
    foreach (p7[i]) wait_written(p7[i], wr_before[p7[i]] + 1);
    // A background line can come back to any cluster through a StashWrite of
    // the I/O agent once the walk has passed its set.
    for (int c = 4; c < 8; c++)
      foreach (env.cl[c].st[la])
        if (cfg.slice_of(la) == 0 && !(la inside {bg_pool}))
          tb_error($sformatf("cluster %0d still holds 0x%011h after the full flush", c, la));
    foreach (p7[i]) begin
      check(writes(p7[i]) == wr_before[p7[i]] + 1, $sformatf("dirty line 0x%011h not written by the full flush",
                                                             p7[i]));
      memory_matches(p7[i], "after the full flush");
      rd_before[p7[i]] = reads(p7[i]);
    end
    foreach (p7[i]) load(5, p7[i]);
    foreach (p7[i]) check(reads(p7[i]) == rd_before[p7[i]] + 1, "a line hit after the full flush");

    for (int c = 8; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_IDLE;
    env.io.active = 0;
    wr(0, IRQ_ENABLE_OFFSET, 32'h0);
    env.final_check();
  endtask
endclass

// =============================================================================
// Base of the tests that inject errors through the RAM models
// =============================================================================
class blr_test_ecc_base extends blr_test_power;

  int unsigned kinds[3] = '{RAM_TAG, RAM_SF, RAM_DATA};

  // Check bits of every way's codeword in one tag or SF row
  task automatic flip_row(int unsigned s, int unsigned kind, set_t set, int unsigned cw, int unsigned first,
                          int unsigned count);
    int unsigned ids[$];
    ram_list(s, kind, ids);
    if (ids.size() == 0) tb_error($sformatf("slice %0d: no RAM of kind %0d found", s, kind));
    foreach (ids[k])
      for (int w = 0; w < WAYS; w++)
        for (int n = 0; n < count; n++) ram_flip(ids[k], row_of(set), w * cw + first + n);
    env.cycles(2);
  endtask

  // The row of a data line is not part of the specification, so every row
  // of every data macro of the slice takes the flip.
  task automatic flip_data(int unsigned s, int unsigned first, int unsigned count);
    int unsigned ids[$];
    ram_list(s, RAM_DATA, ids);
    if (ids.size() == 0) tb_error($sformatf("slice %0d: no data RAM found", s));
    foreach (ids[k])
      for (int r = 0; r < ram_depth[ids[k]]; r++)
        for (int n = 0; n < count; n++) ram_flip(ids[k], r, first + n);
    env.cycles(2);
  endtask

  function bit backdoor_ready();
    int unsigned ids[$];
    for (int s = 0; s < cfg.slices; s++)
      foreach (kinds[k]) begin
        ram_list(s, kinds[k], ids);
        if (ids.size() == 0) begin
          tb_error($sformatf("slice %0d: no RAM of kind %0d found by the power probe, so no error can be injected",
                             s, kinds[k]));
          return 0;
        end
      end
    return 1;
  endfunction

  task automatic expect_log(int unsigned s, int unsigned log, err_type_e t, string when);
    logic [31:0] d;
    rd(s, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * log), d);
    if (!d[0] || d[7:4] != 4'(t))
      tb_error($sformatf("slice %0d %s: log %0d valid %0b type %0d, expected %s", s, when, log, d[0], d[7:4],
                         t.name()));
  endtask

  task automatic clear_logs(int unsigned s);
    for (int k = 0; k < 3; k++) wr(s, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * k), 32'h1);
    wr(s, IRQ_STATUS_OFFSET, 32'h1F);
  endtask

endclass

// =============================================================================
// Tag, SF and data errors, single and double, at the top level
// =============================================================================
class blr_test_ecc extends blr_test_ecc_base;
  virtual task body();
    line_addr_t  q[$];
    line_addr_t  a;
    line_addr_t  v;
    logic [31:0] d;
    int unsigned r0;
    start();
    if (!backdoor_ready()) begin
      env.final_check();
      return;
    end

    // Data single error, slice 0: corrected on read
    lines_in_set(0, set_t'(10), 1, q);
    a = q[0];
    io_write(a, '1);
    clear_logs(0);
    flip_data(0, 3, 1);
    load(1, a);
    check(env.cl[1].cpois[a] == '0, "a corrected data error was delivered as poison");
    expect_log(0, 0, ERR_DATA_CE, "data single error");
    io_write(a, '1);

    // Data double error on a dirty victim, slice 1: poison to memory and to later readers
    lines_in_set(1, set_t'(20), WAYS + 1, q);
    v = q[0];
    io_write(v, '1);
    clear_logs(1);
    flip_data(1, 0, 2);
    for (int i = 1; i <= WAYS; i++) load(i % CLUSTERS, q[i], 0);
    env.wait_quiet();
    check(writes(v) >= 1, "the dirty victim with a double error was not written to memory");
    check(env.mem[1].peek_poison(v)[0] === 1'b1, "the victim reached memory without poison in granule 0");
    expect_log(1, 1, ERR_DATA_UE, "data double error on a dirty victim");
    env.sb.note_mem_poison(v, 8'h01);
    load(0, v);
    check(env.cl[0].cpois.exists(v) && env.cl[0].cpois[v][0], "a reader of the victim did not see the poison");

    // Tag single and double errors, slice 2
    lines_in_set(2, set_t'(30), 1, q);
    a = q[0];
    io_write(a, '1);
    clear_logs(2);
    flip_row(2, RAM_TAG, set_t'(30), TAG_CW, 2, 1);
    r0 = reads(a);
    load(3, a);
    check(reads(a) == r0, "a line with a corrected tag error missed");
    expect_log(2, 0, ERR_TAG_CE, "tag single error");
    rd(2, ERR_LOC_OFFSET, d);
    check(d[11:0] == 12'(30), $sformatf("tag error logged in set %0d, expected 30", d[11:0]));
    clear_logs(2);
    env.cl[3].evict_line(a);
    load(4, a);
    rd(2, ERR_STATUS_OFFSET, d);
    check(!d[0], "the corrected tag row was not written back");

    // A set of another row, because the flips above reach that row in every bank
    lines_in_set(2, set_t'(101), 1, q);
    a = q[0];
    load(5, a);
    env.cl[5].evict_line(a);
    clear_logs(2);
    flip_row(2, RAM_TAG, set_t'(101), TAG_CW, 0, 2);
    r0 = reads(a);
    load(6, a);
    check(reads(a) == r0 + 1, "a line with an uncorrectable tag error still hit");
    expect_log(2, 1, ERR_TAG_UE, "tag double error");

    // SF single and double errors, slice 3
    lines_in_set(3, set_t'(40), 1, q);
    a = q[0];
    load(10, a);
    clear_logs(3);
    flip_row(3, RAM_SF, set_t'(40), SF_CW, 2, 1);
    load(11, a);
    expect_log(3, 0, ERR_SF_CE, "SF single error");
    expect_state(10, a, ST_S, "unique holder after a corrected SF error and a ReadShared");

    lines_in_set(3, set_t'(141), 1, q);
    a = q[0];
    load(12, a);
    env.cl[12].evict_line(a);
    clear_logs(3);
    flip_row(3, RAM_SF, set_t'(141), SF_CW, 0, 2);
    env.sb.home.forget_holders(a);
    load(13, a);
    expect_log(3, 1, ERR_SF_UE, "SF double error");

    for (int s = 0; s < cfg.slices; s++) clear_logs(s);
    env.final_check();
  endtask
endclass
