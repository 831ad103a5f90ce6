// =============================================================================
// blr_tests_retry_wait_review.svh : Retry wait cases of the design review
// =============================================================================

// =============================================================================
// Memory release of fill reads
// =============================================================================
class blr_test_retry_wait_timed extends blr_test_retry_wait_claims;
  // Makes n reads that slice 0's memory still holds due now, and returns how
  // many it found
  function int unsigned release_reads(int unsigned n);
    int unsigned k = 0;
    foreach (env.mem[0].rd_pend[i])
      if (k < n) begin
        env.mem[0].rd_pend[i].due = tb_cycle;
        k++;
      end
    return k;
  endfunction

  // Cycles from the release of one fill read to the rise of the free count
  task measure_release(output longint took);
    longint t0;
    int     free0 = rw_free[0];
    took = -1;
    if (release_reads(1) != 1) begin
      tb_error("setup: no fill read left to release");
      return;
    end
    t0 = tb_cycle;
    while (rw_free[0] == free0 && tb_cycle - t0 < 500) env.cycles(1);
    if (rw_free[0] == free0) tb_error("setup: a released fill read never retired");
    else took = tb_cycle - t0;
  endtask

  task settle();
    trk_watch = 0;
    rw_on = 1'b0;
    cfg.rd_lat = RD_SHORT;
    void'(release_reads(TRACKERS));
    env.mesh.hold_snp_crd[0] = 0;
    env.wait_quiet();
  endtask

  task finish();
    settle();
    env.final_check();
  endtask
endclass

