// =============================================================================
// blr_tests_part.svh : partition and stash tests with their scoreboards
// =============================================================================

class blr_test_part extends blr_test_random;

  // No memory errors: a poisoned or lost line would hide the data checks
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.rerr_pm            = 0;
    cfg.berr_pm            = 0;
    cfg.stash_both_answers = 0;
  endfunction

  task start_part();
    start();
    start_scoreboards();
  endtask

  // Traffic stopped, links and memories quiet, then both scoreboards
  task quiet_check(string when);
    env.stop_traffic();
    env.cycles(20);
    qsb.check(when);
    ssb.check(when);
  endtask

  task end_checks();
    env.final_check();
    quiet_check("at the end");
    ssb.running = 0;
    ssb.report();
    $display("COVER quota_checks             %0d", qsb.checks);
    $display("COVER quota_lines_counted      %0d", qsb.lines_seen);
  endtask

  // LLC way of la as last read by settle
  function int way_of(int unsigned s, line_addr_t la);
    return llc_way_of(s, la);
  endfunction

  // Quiet, then the arrays of every slice read through the backdoor
  task settle();
    env.wait_quiet();
    for (int s = 0; s < cfg.slices; s++) arrays_read(env, s);
  endtask

  task wait_mem_read(int unsigned s, line_addr_t la, int unsigned limit = 5000);
    longint t0 = tb_cycle;
    forever begin
      foreach (env.mem[s].rd_pend[i]) if (env.mem[s].rd_pend[i].la == la) return;
      env.cycles(1);
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("memory %0d: no read of 0x%011h in %0d cycles", s, la, limit));
        return;
      end
    end
  endtask

  function bit mem_read_pending(int unsigned s, line_addr_t la);
    foreach (env.mem[s].rd_pend[i]) if (env.mem[s].rd_pend[i].la == la) return 1;
    return env.mem[s].r_active && env.mem[s].r_cur.la == la;
  endfunction

  virtual task body();
    start_part();
    end_checks();
  endtask

endclass

// =============================================================================
// Random traffic while masks, quotas and the stash partition change
// =============================================================================
class blr_test_part_random extends blr_test_part;

  int unsigned phases = 6;
  bit          busy;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.ops                = 3000;
    cfg.io_issue_pm        = 120;
    cfg.stash_pm           = 500;
    cfg.stash_both_answers = 1;
    void'($value$plusargs("phases=%d", phases));
  endfunction

  function logic [WAYS-1:0] rand_mask();
    case (urand(0, 9))
      0:       return '0;
      1, 2:    return '1;
      3:       return WAYS'(1) << urand(0, WAYS - 1);
      default: return WAYS'($urandom);
    endcase
  endfunction

  function int unsigned rand_quota();
    case (urand(0, 7))
      0:       return 0;
      1, 2:    return urand(1, 8);
      3, 4:    return urand(9, 64);
      default: return 32768;
    endcase
  endfunction

  // Partitions in use: clusters 0 to 15, the I/O agent's 1, and the stash
  // partition, which every slice starts at 31
  task reprogram();
    while (busy) begin
      int unsigned s = urand(0, 3);
      int unsigned p = chance(200) ? 31 : urand(0, CLUSTERS - 1);
      env.cycles(urand(20, 300));
      case (urand(0, 4))
        0, 1: qsb.set_mask(s, p, rand_mask());
        2, 3: qsb.set_quota(s, p, rand_quota());
        default: env.apb[s].write(STASH_PART_OFFSET, chance(500) ? 32'd31 : 32'(urand(0, PARTS - 1)));
      endcase
    end
  endtask

  virtual task body();
    start_part();
    make_pool();
    for (int ph = 0; ph < phases; ph++) begin
      busy = 1;
      fork
        begin
          traffic(cfg.ops / phases);
          busy = 0;
        end
        reprogram();
      join
      quiet_check($sformatf("after phase %0d", ph));
    end
    end_checks();
  endtask

endclass

