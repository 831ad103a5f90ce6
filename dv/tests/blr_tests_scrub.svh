// =============================================================================
// blr_tests_scrub.svh : patrol scrub and scrub repair at the top level
// =============================================================================

// =============================================================================
// Scrub helpers: registers, error logs, bounds and the RAM backdoor
// =============================================================================
class blr_scrub_kit;

  // The specification gives one valid line per SCRUB_INTVL cycles, but not
  // the cost of stepping over sets that hold no valid line or of a scrub pass
  // that is replayed. The bounds allow 8 cycles per set stepped and 512 cycles
  // for replays and for polling the log over APB. A read may come 64 cycles
  // early, for a bank queue that delayed the read before it.
  localparam int unsigned STEP_CYCLES = 8;
  localparam int unsigned ALLOWANCE   = 512;
  localparam int unsigned EARLY       = 64;

  typedef struct {
    bit          valid;
    bit          overflow;
    err_type_e   etype;
    int unsigned syndrome;
    int unsigned count;
    line_addr_t  la;
    int unsigned set;
    int unsigned way;
  } log_t;

  blr_env      env;
  int unsigned interval[4];

  function new(blr_env env);
    this.env = env;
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

  // alloc_en and stash_en stay at their reset values
  task automatic scrub_on(int unsigned s, int unsigned cycles);
    interval[s] = cycles;
    wr(s, SCRUB_INTVL_OFFSET, 32'(cycles));
    wr(s, CTRL_OFFSET, 32'h7);
  endtask

  task automatic scrub_off(int unsigned s);
    wr(s, CTRL_OFFSET, 32'h3);
  endtask

  // ===========================================================================
  // Bounds
  // ===========================================================================
  // Every one of n valid lines read once, from any phase of the walk
  function longint walk_bound(int unsigned s, int unsigned lines);
    return longint'(lines + 1) * interval[s] + SETS * STEP_CYCLES + ALLOWANCE;
  endfunction

  // Two consecutive scrub reads
  function longint gap_bound(int unsigned s, int unsigned sets_stepped);
    return longint'(interval[s]) + sets_stepped * STEP_CYCLES + ALLOWANCE;
  endfunction

  // ===========================================================================
  // Error logs
  // ===========================================================================
  task automatic read_log(int unsigned s, int unsigned k, output log_t l);
    logic [31:0] d;
    logic [11:0] base = 12'(ERR_STATUS_STRIDE * k);
    rd(s, ERR_STATUS_OFFSET + base, d);
    l.valid    = d[0];
    l.overflow = d[1];
    l.etype    = err_type_e'(d[7:4]);
    l.syndrome = d[15:8];
    l.count    = d[31:16];
    rd(s, ERR_ADDR_LO_OFFSET + base, d);
    l.la[31:0] = d;
    rd(s, ERR_ADDR_HI_OFFSET + base, d);
    l.la[41:32] = d[9:0];
    rd(s, ERR_LOC_OFFSET + base, d);
    l.set = d[11:0];
    l.way = d[19:16];
  endtask

  task automatic clear_log(int unsigned s, int unsigned k);
    wr(s, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * k), 32'h1);
  endtask

  // Polls log k until it holds an error. took is -1 when limit passes first.
  task automatic wait_log(int unsigned s, int unsigned k, longint limit, output log_t l, output longint took);
    logic [31:0] d;
    longint      t0 = tb_cycle;
    took = -1;
    forever begin
      rd(s, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * k), d);
      if (d[0]) begin
        took = tb_cycle - t0;
        break;
      end
      if (tb_cycle - t0 > limit) break;
      env.cycles(8);
    end
    read_log(s, k, l);
  endtask

  // Class, line address, set and way of the first error
  function void expect_error(int unsigned s, log_t l, err_type_e t, line_addr_t la, int way, string when);
    if (!l.valid) begin
      tb_error($sformatf("slice %0d %s: no error logged", s, when));
      return;
    end
    if (l.etype != t)
      tb_error($sformatf("slice %0d %s: logged type %0d, expected %s", s, when, l.etype, t.name()));
    if (l.la != la)
      tb_error($sformatf("slice %0d %s: logged line 0x%011h, expected 0x%011h", s, when, l.la, la));
    if (l.set != set_of(la))
      tb_error($sformatf("slice %0d %s: logged set %0d, expected %0d", s, when, l.set, set_of(la)));
    if (way >= 0 && l.way != way)
      tb_error($sformatf("slice %0d %s: logged way %0d, expected %0d", s, when, l.way, way));
  endfunction

  // ===========================================================================
  // Array layout and backdoor
  // ===========================================================================
  // The replacement rule fills an empty set from way 0 upwards, and the tag
  // array must agree before a row is chosen from it
  task automatic expect_way(int unsigned s, line_addr_t la, int way, string when);
    int w;
    arrays_read(env, s, set_of(la));
    w = llc_way_of(s, la);
    if (w != way)
      tb_error($sformatf("slice %0d %s: 0x%011h is in LLC way %0d by the tag array, the replacement rule gives %0d",
                         s, when, la, w, way));
  endtask

  function int data_ram(int unsigned s, set_t set, int unsigned way);
    return ram_find(s, RAM_DATA, set % BANKS, way / 4);
  endfunction

  function int unsigned data_row(set_t set, int unsigned way);
    return 4 * (set >> BANK_W) + way % 4;
  endfunction

  function int tag_ram(int unsigned s, set_t set);
    return ram_find(s, RAM_TAG, set % BANKS);
  endfunction

  function int sf_ram(int unsigned s, set_t set);
    return ram_find(s, RAM_SF, set % BANKS);
  endfunction

  function int unsigned set_row(set_t set);
    return set >> BANK_W;
  endfunction

  task automatic backdoor(int id, int unsigned row, output ram_row_t value);
    longint t0 = tb_cycle;
    value = '0;
    if (id < 0) begin
      tb_error("backdoor read of a RAM that the power probe did not find");
      return;
    end
    ram_read_cycle[id].delete(row);
    ram_read(id, row);
    while (!ram_read_cycle[id].exists(row)) begin
      env.cycles(1);
      if (tb_cycle - t0 > 20) begin
        tb_error($sformatf("backdoor read of %s row %0d not served", ram_path[id], row));
        return;
      end
    end
    value = ram_read_value[id][row];
  endtask

  task automatic flip(int id, int unsigned row, int unsigned bit_index);
    if (id < 0) begin
      tb_error("bit flip into a RAM that the power probe did not find");
      return;
    end
    ram_flip(id, row, bit_index);
    env.cycles(2);
  endtask

  // Polls a row until it equals want. took is -1 when limit passes first.
  task automatic wait_row(int id, int unsigned row, ram_row_t want, longint limit, output longint took);
    ram_row_t now;
    longint   t0 = tb_cycle;
    took = -1;
    forever begin
      backdoor(id, row, now);
      if (now === want) begin
        took = tb_cycle - t0;
        return;
      end
      if (tb_cycle - t0 > limit) return;
      env.cycles(16);
    end
  endtask

  // Valid LLC lines of a slice, from the tag array as last read
  function int unsigned valid_lines(int unsigned s);
    int unsigned n = 0;
    for (int set = 0; set < SETS; set++)
      for (int w = 0; w < WAYS; w++) if (tag_entry_at(s, set_t'(set), w).valid === 1'b1) n++;
    return n;
  endfunction

endclass

// =============================================================================
// Base of the directed scrub tests
// =============================================================================
class blr_test_scrub_base extends blr_test_ecc_base;

  blr_scrub_kit kit;

  task start();
    super.start();
    kit = new(env);
  endtask

endclass

// =============================================================================
// Corrected data error: logged, repaired, and writes behind the repair kept
// =============================================================================
class blr_test_maint_scrub extends blr_test_scrub_base;
  virtual task body();
    line_addr_t         q[$];
    line_addr_t         a;
    set_t               set = set_t'(50);
    logic [31:0]        d;
    ram_row_t           clean;
    int                 id;
    int unsigned        row;
    int unsigned        r0;
    longint             took;
    blr_scrub_kit::log_t l;
    start();
    if (!backdoor_ready()) begin
      env.final_check();
      return;
    end
    lines_in_set(0, set, 1, q);
    a = q[0];
    io_write(a, '1);
    kit.expect_way(0, a, 0, "first line of an empty set");
    id  = kit.data_ram(0, set, 0);
    row = kit.data_row(set, 0);
    clear_logs(0);
    kit.scrub_on(0, 8);

    // The scrub alone finds the error and repairs the line, as nothing else reads it
    kit.backdoor(id, row, clean);
    kit.flip(id, row, 5);
    kit.wait_log(0, 0, kit.walk_bound(0, 1), l, took);
    check(l.valid && l.etype == ERR_DATA_CE, "the scrub logged no corrected data error");
    kit.expect_error(0, l, ERR_DATA_CE, a, 0, "corrected data error found by the scrub");
    $display("RESULT scrub_ce_logged_cycles %0d bound %0d", took, kit.walk_bound(0, 1));
    kit.wait_row(id, row, clean, kit.walk_bound(0, 1), took);
    check(took >= 0, "the backdoor row still holds the flipped bit, so the scrub wrote no repair");
    clear_logs(0);
    env.cycles(kit.walk_bound(0, 1));
    rd(0, ERR_STATUS_OFFSET, d);
    check(!d[0], "the line still has its error after the scrub repair");
    r0 = reads(a);
    load(1, a);
    check(reads(a) == r0, "the repaired line missed in the LLC");
    evict(1, a);

    // Each round breaks the row again, then writes while the scrub finds it.
    // A read after the write's Comp must see the write, so a repair ordered
    // ahead of it and landing late is caught by that read or the next round's.
    for (int round = 0; round < 24; round++) begin
      flip_data(0, 5 + round % 60, 1);
      env.cycles(urand(0, 40));
      io_write(a, round % 3 == 0 ? env.io.rand_be() : '1, -1, 0);
      if (round % 2) load(round % CLUSTERS, a, 0);
      io_wait(a);
      wait_line(round % CLUSTERS, a);
      env.cycles(urand(0, 20));
      evict(round % CLUSTERS, a);
      env.cycles(4 * kit.interval[0]);
      load((round + 8) % CLUSTERS, a);
      evict((round + 8) % CLUSTERS, a);
    end
    env.wait_quiet();
    rd(0, ERR_STATUS_OFFSET, d);
    $display("COVER scrub_rounds_ce_count %0d", d[31:16]);

    // Once the writes stop, a new error is repaired in place
    kit.backdoor(id, row, clean);
    kit.flip(id, row, 7);
    kit.wait_row(id, row, clean, kit.walk_bound(0, 1), took);
    check(took >= 0, "the scrub did not repair the line after the racing writes");
    wr(0, CTRL_OFFSET, 32'h3);
    load(0, a);
    env.final_check();
  endtask
endclass

// =============================================================================
// Uncorrectable data error found by the scrub stays poisoned
// =============================================================================
class blr_test_scrub_ue extends blr_test_scrub_base;
  virtual task body();
    line_addr_t          q[$];
    line_addr_t          a;
    set_t                set = set_t'(60);
    int                  id;
    int unsigned         row;
    int unsigned         r0;
    longint              p0;
    longint              took;
    blr_scrub_kit::log_t l;
    start();
    if (!backdoor_ready()) begin
      env.final_check();
      return;
    end
    lines_in_set(1, set, 1, q);
    a = q[0];
    io_write(a, '1);
    kit.expect_way(1, a, 0, "first line of an empty set");
    id  = kit.data_ram(1, set, 0);
    row = kit.data_row(set, 0);
    clear_logs(1);
    kit.scrub_on(1, 8);

    // Two data bits of granule 3
    kit.flip(id, row, GRAN_CW * 3 + 10);
    kit.flip(id, row, GRAN_CW * 3 + 11);
    kit.wait_log(1, 1, kit.walk_bound(1, 1), l, took);
    kit.expect_error(1, l, ERR_DATA_UE, a, 0, "uncorrectable data error found by the scrub");
    $display("RESULT scrub_ue_logged_cycles %0d bound %0d", took, kit.walk_bound(1, 1));
    kit.read_log(1, 0, l);
    check(!l.valid, $sformatf("the double error was also logged as corrected (type %0d)", l.etype));

    // Later scrub reads of the line leave the granule poisoned
    env.cycles(2 * kit.walk_bound(1, 1));
    env.sb.note_mem_poison(a, 8'h08);
    r0 = reads(a);
    p0 = env.cl[2].poison_seen;
    load(2, a);
    check(reads(a) == r0, "the line with the uncorrectable error was not kept in the LLC");
    check(env.cl[2].cpois.exists(a) && env.cl[2].cpois[a] == 8'h08,
          $sformatf("read after the scrub found the double error: poison %02h, expected 08",
                    env.cl[2].cpois.exists(a) ? env.cl[2].cpois[a] : 8'h00));
    check(env.cl[2].poison_seen == p0 + 1, "no CompData with RESP_DERR for the poisoned line");
    evict(2, a);
    kit.scrub_off(1);
    env.final_check();
  endtask
endclass

// =============================================================================
// Tag and SF single errors in a set that the scrub reads
// =============================================================================
class blr_test_scrub_tag_sf extends blr_test_scrub_base;

  function longint snoops_of(int unsigned c);
    return env.cl[c].snoops_seen[0] + env.cl[c].snoops_seen[1] + env.cl[c].snoops_seen[2];
  endfunction

  // One line held in E by cluster holder, a flip in way 0 of its tag or SF
  // codeword, and the line and its holder unchanged after the correction
  task automatic one(int unsigned s, set_t set, bit sf, int unsigned holder);
    line_addr_t          q[$];
    line_addr_t          a;
    ram_row_t            clean;
    int                  id;
    int unsigned         row = kit.set_row(set);
    int unsigned         r0;
    int unsigned         w0;
    longint              n0;
    longint              took;
    longint              cyc;
    err_type_e           t = sf ? ERR_SF_CE : ERR_TAG_CE;
    string               what;
    blr_scrub_kit::log_t l;
    what = "tag";
    if (sf) what = "SF";
    lines_in_set(s, set, 1, q);
    a = q[0];
    io_write(a, '1);
    load(holder, a);
    expect_state(holder, a, ST_E, "only holder");
    kit.expect_way(s, a, 0, "first line of an empty set");
    if (sf_way_of(s, a) != 0)
      tb_error($sformatf("slice %0d: SF entry of 0x%011h in way %0d by the SF array, expected 0", s, a, sf_way_of(s, a)));
    id = sf ? kit.sf_ram(s, set) : kit.tag_ram(s, set);
    kit.backdoor(id, row, clean);
    clear_logs(s);
    n0 = snoops_of(holder);
    kit.scrub_on(s, 8);
    kit.flip(id, row, 2);
    kit.wait_log(s, 0, kit.walk_bound(s, 1), l, took);
    kit.expect_error(s, l, t, a, 0, $sformatf("%s single error in a set the scrub reads", what));
    $display("RESULT scrub_%s_ce_logged_cycles %0d bound %0d", what.tolower(), took, kit.walk_bound(s, 1));
    kit.wait_row(id, row, clean, kit.walk_bound(s, 1), took);
    check(took >= 0, $sformatf("slice %0d: the corrected %s row was not written back", s, what));
    kit.scrub_off(s);

    // Same holder, same LLC way, still dirty
    check(snoops_of(holder) == n0, $sformatf("slice %0d: the holder was snooped after the %s correction", s, what));
    expect_state(holder, a, ST_E, $sformatf("after the %s correction", what));
    kit.expect_way(s, a, 0, $sformatf("after the %s correction", what));
    r0 = reads(a);
    load(holder + 1, a);
    check(reads(a) == r0, $sformatf("slice %0d: the line missed after the %s correction", s, what));
    expect_state(holder, a, ST_S, $sformatf("unique holder after the %s correction and a ReadShared", what));
    w0 = writes(a);
    maint_start(s, 1, 0, a);
    maint_wait(s, "clean and invalidate by address", cyc);
    wait_written(a, w0 + 1);
    check(writes(a) == w0 + 1, $sformatf("slice %0d: the line was not dirty after the %s correction", s, what));
    memory_matches(a, $sformatf("after the %s correction", what));
  endtask

  virtual task body();
    start();
    if (!backdoor_ready()) begin
      env.final_check();
      return;
    end
    one(2, set_t'(70), 0, 5);
    one(3, set_t'(80), 1, 9);
    env.final_check();
  endtask
endclass

// =============================================================================
// Walk order and interval over a few lines
// =============================================================================
class blr_test_scrub_walk extends blr_test_scrub_base;

  int unsigned interval = 1024;
  int unsigned walks    = 3;

  virtual task body();
    set_t        sets[3]  = '{set_t'(8), set_t'(9), set_t'(200)};
    int unsigned count[3] = '{3, 2, 1};
    line_addr_t  q[$];
    line_addr_t  lines[$];
    int unsigned line_set[$];
    int unsigned line_way[$];
    data_read_t  seen[$];
    longint      t_on;
    longint      gap_min = -1;
    longint      gap_max = 0;
    int unsigned n;
    int unsigned reads_of_line[$];
    start();
    foreach (sets[i]) begin
      lines_in_set(0, sets[i], count[i], q);
      foreach (q[j]) begin
        io_write(q[j], '1);
        kit.expect_way(0, q[j], j, "lines filling an empty set");
        lines.push_back(q[j]);
        line_set.push_back(sets[i]);
        line_way.push_back(j);
        reads_of_line.push_back(0);
      end
    end
    n = lines.size();
    env.wait_quiet();

    // Record data-array reads of slice 0 while nothing else runs
    data_read_log.delete();
    data_read_log_on = 1;
    kit.scrub_on(0, interval);
    t_on = tb_cycle;
    while (seen.size() < walks * n + 1 && tb_cycle - t_on < walks * kit.walk_bound(0, n)) begin
      env.cycles(64);
      while (data_read_log.size() != 0) begin
        data_read_t r = data_read_log.pop_front();
        if (r.slice == 0) seen.push_back(r);
      end
    end
    kit.scrub_off(0);
    data_read_log_on = 0;
    $display("RESULT scrub_walk_reads %0d in %0d cycles, interval %0d, lines %0d", seen.size(), tb_cycle - t_on,
             interval, n);
    check(seen.size() >= walks * n + 1,
          $sformatf("the scrub read %0d lines in %0d cycles, expected %0d walks of %0d lines", seen.size(),
                    tb_cycle - t_on, walks, n));
    if (seen.size() == 0) begin
      env.final_check();
      return;
    end
    check(seen[0].cycle - t_on <= kit.walk_bound(0, n),
          $sformatf("first scrub read %0d cycles after the enable, bound %0d", seen[0].cycle - t_on,
                    kit.walk_bound(0, n)));

    // Each read is the next valid line in set and way order, one interval on
    for (int i = 0; i < seen.size(); i++) begin
      int          at   = -1;
      int          prev = -1;
      int unsigned stepped;
      longint      gap;
      for (int k = 0; k < n; k++)
        if (line_set[k] == seen[i].set && line_way[k] == seen[i].way) at = k;
      if (at < 0) begin
        tb_error($sformatf("scrub read set %0d way %0d, which holds no valid line", seen[i].set, seen[i].way));
        continue;
      end
      reads_of_line[at]++;
      if (i == 0) continue;
      for (int k = 0; k < n; k++)
        if (line_set[k] == seen[i-1].set && line_way[k] == seen[i-1].way) prev = k;
      if (prev < 0) continue;
      if (at != (prev + 1) % n)
        tb_error($sformatf("scrub read set %0d way %0d after set %0d way %0d, expected set %0d way %0d",
                           seen[i].set, seen[i].way, seen[i-1].set, seen[i-1].way, line_set[(prev + 1) % n],
                           line_way[(prev + 1) % n]));
      stepped = (seen[i].set + SETS - seen[i-1].set) % SETS;
      if (stepped == 0 && at <= prev) stepped = SETS;
      gap = seen[i].cycle - seen[i-1].cycle;
      if (gap_min < 0 || gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
      if (gap + blr_scrub_kit::EARLY < interval || gap > kit.gap_bound(0, stepped))
        tb_error($sformatf("scrub reads of set %0d way %0d and set %0d way %0d are %0d cycles apart, expected %0d to %0d",
                           seen[i-1].set, seen[i-1].way, seen[i].set, seen[i].way, gap, interval - blr_scrub_kit::EARLY,
                           kit.gap_bound(0, stepped)));
    end
    foreach (reads_of_line[k])
      check(reads_of_line[k] >= walks, $sformatf("line of set %0d way %0d read %0d times in %0d walks",
                                                 line_set[k], line_way[k], reads_of_line[k], walks));
    $display("RESULT scrub_walk_gap_cycles min %0d max %0d interval %0d", gap_min, gap_max, interval);
    env.final_check();
  endtask
endclass

// =============================================================================
// Random traffic with single flips in valid lines and the scrub on
// =============================================================================
class blr_test_scrub_random extends blr_test_random;

  blr_scrub_kit kit;
  int unsigned  interval = 32;
  bit           injecting;
  int unsigned  flips;
  int unsigned  skipped_poison;
  logic [7:0]   flipped[int unsigned];

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops = 3000;
  endfunction

  function int unsigned key_of(int unsigned s, set_t set, int unsigned way);
    return (s << 16) | (int'(set) << 4) | way;
  endfunction

  // One flip every 50 to 150 cycles into a granule of a hot line that is in
  // the LLC and has not had a flip there, so no granule collects two. Lines
  // that may hold poison from memory are left alone, because a flip on top of
  // poison need not decode as a single error.
  task automatic inject();
    while (injecting) begin
      line_addr_t  la = hot[urand(0, hot.size() - 1)];
      int unsigned s  = cfg.slice_of(la);
      set_t        set = set_of(la);
      int          w;
      env.cycles(urand(50, 150));
      if (!injecting) break;
      arrays_read(env, s, set);
      w = llc_way_of(s, la);
      if (w >= 0) begin
        int unsigned key = key_of(s, set, w);
        int unsigned g   = urand(0, GRANULES - 1);
        if (!flipped.exists(key)) flipped[key] = '0;
        for (int k = 0; k < GRANULES && flipped[key][g]; k++) g = (g + 1) % GRANULES;
        if (env.sb.gold.exists(la) && env.sb.gold[la].maybe_poison != '0) skipped_poison++;
        else if (!flipped[key][g]) begin
          kit.flip(kit.data_ram(s, set, w), kit.data_row(set, w), GRAN_CW * g + urand(0, GRAN_CW - 1));
          flipped[key][g] = 1'b1;
          flips++;
        end
      end
    end
  endtask

  virtual task body();
    longint share;
    longint ce = 0;
    longint wait_cycles = 0;
    int unsigned unrepaired = 0;
    int unsigned checked = 0;
    start();
    make_pool();
    start_scoreboards();
    kit = new(env);
    for (int s = 0; s < cfg.slices; s++)
      if (kit.data_ram(s, set_t'(0), 0) < 0) tb_error($sformatf("slice %0d: no data RAM found, so no error can be injected", s));
    for (int s = 0; s < cfg.slices; s++) begin
      for (int k = 0; k < 3; k++) kit.clear_log(s, k);
      kit.scrub_on(s, interval);
    end
    injecting = 1;
    fork
      inject();
    join_none
    share = cfg.ops;
    traffic(share / 2);
    storm_traffic(share / 4);
    traffic(share - share / 2 - share / 4);
    injecting = 0;
    env.stop_traffic();

    // Every flipped row that still holds a valid line is repaired within a walk
    for (int s = 0; s < cfg.slices; s++) begin
      longint b;
      arrays_read(env, s);
      b = kit.walk_bound(s, kit.valid_lines(s));
      if (b > wait_cycles) wait_cycles = b;
    end
    env.cycles(wait_cycles);
    for (int s = 0; s < cfg.slices; s++) arrays_read(env, s);

    // A repaired row decodes with no single-bit error left in any granule
    foreach (flipped[key]) begin
      int unsigned        s   = key >> 16;
      set_t               set = set_t'(key >> 4);
      int unsigned        w   = key % 16;
      logic [LINE_CW-1:0] row = array_data[s][set % BANKS][w / 4][kit.data_row(set, w)];
      int unsigned        left = 0;
      if (tag_entry_at(s, set, w).valid !== 1'b1) continue;
      checked++;
      for (int g = 0; g < GRANULES; g++) begin
        logic [63:0] d = row[GRAN_CW*g+:64];
        if (ecc_decode(d, row[GRAN_CW*g+64+:8], 64, 8, 1) == ECC_CORRECTED) left++;
      end
      if (left != 0) begin
        unrepaired++;
        tb_error($sformatf("slice %0d set %0d way %0d: %0d granules still hold a single-bit error %0d cycles after traffic stopped",
                           s, set, w, left, wait_cycles));
      end
    end
    for (int s = 0; s < cfg.slices; s++) begin
      blr_scrub_kit::log_t l;
      kit.read_log(s, 0, l);
      ce += l.count;
      kit.scrub_off(s);
    end
    $display("COUNT %-20s %0d", "SCRUB_FLIPS", flips);
    $display("COUNT %-20s %0d", "SCRUB_CE_LOGGED", ce);
    $display("COUNT %-20s %0d of %0d rows checked", "SCRUB_UNREPAIRED", unrepaired, checked);
    $display("COUNT %-20s %0d", "SCRUB_SKIPPED_POISON", skipped_poison);
    check(flips != 0, "no bit was flipped");
    check(ce != 0, "no corrected error was logged");
    check(checked != 0, "no flipped row still held a valid line at the end");
    env.final_check();
    partition_checks("at the end");
    env.check_counts();
  endtask

endclass

// =============================================================================
// Gated ways see no enable with the scrub running
// =============================================================================
class blr_test_scrub_gated extends blr_test_random;

  blr_scrub_kit kit;
  int unsigned  interval = 16;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.lines              = 1024;
    cfg.ops                = 2000;
    cfg.stash_both_answers = 0;
  endfunction

  virtual task body();
    bit              ok;
    longint unsigned acc0[RAM_MAX];
    longint unsigned gated0[RAM_MAX];
    longint unsigned quiet0[RAM_MAX];
    longint          t0;
    longint          quiet = 0;
    start();
    make_pool();
    kit = new(env);
    check(ram_count != 0, "no data-array RAM wrapper found by the power probe");
    for (int s = 0; s < cfg.slices; s++) kit.scrub_on(s, interval);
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
    for (int c = 0; c < CLUSTERS; c++) env.cl[c].mode = blr_cluster::MODE_RANDOM;
    begin
      longint target = total_completed() + cfg.ops;
      while (total_completed() < target) env.cycles(100);
    end
    env.stop_traffic();

    // Only the scrub reads the data array from here on
    for (int s = 0; s < cfg.slices; s++) begin
      longint b;
      arrays_read(env, s);
      b = kit.walk_bound(s, kit.valid_lines(s));
      if (b > quiet) quiet = b;
    end
    for (int i = 0; i < ram_count; i++) quiet0[i] = ram_access[i];
    env.cycles(quiet);

    for (int s = 0; s < cfg.slices; s++) begin
      int unsigned     ids[$];
      int unsigned     gated = 0;
      longint unsigned gated_en = 0;
      longint unsigned scrub_en = 0;
      ram_list(s, RAM_DATA, ids);
      foreach (ids[k]) begin
        int unsigned i = ids[k];
        bit          g = ram_gated_cycles[i] - gated0[i] >= longint'(tb_cycle - t0) - 4;
        if (g) begin
          gated++;
          gated_en += ram_access[i] - acc0[i];
        end else scrub_en += ram_access[i] - quiet0[i];
      end
      if (env.pmu[s].state != PWR_WAYS_REDUCED) begin
        tb_error($sformatf("slice %0d not in WAYS_REDUCED, so the gated enables were not measured", s));
        continue;
      end
      $display("RESULT scrub_gated_way_enables_slice%0d %0d target 0 (gated macros %0d of %0d, scrub enables %0d in %0d quiet cycles)",
               s, gated_en, gated, ids.size(), scrub_en, quiet);
      if (gated != 8)
        tb_error($sformatf("slice %0d: %0d data way-group macros gated in WAYS_REDUCED, expected 8", s, gated));
      if (gated_en != 0) tb_error($sformatf("slice %0d: gated ways saw %0d enables with the scrub on", s, gated_en));
      if (scrub_en == 0)
        tb_error($sformatf("slice %0d: no data-array enable in %0d quiet cycles, so the scrub was not running", s,
                           quiet));
    end
    for (int s = 0; s < cfg.slices; s++) begin
      kit.scrub_off(s);
      if (env.pmu[s].state != PWR_ON) env.pmu[s].request_checked(PWR_ON, PMU_ACCEPT, ok);
    end
    env.final_check();
  endtask

endclass