// =============================================================================
// Two I/O writes to one line, the first retried
// =============================================================================
// W1, a WriteBack and W2 reach the REQ queue in that order with four trackers
// free. W1 is retried at once for the WriteBack behind it, the WriteBack takes
// a reserved tracker and clears the wait count, and W2 waits at the head.
// Four fill reads are released so that they retire while W2 waits: the first
// freed tracker is granted to W1, and W2 is admitted on the later ones before
// W1's resend is back. The line must end with the data of the write accepted
// last.
class blr_test_retry_wait_order_io extends blr_test_retry_wait_timed;
  localparam int unsigned RELEASED = 4;

  // Trackers should start to free this many cycles after W1 arrives
  localparam int unsigned FREE_AT = 12;

  function blr_req new_io_req(line_addr_t la, blr_req other);
    foreach (env.io.by_txn[t])
      if (env.io.by_txn[t].la == la && env.io.by_txn[t] != other) return env.io.by_txn[t];
    return null;
  endfunction

  virtual task body();
    line_addr_t x = line_of(0, 2600);
    line_addr_t wb = line_of(0, 2000);
    blr_req     w[2];
    longint     took, t_rel, t_send, r1, al[2], al_wb;
    int         a_w[2], a_wb, last;
    bit         sent = 0, released = 0;
    start();
    store(1, wb);
    fill(FILL);

    // Release delay, then one more long read to restore four free trackers
    measure_release(took);
    if (took < 0) begin
      finish();
      return;
    end
    load(4, line_of(0, 1500), 0);
    env.cycles(cfg.lat + RSP_SLACK + 8);
    check(rw_free[0] == RSVD_TRACKERS, $sformatf("setup: %0d trackers free after the refill", rw_free[0]));
    rw_log[0].delete();
    $display("order io: a released read retires %0d cycles later", took);

    // Release and send so that the trackers free FREE_AT cycles after W1 arrives
    t_rel  = tb_cycle + 4;
    t_send = t_rel + took - cfg.lat - FREE_AT;
    if (t_send < tb_cycle + 4) begin
      t_rel += tb_cycle + 4 - t_send;
      t_send = tb_cycle + 4;
    end
    while (!sent || !released) begin
      if (!released && tb_cycle >= t_rel) begin
        check(release_reads(RELEASED) == RELEASED, "setup: too few fill reads left to release");
        released = 1;
      end
      if (!sent && tb_cycle >= t_send) begin
        void'(env.io.write(x, '1, -1));
        w[0] = new_io_req(x, null);
        env.cl[1].evict_line(wb);
        void'(env.io.write(x, '1, -1));
        w[1] = new_io_req(x, w[0]);
        sent = 1;
      end
      if (!sent || !released) env.cycles(1);
    end
    if (w[0] == null || w[1] == null) begin
      tb_error("setup: the two writes were not issued");
      finish();
      return;
    end
    io_wait(x);
    env.cycles(RSP_SLACK);

    // Decisions at the head
    a_w[0] = -1;
    a_w[1] = -1;
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ARRIVE && rw_log[0][i].allow_retry && rw_log[0][i].addr == x)
        for (int k = 0; k < 2; k++)
          if (a_w[k] < 0 && rw_log[0][i].txn == TXN_W'(w[k].txn)) a_w[k] = i;
    a_wb = find_arrival(wb, 1);
    if (a_w[0] < 0 || a_w[1] < 0 || a_wb < 0) begin
      tb_error("setup: a write or the WriteBack never reached slice 0");
      finish();
      return;
    end
    r1 = rsp_cycle(a_w[0], RW_RETRY);
    if (r1 < 0) tb_error("W1 got no RetryAck with a WriteBack behind it");
    else check(r1 <= rw_log[0][a_wb].cycle + RSP_SLACK,
               $sformatf("W1 answered %0d cycles after the WriteBack arrived behind it", r1 - rw_log[0][a_wb].cycle));
    al_wb = alloc_cycle(a_wb);
    check(al_wb >= 0, "WriteBack not admitted");

    // Admissions of W2 and of W1's resend, matched by TxnID
    al = '{-1, -1};
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].addr == x)
        for (int k = 0; k < 2; k++)
          if (rw_log[0][i].txn == TXN_W'(w[k].txn) && rw_log[0][i].allow_retry == (k == 1)) al[k] = rw_log[0][i].cycle;
    if (al[0] < 0 || al[1] < 0) begin
      tb_error($sformatf("W1's resend admitted in cycle %0d, W2 in cycle %0d", al[0], al[1]));
      finish();
      return;
    end
    check(rsp_cycle(a_w[1], RW_RETRY) < 0, "setup: W2 was retried too, not the case of the review");
    check(al[1] < al[0], $sformatf("setup: W1's resend admitted in cycle %0d, before W2 in cycle %0d", al[0], al[1]));
    last = al[1] > al[0] ? 1 : 0;
    $display("order io: W1 retried in cycle %0d, W2 admitted in cycle %0d, W1's resend in cycle %0d",
             r1, al[1], al[0]);

    // Read back: the write accepted last wins
    void'(release_reads(TRACKERS));
    cfg.rd_lat = RD_SHORT;
    load(1, x);
    if (!env.cl[1].cdata.exists(x)) tb_error("read back of the line returned nothing");
    else if (env.cl[1].cdata[x] != w[last].data)
      tb_error($sformatf("line holds %s, expected the data of W%0d, accepted last",
                         env.cl[1].cdata[x] == w[1 - last].data ? $sformatf("the data of W%0d", 2 - last) :
                         "neither write's data", last + 1));
    finish();
  endtask
endclass

// =============================================================================
// WriteBack at the REQ head while its line is snooped
// =============================================================================
// Eight snoops spend slice 0's SNP credits, which the mesh then keeps. Cluster
// 0's ReadUnique of X, which cluster 1 holds in M, and four reads of lines
// that clusters 2 to 5 hold in M are admitted and wait for their snoops. The
// fill takes the other normal trackers, and the WriteBacks of those four
// lines, queued behind the reads on their lines, take the reserved ones. A new
// read and cluster 1's WriteBack of X then arrive, and the credits are let go.
// By rule 7 cluster 1 answers with the WriteBack's data, the ReadUnique
// retires, and the WriteBack is decided within the wait.
class blr_test_retry_wait_writeback_snoop extends blr_test_retry_wait_timed;
  virtual task body();
    line_addr_t x = line_of(0, 2500);
    line_addr_t h = line_of(0, 3000);
    line_addr_t y[$];
    line_addr_t wl[4];
    int         a_h, a_wb, a_resend;
    longint     r, rh, al, t0, cancels0, t_let, read_done = -1;
    string      how;
    start();
    store(1, x);
    for (int i = 0; i < 8; i++) begin
      y.push_back(line_of(0, 2700 + i));
      store(8, y[i]);
    end
    for (int i = 0; i < 4; i++) begin
      wl[i] = line_of(0, 2000 + i);
      store(2 + i, wl[i]);
    end

    // Spend the SNP credits
    env.mesh.hold_snp_crd[0] = 1;
    env.cycles(4);
    foreach (y[i]) load(9, y[i]);
    env.cycles(16);

    // Requests that wait for snoops, then the fill
    rw_on = 1'b1;
    rw_log[0].delete();
    store(0, x, 0);
    for (int i = 0; i < 4; i++) load(6 + i / 2, wl[i], 0);
    env.cycles(cfg.lat + RSP_SLACK + 16);
    check(count(RW_ALLOC) == 5, $sformatf("setup: %0d of 5 snooping requests admitted", count(RW_ALLOC)));
    fill(FILL - 5, 1000, 5);

    // The WriteBacks of the four lines wait behind their reads
    for (int i = 0; i < 4; i++) env.cl[2 + i].evict_line(wl[i]);
    env.cycles(cfg.lat + RSP_SLACK + 8);
    check(count(RW_ALLOC) == 4 && count(RW_RETRY) == 0, "setup: the four WriteBacks were not all admitted");
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free", rw_free[0]));

    // New read, then the WriteBack of X behind it
    cancels0 = env.cl[1].wb_cancelled;
    rw_log[0].delete();
    load(10, h, 0);
    env.cl[1].evict_line(x);
    wait_arrival(x, 1, a_wb);
    a_h = find_arrival(h, 1);
    env.cycles(4);
    check(env.cl[0].by_line.exists(x), "setup: the ReadUnique of X finished before the credits were let go");
    t_let = tb_cycle;
    env.mesh.hold_snp_crd[0] = 0;

    t0 = tb_cycle;
    while (env.cl[0].by_line.exists(x) && tb_cycle - t0 < 2000) env.cycles(1);
    if (env.cl[0].by_line.exists(x)) tb_error("ReadUnique of X did not complete while the WriteBack waited");
    else read_done = tb_cycle;
    env.cycles(RETRY_WAIT + 2 * RSP_SLACK);

    // The new read is retried for the WriteBack behind it
    rh = rsp_cycle(a_h, RW_RETRY);
    if (a_h < 0 || a_h > a_wb) tb_error("setup: the new read did not arrive ahead of the WriteBack");
    else if (rh < 0) tb_error("new read got no RetryAck with a WriteBack behind it");
    else check(rh <= rw_log[0][a_wb].cycle + RSP_SLACK,
               $sformatf("new read answered %0d cycles after the WriteBack arrived behind it", rh - rw_log[0][a_wb].cycle));

    // The WriteBack is decided within the wait, and a retried one comes back
    r  = rsp_cycle(a_wb, RW_RETRY);
    al = alloc_cycle(a_wb);
    check((r >= 0) != (al >= 0), "WriteBack of X neither retried nor admitted, or both");
    how = al >= 0 ? "admitted" : "retried";
    if (r >= 0) check(r <= rw_log[0][a_wb].cycle + RETRY_WAIT + RSP_SLACK,
                      $sformatf("WriteBack of X answered %0d cycles after arrival", r - rw_log[0][a_wb].cycle));
    $display("writeback snoop: credits let go in cycle %0d, ReadUnique done in cycle %0d, WriteBack arrived in %0d, %s in %0d",
             t_let, read_done, rw_log[0][a_wb].cycle, how, al >= 0 ? al : r);
    wait_line(1, x, 4000);
    if (r >= 0) begin
      a_resend = find_arrival(x, 0);
      check(a_resend >= 0 && alloc_cycle(a_resend) >= 0, "retried WriteBack of X not resent and admitted");
    end
    check(env.cl[1].wb_cancelled == cancels0 + 1, "WriteBack data of X not taken by the snoop (rule 7)");
    expect_state(0, x, ST_M, "after the ReadUnique and its store");
    check(rw_trk_wait[0] == 0, "trk_wait rose, which this case does not provoke");
    finish();
  endtask
endclass

// =============================================================================
// New requests that arrive while a pass waits for a BI tracker
// =============================================================================
// Consecutive lines of slice 0 fold into a quarter of the sets at 256 sets. A
// stream of reads of such lines, every other cycle, while the fill holds the
// normal trackers for FILL_LAT cycles, overflows those SF sets. Their BIs wait
// behind reads still in flight, the BI entries and reserved trackers run out,
// and passes wait for a BI tracker while new requests wait at the head. The
// probe logs every cycle with trk_wait high in the same sample as the
// admissions, so an admission in such a cycle is checked exactly. RetryAcks
// and PCrdGrants are logged some cycles after their decision, so those
// checks allow RSP_SLACK cycles.
class blr_test_retry_wait_trk_wait extends blr_test_retry_wait_timed;
  localparam int unsigned FILL_LAT    = 800;
  localparam int unsigned STREAM_LAT  = 100;
  localparam int unsigned LOAD_CYCLES = 5000;

  line_addr_t cursor;
  bit         high_at[longint];

  // Cycle in which each logged arrival was retried or admitted, -1 if never
  longint     decided[int];
  bit         retried[int];

  function line_addr_t next_line();
    do cursor++; while (cfg.slice_of(cursor) != 0);
    return cursor;
  endfunction

  // trk_wait high in every cycle from c - back to c
  function bit trk_through(longint c, int unsigned back);
    for (longint t = c - back; t <= c; t++) if (!high_at.exists(t)) return 0;
    return 1;
  endfunction

  function void find_decisions();
    decided.delete();
    retried.delete();
    foreach (rw_log[0][j])
      if (rw_log[0][j].kind == RW_ARRIVE) begin
        longint r  = rsp_cycle(j, RW_RETRY);
        longint al = alloc_cycle(j);
        retried[j] = r >= 0 && (al < 0 || r < al);
        decided[j] = retried[j] ? r : al;
      end
  endfunction

  function bit decided_by(int a, longint c);
    return decided.exists(a) && decided[a] >= 0 && decided[a] <= c;
  endfunction

  virtual task body();
    longint      t_load;
    int unsigned c = 0;
    int          grants_in = 0, allocs_in = 0, rises = 0, heads = 0, before_count = 0;
    int          retries = 0, grants = 0;
    line_addr_t  la;
    start();
    fill(FILL, 1000, 0, FILL_LAT);
    cfg.rd_lat = STREAM_LAT;
    cursor = line_of(0, 20000);
    la = next_line();

    t_load = tb_cycle;
    while (tb_cycle - t_load < LOAD_CYCLES) begin
      if (env.cl[c].access(la, 1'b0)) la = next_line();
      c = (c + 1) % CLUSTERS;
      env.cycles(2);
    end
    env.cycles(RETRY_WAIT + 2 * RSP_SLACK);
    rw_on = 1'b0;

    foreach (rw_log[0][i]) if (rw_log[0][i].kind == RW_TRK) high_at[rw_log[0][i].cycle] = 1'b1;
    if (high_at.size() == 0) tb_error("setup: no pass waited for a BI tracker");

    // No new admission in a cycle with trk_wait high, and no PCrdGrant while
    // it has been high for RSP_SLACK cycles
    foreach (rw_log[0][i]) begin
      rw_event_t e = rw_log[0][i];
      if (e.kind == RW_ALLOC && e.allow_retry && high_at.exists(e.cycle)) begin
        allocs_in++;
        tb_error($sformatf("new request of node %0d admitted in cycle %0d while a pass waits for a BI tracker",
                           e.node, e.cycle));
      end
      if (e.kind == RW_GRANT && trk_through(e.cycle, RSP_SLACK)) begin
        grants_in++;
        tb_error($sformatf("PCrdGrant to node %0d in cycle %0d, %0d cycles into a BI wait", e.node, e.cycle, RSP_SLACK));
      end
    end

    // In every cycle with trk_wait high, the oldest undecided request, if it
    // is a new one that arrived two cycles before, gets RetryAck
    find_decisions();
    foreach (high_at[c0]) begin
      int head = -1;
      if (!high_at.exists(c0 - 1)) rises++;
      foreach (decided[j]) begin
        if (rw_log[0][j].cycle > c0 - 2) break;
        if (!decided_by(j, c0 - 1)) begin
          head = j;
          break;
        end
      end
      if (head < 0 || !rw_log[0][head].allow_retry) continue;
      heads++;
      if (!decided_by(head, c0 + RSP_SLACK) || !retried[head])
        tb_error($sformatf("head waiting since cycle %0d not retried within %0d cycles of cycle %0d, in which a pass waited for a BI tracker",
                           rw_log[0][head].cycle, RSP_SLACK, c0));
      else if (decided[head] - rw_log[0][head].cycle < RETRY_WAIT) before_count++;
    end
    $display("trk_wait: %0d cycles and %0d rises of the BI wait, %0d with a new request at the head, %0d of them retried before %0d cycles at the head",
             high_at.size(), rises, heads, before_count, RETRY_WAIT);
    check(heads > 0, "setup: no new request waited at the head while a pass waited for a BI tracker");

    settle();
    for (int k = 0; k < CLUSTERS; k++) begin
      retries += int'(env.cl[k].retry_acks);
      grants  += int'(env.cl[k].pcrd_grants);
    end
    check(retries == grants, $sformatf("%0d RetryAcks and %0d PCrdGrants at the clusters", retries, grants));
    env.final_check();
  endtask
endclass

// =============================================================================
// Scrub repairs while new requests are admitted with five trackers free
// =============================================================================
// 91 normal trackers are held, so a lone new head passes with five free. One
// bit is flipped in every resident line and the patrol scrub repairs them
// while one new read at a time is sent. The fill reads take every AXI read
// slot for FILL_LAT cycles, so each new read is of a line that cluster 0
// loaded before the fill and that the LLC still holds. A repair that wins a tracker in the
// cycle a head passes leaves the head to take the next free one, so such a
// head can be admitted with four free, never fewer. Whether a repair and an
// admission met in one cycle is not visible at the ingress, so the test
// counts admissions with four free instead.
class blr_test_retry_wait_scrub_repair extends blr_test_retry_wait_timed;
  localparam int unsigned LINES    = 48;
  localparam int unsigned ROUNDS   = 80;
  localparam int unsigned INTERVAL = 8;
  localparam int unsigned FILL_LAT = 20000;

  virtual task body();
    blr_scrub_kit kit;
    line_addr_t   x[$];
    line_addr_t   y[$];
    int           ids[$];
    int unsigned  rows[$];
    ram_row_t     good[$];
    logic [31:0]  status;
    int           a;
    longint       r, al, took, bound;
    int unsigned  admitted = 0, retried = 0, at_four = 0, repaired = 0;
    start();
    kit = new(env);
    if (!arrays_found(1)) begin
      tb_error("RAM backdoor not found, no error can be injected");
      env.final_check();
      return;
    end
    for (int i = 0; i < LINES; i++) begin
      x.push_back(line_of(0, 5000 + i));
      load(i % CLUSTERS, x[i]);
    end
    for (int i = 0; i < ROUNDS; i++) begin
      y.push_back(line_of(0, 6000 + i));
      load(0, y[i]);
    end
    env.wait_quiet();

    // One flipped bit per resident line
    foreach (x[i]) begin
      int       w;
      ram_row_t v;
      arrays_read(env, 0, set_of(x[i]));
      w = llc_way_of(0, x[i]);
      if (w < 0) begin
        tb_error($sformatf("0x%011h is not in the LLC by the tag array", x[i]));
        continue;
      end
      ids.push_back(kit.data_ram(0, set_of(x[i]), w));
      rows.push_back(kit.data_row(set_of(x[i]), w));
      kit.backdoor(ids[$], rows[$], v);
      good.push_back(v);
      kit.flip(ids[$], rows[$], GRAN_CW * (i % GRANULES) + (i * 7) % GRAN_CW);
    end
    for (int k = 0; k < 3; k++) kit.clear_log(0, k);

    fill(FILL - 1, 1000, 0, FILL_LAT);
    cfg.rd_lat = RD_SHORT;
    kit.scrub_on(0, INTERVAL);

    // One new read at a time
    for (int i = 0; i < ROUNDS; i++) begin
      int unsigned c = 1 + i % (CLUSTERS - 1);
      load(c, y[i], 0);
      wait_arrival(y[i], 1, a);
      wait_line(c, y[i], RETRY_WAIT + 4000);
      r  = rsp_cycle(a, RW_RETRY);
      al = alloc_cycle(a);
      if (al >= 0) admitted++;
      if (r >= 0) begin
        retried++;
        check(r <= rw_log[0][a].cycle + RETRY_WAIT + RSP_SLACK,
              $sformatf("round %0d: head answered %0d cycles after arrival", i, r - rw_log[0][a].cycle));
      end
      check(al >= 0 || r >= 0, $sformatf("round %0d: head neither admitted nor retried", i));
    end

    // Normal admissions: five free, or four after a repair won the fifth
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].allow_retry && class_of(rw_log[0][i].op) == 0) begin
        if (rw_log[0][i].free == RSVD_TRACKERS) at_four++;
        check(rw_log[0][i].free >= RSVD_TRACKERS,
              $sformatf("new normal request admitted in cycle %0d with %0d trackers free", rw_log[0][i].cycle,
                        rw_log[0][i].free));
      end

    // Every flipped row written back as it was
    bound = kit.walk_bound(0, kit.valid_lines(0));
    foreach (ids[i]) begin
      kit.wait_row(ids[i], rows[i], good[i], bound, took);
      if (took >= 0) repaired++;
      else tb_error($sformatf("row of 0x%011h not repaired within %0d cycles", x[i], bound));
    end
    kit.scrub_off(0);
    kit.rd(0, 12'h300, status);
    $display("scrub repair: %0d of %0d rows repaired, %0d corrected errors counted, %0d heads admitted at once (%0d with four free), %0d retried",
             repaired, ids.size(), status[31:16], admitted, at_four, retried);
    check(status[0] && status[31:16] > 0, "setup: the scrub logged no corrected data error, so no repair was asked for");
    check(admitted > ROUNDS / 2, $sformatf("setup: only %0d of %0d heads admitted", admitted, ROUNDS));
    kit.clear_log(0, 0);
    finish();
  endtask
endclass