// =============================================================================
// Way mask shrinking while a fill to the removed way is in flight
// =============================================================================
class blr_test_part_mask_shrink extends blr_test_part;

  virtual task body();
    line_addr_t  q[$];
    int unsigned s = 0;
    int unsigned p = 2;
    longint      reads0;
    tag_entry_t  e;
    start_part();
    lines_in_set(s, set_t'(10), 3, q);

    // Fill of way 0, the lowest invalid way, held in memory
    cfg.rd_lat = 400;
    load(p, q[0], 0);
    wait_mem_read(s, q[0]);
    qsb.set_mask(s, p, 16'hFFFE);
    check(mem_read_pending(s, q[0]), "the fill was no longer in flight when the mask shrank");
    wait_line(p, q[0]);
    cfg.rd_lat = 40;
    settle();
    check(way_of(s, q[0]) == 0, $sformatf("fill in flight ended in way %0d, not its reserved way 0", way_of(s, q[0])));
    qsb.check("after the fill");

    // The line outside the new mask still hits and keeps its partition
    env.cl[p].evict_line(q[0]);
    reads0 = env.mem[s].reads;
    load(3, q[0]);
    settle();
    check(env.mem[s].reads == reads0, "a line outside its partition's new mask missed");
    if (way_of(s, q[0]) >= 0) begin
      e = tag_entry_at(s, set_of(q[0]), way_of(s, q[0]));
      check(e.part == p, $sformatf("line hit by another partition moved to partition %0d", e.part));
    end

    // The next miss of the partition takes way 1
    load(p, q[1]);
    settle();
    check(way_of(s, q[1]) == 1, $sformatf("miss under mask FFFE allocated way %0d, expected 1", way_of(s, q[1])));

    // Empty mask: served without allocation
    qsb.set_mask(s, p, 16'h0000);
    load(p, q[2]);
    settle();
    check(way_of(s, q[2]) < 0, "miss with an empty mask allocated");
    qsb.check("after the empty mask");
    end_checks();
  endtask

endclass

// =============================================================================
// Quota reached with every way of the set owned by other partitions
// =============================================================================
class blr_test_part_quota_full_set extends blr_test_part;

  virtual task body();
    line_addr_t  q[$];
    tag_entry_t  prior[WAYS];
    int unsigned s = 1;
    int unsigned a = 5;
    int unsigned b = 6;
    int          own_way;
    longint      reads0;
    start_part();
    lines_in_set(s, set_t'(30), WAYS + 2, q);

    // Partition a at its quota of two lines in other sets
    qsb.set_quota(s, a, 2);
    load(a, line_of(s, 500));
    load(a, line_of(s, 501));
    settle();
    check(way_of(s, line_of(s, 500)) >= 0 && way_of(s, line_of(s, 501)) >= 0,
          "partition below its quota did not allocate");

    // Partition b owns the whole set
    for (int i = 0; i < WAYS; i++) load(b, q[i]);
    settle();
    for (int w = 0; w < WAYS; w++) begin
      prior[w] = tag_entry_at(s, set_t'(30), w);
      check(prior[w].valid && prior[w].part == b, $sformatf("way %0d of the full set is not partition %0d's", w, b));
    end
    qsb.check("with the set full");

    // Partition a at quota, none of its lines in the set: no allocation
    reads0 = env.mem[s].reads;
    load(a, q[WAYS]);
    settle();
    check(way_of(s, q[WAYS]) < 0, "partition at its quota allocated in a set with none of its lines");
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t e = tag_entry_at(s, set_t'(30), w);
      check(e.valid == prior[w].valid && e.part == prior[w].part && e.tag == prior[w].tag,
            $sformatf("way %0d changed by a partition at its quota: valid %0b part %0d tag %h, was valid %0b part %0d tag %h",
                      w, e.valid, e.part, e.tag, prior[w].valid, prior[w].part, prior[w].tag));
      check(e.rrpv == prior[w].rrpv,
            $sformatf("way %0d of another partition aged by a pass with no candidate: rrpv %0d, was %0d",
                      w, e.rrpv, prior[w].rrpv));

      // The miss also needs an SF way, so it evicts the SF entry of one of
      // b's lines. That line had the unique bit and is resident, so its way
      // is marked dirty for the BI (section 5.8), and only that way.
      if (e.dirty != prior[w].dirty)
        check(e.dirty && sf_way_of(s, addr_of(e.tag, set_t'(30))) < 0,
              $sformatf("way %0d of another partition changed its dirty bit to %0b, and its line was not the SF victim",
                        w, e.dirty));
    end
    env.cl[a].evict_line(q[WAYS]);
    load(a, q[WAYS]);
    settle();
    check(env.mem[s].reads == reads0 + 2, "the line of a partition at its quota was not read from memory twice");
    qsb.check("after the refused allocation");

    // One line of its own in the set: that line is the one replaced
    qsb.set_quota(s, a, 3);
    env.cl[a].evict_line(q[WAYS]);
    load(a, q[WAYS]);
    settle();
    own_way = way_of(s, q[WAYS]);
    check(own_way >= 0, "partition below its quota did not replace a line of the full set");
    load(a, q[WAYS + 1]);
    settle();
    check(own_way >= 0 && way_of(s, q[WAYS + 1]) == own_way,
          $sformatf("partition at its quota put its line in way %0d, its own line was in way %0d",
                    way_of(s, q[WAYS + 1]), own_way));
    check(way_of(s, q[WAYS]) < 0, "own line not replaced");
    qsb.check("after the own-line replacement");
    end_checks();
  endtask

endclass

// =============================================================================
// StashWrite to a cluster that is evicting the same line
// =============================================================================
class blr_test_stash_evicting extends blr_test_part;

  virtual task body();
    start_part();
    for (int i = 0; i < 16; i++) begin
      line_addr_t y = line_of(2, 1000 + i);
      store(10, y);
      if (i < 12) begin
        env.cl[10].evict_line(y);
        env.cycles(i);
        io_write(y, env.io.rand_be(), 10, 0);
      end else begin
        io_write(y, env.io.rand_be(), 10, 0);
        env.cycles(i - 12);
        env.cl[10].evict_line(y);
      end
      wait_line(10, y);
      io_wait(y);
      quiet_check($sformatf("after round %0d", i));
      if (env.cl[10].state_of(y) == ST_I) load(11, y);
    end
    check(ssb.declines > 0, "no round had the target decline");
    end_checks();
  endtask

endclass

// =============================================================================
// Stash target with its own read of the line outstanding (SR-1)
// =============================================================================
class blr_test_stash_decline_outstanding_read extends blr_test_part;

  virtual task body();
    int unsigned t = 8;
    start_part();
    for (int i = 0; i < 8; i++) begin
      line_addr_t y = line_of(3, 1100 + i);
      longint     declines0 = env.cl[t].declines;

      // StashWrite held behind a slow ReadUnique, the target's read behind it
      cfg.rd_lat = 300;
      store(4, y, 0);
      env.cycles(30);
      io_write(y, env.io.rand_be(), t, 0);
      env.cycles(20 + 4 * i);
      load(t, y, 0);
      wait_line(4, y);
      io_wait(y);
      wait_line(t, y);
      cfg.rd_lat = 40;
      env.wait_quiet();

      check(env.cl[t].declines == declines0 + 1,
            $sformatf("round %0d: the target saw %0d SnpStash declines with its read outstanding", i,
                      env.cl[t].declines - declines0));
      check(env.cl[t].state_of(y) != ST_I && env.cl[t].cdata[y] === env.sb.get(y).data,
            $sformatf("round %0d: the target's read did not return the stashed data", i));
      quiet_check($sformatf("after round %0d", i));
    end
    end_checks();
  endtask

endclass

// =============================================================================
// SF eviction whose owner is mid-WriteBack
// =============================================================================
class blr_test_sf_evict_owner_wb extends blr_test_part;

  virtual task body();
    line_addr_t  q[$];
    int unsigned s = 0;
    longint      cancels0;
    start_part();
    cancels0 = env.cl[0].wb_cancelled;
    for (int i = 0; i < 16; i++) begin
      line_addr_t y;
      lines_in_set(s, set_t'(40 + i), WAYS + 1, q);
      y = q[0];

      // Y held M by cluster 0, the SF set filled behind it
      store(0, y);
      for (int k = 1; k < WAYS; k++) load(k, q[k]);

      // The seventeenth line evicts Y from the SF around the WriteBack
      if (i < 8) begin
        env.cl[0].evict_line(y);
        env.cycles(i);
        load(15, q[WAYS], 0);
      end else begin
        load(15, q[WAYS], 0);
        env.cycles(i - 8);
        env.cl[0].evict_line(y);
      end
      wait_line(0, y);
      wait_line(15, q[WAYS]);
      env.wait_quiet();
      load(2, y);
      check(env.cl[2].cdata.exists(y) && env.cl[2].cdata[y] === env.sb.get(y).data,
            $sformatf("round %0d: the line read after the SF eviction is not the written-back data", i));
      if (i % 4 == 3) quiet_check($sformatf("after round %0d", i));
    end
    $display("COVER write_back_cancel_by_bi   %0d", env.cl[0].wb_cancelled - cancels0);
    check(env.cl[0].wb_cancelled > cancels0, "no round had the BI meet the WriteBack in flight");
    end_checks();
  endtask

endclass

// =============================================================================
// Stash decline whose clearing pass follows a BI of the same line
// =============================================================================
// Line Y sits in way 0 of a full SF set, every other entry hit again so that
// Y is the SF victim. A StashWrite of Y goes to a target whose cache set for
// Y is full, so the target declines, and a read of a seventeenth line of the
// set is sent 16 to 72 cycles after the StashWrite, so that in some rounds
// the pass that evicts Y's SF entry runs between the StashWrite's first pass
// and the pass that clears the declined target.
class blr_test_stash_clear_behind_bi extends blr_test_part;

  localparam int unsigned Target = 4;
  localparam int unsigned Reader = 5;
  localparam int unsigned Holder = 0;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.evict_pm = 0;
  endfunction

  virtual task body();
    line_addr_t  q[$];
    line_addr_t  fill[$];
    int unsigned s = 0;
    int unsigned rounds_hit = 0;
    start_part();
    for (int i = 0; i < 29; i++) begin
      line_addr_t  y;
      int unsigned d = 16 + 2 * i;
      longint      snooped0;
      lines_in_set(s, set_t'(60 + 2 * i), WAYS + 1, q);
      y = q[0];

      // Y first in the SF set, then fifteen more lines, each hit again
      load(Holder, y);
      for (int k = 1; k < WAYS; k++) load(8 + k % 8, q[k]);
      for (int k = 1; k < WAYS; k++) load(1 + k % 3, q[k]);

      // The target's cache set for Y is full, so it declines
      fill.delete();
      for (int n = 0; fill.size() < cfg.c_ways; n++) begin
        line_addr_t x = line_of((s + 1) % 4, 9000 + 64 * i + n);
        if (env.cl[Target].cset(x) == env.cl[Target].cset(y) && env.cl[Target].state_of(x) == ST_I)
          fill.push_back(x);
      end
      foreach (fill[k]) load(Target, fill[k]);
      env.wait_quiet();

      snooped0 = env.cl[Target].snoops_seen[SNP_UNIQUE];
      io_write(y, '1, Target, 0);
      env.cycles(d);
      load(Reader, q[WAYS], 0);
      io_wait(y);
      wait_line(Reader, q[WAYS]);
      env.wait_quiet();
      if (env.cl[Target].snoops_seen[SNP_UNIQUE] != snooped0) rounds_hit++;

      // The line reads back with the stashed data, from a cluster that held nothing
      load(6, y);
      if (i % 4 == 3) quiet_check($sformatf("after round %0d", i));
    end
    $display("COVER stash_clear_behind_bi_rounds %0d of 29", rounds_hit);
    check(env.cl[Target].declines != 0, "the target never declined");
    check(rounds_hit != 0, "no round had a BI snoop the declined target");
    end_checks();
  endtask

endclass

// =============================================================================
// Read queued behind a StashWrite whose pull comes late
// =============================================================================
// Line Y sits in way 0 of a full SF set and is the SF victim. A StashWrite of
// Y goes to a target with room for it, and the mesh holds every snoop to the
// target, so the SnpStash waits and the StashWrite stays the line's active
// transaction. The reader's ReadShared of Y is queued behind it, and a read of
// a seventeenth line of the set then evicts Y's SF entry, so a BI of Y joins
// the line between the two. The reader stores as soon as it holds the line.
class blr_test_stash_order extends blr_test_part;

  localparam int unsigned Target = 4;
  localparam int unsigned Reader = 1;
  localparam int unsigned Holder = 0;
  localparam int unsigned Filler = 12;
  localparam int unsigned Checker = 6;
  localparam int unsigned Rounds = 8;
  localparam int unsigned Hold = 400;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.evict_pm = 0;
  endfunction

  function bit stash_in_mesh(int unsigned s, line_addr_t la);
    foreach (env.mesh.snp_stop[s][i])
      if (env.mesh.snp_stop[s][i].f.opcode == SNP_STASH && env.mesh.snp_stop[s][i].f.addr == la) return 1;
    foreach (env.mesh.snp_q[s][i])
      if (env.mesh.snp_q[s][i].f.opcode == SNP_STASH && env.mesh.snp_q[s][i].f.addr == la) return 1;
    return 0;
  endfunction

  virtual task body();
    line_addr_t  q[$];
    line_addr_t  held[$];
    int unsigned s = 1;
    int unsigned bi_rounds = 0;
    int unsigned early = 0;
    start_part();
    for (int i = 0; i < Rounds; i++) begin
      line_addr_t y;
      longint     pulls0;
      longint     bi0;
      longint     t0;
      longint     served_at = -1;
      longint     stored_at = -1;
      lines_in_set(s, set_t'(80 + 2 * i), WAYS + 1, q);
      y = q[0];

      // Y first in the SF set, then fifteen more lines, each hit again
      load(Holder, y);
      for (int k = 1; k < WAYS; k++) load(8 + k % 8, q[k]);
      for (int k = 1; k < WAYS; k++) load(2 + k % 2, q[k]);

      // The target keeps a free way in its set for Y
      held.delete();
      if (env.cl[Target].slots.exists(env.cl[Target].cset(y))) held = env.cl[Target].slots[env.cl[Target].cset(y)];
      foreach (held[n]) evict(Target, held[n]);
      env.wait_quiet();
      check(env.cl[Target].slot_count(y) < cfg.c_ways,
            $sformatf("round %0d: the target has no room for the stash", i));

      // StashWrite of Y, its SnpStash held in the mesh
      pulls0 = env.cl[Target].pulls_done;
      bi0    = env.cl[Target].snoops_seen[SNP_UNIQUE];
      env.mesh.hold_snp_to[Target] = 1'b1;
      io_write(y, '1, Target, 0);
      t0 = tb_cycle;
      while (!stash_in_mesh(s, y) && tb_cycle - t0 < 5000) env.cycles(1);
      check(stash_in_mesh(s, y), $sformatf("round %0d: no SnpStash for 0x%011h", i, y));

      // The reader's ReadShared behind the StashWrite, then the read that
      // evicts Y's SF entry
      load(Reader, y, 0);
      env.cycles(20 + 4 * i);
      load(Filler, q[WAYS], 0);

      // The reader stores as soon as it holds the line
      for (int t = 0; t < Hold; t++) begin
        env.cycles(1);
        tb_last_progress = tb_cycle;
        if (served_at < 0 && env.cl[Reader].state_of(y) != ST_I) begin
          served_at = tb_cycle;
          if (env.cl[Reader].state_of(y) == ST_E) begin
            store(Reader, y);
            stored_at = tb_cycle;
          end
        end
      end
      env.mesh.hold_snp_to[Target] = 1'b0;
      wait_line(Reader, y);
      wait_line(Filler, q[WAYS]);
      io_wait(y);
      env.wait_quiet();
      if (stored_at < 0) store(Reader, y);
      env.wait_quiet();

      // A read waits for the StashWrite ahead of it, which waits for its pull
      if (served_at >= 0) early++;
      check(served_at < 0,
            $sformatf("round %0d: the reader got 0x%011h at %0d while the SnpStash ahead of it was held",
                      i, y, served_at));
      check(env.cl[Target].pulls_done == pulls0 + 1,
            $sformatf("round %0d: the target made %0d pulls", i, env.cl[Target].pulls_done - pulls0));
      if (env.cl[Target].snoops_seen[SNP_UNIQUE] != bi0) bi_rounds++;

      // The line reads back with the reader's store, from a cluster that held nothing
      load(Checker, y);
      check(env.cl[Checker].cdata.exists(y) && env.cl[Checker].cdata[y] === env.sb.get(y).data,
            $sformatf("round %0d: the line read after the stash is not the golden data", i));
      quiet_check($sformatf("after round %0d", i));
    end
    $display("COVER stash_order_bi_rounds %0d of %0d", bi_rounds, Rounds);
    $display("COVER stash_order_early_reads %0d of %0d", early, Rounds);
    check(bi_rounds != 0, "no round had a BI of the stashed line snoop the target");
    end_checks();
  endtask

endclass

// =============================================================================
// Declined SnpStash, then a read of the target served by the same home ID
// =============================================================================
// The target's cache set for Y is full, so it declines the SnpStash and the
// StashWrite retires after its second pass. A ReadShared of Y from another
// cluster is sent after the StashWrite's Comp while the SnpStash is held in
// the mesh, so it waits behind the StashWrite, its pass comes after the
// second pass has removed the target, and it is answered only after the
// target's decline. The target's next read of another line of the slice is
// given the TxnID equal to the StashWrite's home ID, and on the idle slice it
// takes the same tracker, so its CompData has txn_id equal to dbid like a
// stash CompData. Every model must take it as the read's CompData.
//
// The stash partition has no way, so the StashWrite sends Y to memory through
// the WBB and reserves no LLC way. A StashWrite that allocates keeps its way
// reserved until it retires, and the read, which finds the target unique,
// marks the way it hits dirty, so its pass would repeat on the busy way until
// the StashWrite retired whatever the order on the chain.
class blr_test_stash_decline_txn_reuse extends blr_test_part;

  localparam int unsigned Target = 5;
  localparam int unsigned Other = 9;
  localparam int unsigned Rounds = 4;
  localparam int unsigned Hold = 200;
  localparam int unsigned StashPart = 31;

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.evict_pm = 0;
  endfunction

  function int stash_home(int unsigned s, line_addr_t la);
    foreach (env.mesh.snp_stop[s][i])
      if (env.mesh.snp_stop[s][i].f.opcode == SNP_STASH && env.mesh.snp_stop[s][i].f.addr == la)
        return int'(env.mesh.snp_stop[s][i].f.txn_id);
    foreach (env.mesh.snp_q[s][i])
      if (env.mesh.snp_q[s][i].f.opcode == SNP_STASH && env.mesh.snp_q[s][i].f.addr == la)
        return int'(env.mesh.snp_q[s][i].f.txn_id);
    return -1;
  endfunction

  function bit reply_seen(int unsigned s, int h);
    foreach (env.mesh.dato_stop[s][i])
      if (env.mesh.dato_stop[s][i].f.tgt_id == Target && int'(env.mesh.dato_stop[s][i].f.dbid) == h
          && int'(env.mesh.dato_stop[s][i].f.txn_id) == h) return 1;
    return 0;
  endfunction

  virtual task body();
    line_addr_t fill[$];
    int unsigned s = 2;
    int unsigned hits = 0;
    start_part();
    qsb.set_mask(s, StashPart, '0);
    for (int i = 0; i < Rounds; i++) begin
      line_addr_t  y = line_of(s, 1300 + 4 * i);
      line_addr_t  z = line_of(s, 1302 + 4 * i);
      longint      declines0 = env.cl[Target].declines;
      longint      shared0;
      line_state_e other_state;
      longint      t0;
      longint      declined_at = -1;
      longint      served_at = -1;
      int          h = -1;
      bit          seen = 0;

      // The target's cache set for Y is full
      fill.delete();
      for (int n = 0; fill.size() < cfg.c_ways; n++) begin
        line_addr_t x = line_of((s + 1) % 4, 9500 + 64 * i + n);
        if (env.cl[Target].cset(x) == env.cl[Target].cset(y) && env.cl[Target].state_of(x) == ST_I)
          fill.push_back(x);
      end
      foreach (fill[k]) load(Target, fill[k]);
      env.wait_quiet();

      // StashWrite of Y, declined, and the other cluster's ReadShared of Y
      // sent while the SnpStash is held
      shared0 = env.cl[Target].snoops_seen[SNP_SHARED];
      env.mesh.hold_snp_to[Target] = 1'b1;
      io_write(y, '1, Target, 0);
      t0 = tb_cycle;
      while (h < 0 && tb_cycle - t0 < 5000) begin
        env.cycles(1);
        h = stash_home(s, y);
      end
      check(h >= 0, $sformatf("round %0d: no SnpStash for 0x%011h", i, y));
      io_wait(y);
      load(Other, y, 0);
      for (int t = 0; t < Hold; t++) begin
        env.cycles(1);
        tb_last_progress = tb_cycle;
        if (served_at < 0 && env.cl[Other].state_of(y) != ST_I) served_at = tb_cycle;
      end
      check(served_at < 0,
            $sformatf("round %0d: the ReadShared of 0x%011h was answered at %0d while the SnpStash ahead of it was held",
                      i, y, served_at));
      env.mesh.hold_snp_to[Target] = 1'b0;

      // The read is answered after the target's decline
      t0 = tb_cycle;
      while (env.cl[Other].by_line.exists(y) && tb_cycle - t0 < 50000) begin
        if (declined_at < 0 && env.cl[Target].declines != declines0) declined_at = tb_cycle;
        if (served_at < 0 && env.cl[Other].state_of(y) != ST_I) served_at = tb_cycle;
        env.cycles(1);
      end
      if (declined_at < 0 && env.cl[Target].declines != declines0) declined_at = tb_cycle;
      if (served_at < 0 && env.cl[Other].state_of(y) != ST_I) served_at = tb_cycle;
      wait_line(Other, y);
      env.wait_quiet();
      check(env.cl[Target].declines == declines0 + 1,
            $sformatf("round %0d: the target declined %0d times", i, env.cl[Target].declines - declines0));
      check(declined_at >= 0 && served_at > declined_at,
            $sformatf("round %0d: the ReadShared of 0x%011h was answered at %0d, the SnpStash at %0d",
                      i, y, served_at, declined_at));

      // The read's pass follows the second pass, so Y has no holder and the
      // read is granted E without a snoop
      other_state = env.cl[Other].state_of(y);
      check(other_state == ST_E,
            $sformatf("round %0d: the ReadShared of 0x%011h behind the declined StashWrite left %s, not E",
                      i, y, other_state.name()));
      check(env.cl[Target].snoops_seen[SNP_SHARED] == shared0,
            $sformatf("round %0d: the declined target was sent %0d SnpShared", i,
                      env.cl[Target].snoops_seen[SNP_SHARED] - shared0));
      check(env.cl[Other].cdata.exists(y) && env.cl[Other].cdata[y] === env.sb.get(y).data,
            $sformatf("round %0d: the ReadShared of 0x%011h did not return the stashed data", i, y));

      // The target's read of Z with TxnID h
      foreach (env.cl[Target].free_txn[k])
        if (int'(env.cl[Target].free_txn[k]) == h) begin
          env.cl[Target].free_txn.delete(k);
          break;
        end
      env.cl[Target].free_txn.push_front(h);
      load(Target, z, 0);
      t0 = tb_cycle;
      while (env.cl[Target].by_line.exists(z) && tb_cycle - t0 < 5000) begin
        env.cycles(1);
        seen |= reply_seen(s, h);
      end
      if (seen) hits++;
      check(env.cl[Target].state_of(z) != ST_I && env.cl[Target].cdata[z] === env.sb.get(z).data,
            $sformatf("round %0d: the target's read of 0x%011h did not return its data", i, z));
      quiet_check($sformatf("after round %0d", i));
    end
    $display("COVER stash_decline_txn_reuse_rounds %0d of %0d", hits, Rounds);
    check(hits != 0, "no round had the target's read answered with txn_id equal to dbid");
    end_checks();
  endtask

endclass
