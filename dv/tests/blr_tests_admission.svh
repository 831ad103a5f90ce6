// =============================================================================
// blr_tests_admission.svh : two-lane REQ admission and requester rule 1
// =============================================================================

// =============================================================================
// Rule 1 monitor on made-up flits
// =============================================================================
// A monitor of its own is fed flits that never reach a slice, so every flag
// it must raise and every sequence it must accept is known in advance.
class blr_test_rule1_monitor extends blr_test;
  blr_rule1_monitor m;
  int unsigned      cases;

  function req_flit_t req(req_op_e op, int unsigned node, int unsigned txn, line_addr_t la, bit allow_retry = 1);
    req_flit_t f = '0;
    f.opcode      = op;
    f.src_id      = NODE_W'(node);
    f.txn_id      = TXN_W'(txn);
    f.addr        = la;
    f.allow_retry = allow_retry;
    return f;
  endfunction

  function rsp_flit_t rsp(rsp_op_e op, int unsigned node, int unsigned txn, req_class_e cls = CLASS_NORMAL);
    rsp_flit_t f = '0;
    f.opcode     = op;
    f.tgt_id     = NODE_W'(node);
    f.src_id     = NODE_W'(cfg.slice_base);
    f.txn_id     = TXN_W'(txn);
    f.dbid       = HOME_ID_W'(5);
    f.pcrd_class = cls;
    return f;
  endfunction

  function dato_flit_t data(int unsigned node, int unsigned txn, int unsigned dbid);
    dato_flit_t f = '0;
    f.opcode = DATO_COMP_DATA;
    f.tgt_id = NODE_W'(node);
    f.src_id = NODE_W'(cfg.slice_base);
    f.txn_id = TXN_W'(txn);
    f.dbid   = HOME_ID_W'(dbid);
    f.grant  = ST_E;
    return f;
  endfunction

  // One step that must raise exactly flags flags
  function void expect_flags(int unsigned flags, string what, req_flit_t f);
    longint seen0 = m.violations;
    m.expected = int'(flags);
    m.on_req(0, f);
    check(m.violations - seen0 == flags && m.expected == 0,
          $sformatf("%s: %0d flags, expected %0d (last: %s)", what, m.violations - seen0, flags, m.last_flag));
    m.expected = 0;
    cases++;
  endfunction

  virtual task body();
    line_addr_t a = 42'h3_0000_0100;
    line_addr_t b = 42'h3_0000_0200;
    line_addr_t c = 42'h3_0000_0300;
    snp_flit_t  snp = '0;
    rspi_flit_t decline = '0;
    start();
    m = new(cfg);

    // Second request for a line while the first is live
    expect_flags(0, "first ReadShared", req(REQ_READ_SHARED, 0, 1, a));
    expect_flags(1, "second ReadShared of the same line", req(REQ_READ_SHARED, 0, 2, a));
    m.on_dato(0, data(0, 2, 9));
    m.on_dato(0, data(0, 1, 9));
    expect_flags(0, "ReadShared after the CompData", req(REQ_READ_SHARED, 0, 3, a));
    expect_flags(0, "another cluster on the same line", req(REQ_READ_UNIQUE, 1, 3, a));

    // Retried Evict, then a read of the line with the freed TxnID
    expect_flags(0, "Evict", req(REQ_EVICT, 0, 4, b));
    m.on_rsp(0, rsp(RSP_RETRY_ACK, 0, 4, CLASS_EVICTION));
    expect_flags(1, "ReadShared while the Evict waits for its resend", req(REQ_READ_SHARED, 0, 4, b));
    m.on_dato(0, data(0, 4, 9));

    // Resend with its grant, then the read is legal
    m.on_rsp(0, rsp(RSP_PCRD_GRANT, 0, 0, CLASS_EVICTION));
    expect_flags(0, "resend of the Evict", req(REQ_EVICT, 0, 6, b, 0));
    m.on_rsp(0, rsp(RSP_COMP, 0, 6));
    expect_flags(0, "ReadShared after the resend's Comp", req(REQ_READ_SHARED, 0, 7, b));
    m.on_dato(0, data(0, 7, 9));

    // Resends without a grant, of the wrong class, and of a line never retried
    expect_flags(0, "WriteBack", req(REQ_WRITE_BACK, 2, 1, c));
    m.on_rsp(0, rsp(RSP_RETRY_ACK, 2, 1, CLASS_EVICTION));
    expect_flags(1, "resend with no grant", req(REQ_WRITE_BACK, 2, 2, c, 0));
    m.on_rsp(0, rsp(RSP_COMP_DBID, 2, 2));
    m.on_rsp(0, rsp(RSP_PCRD_GRANT, 2, 0, CLASS_NORMAL));
    expect_flags(1, "resend of a line never retried", req(REQ_READ_SHARED, 2, 3, a, 0));
    m.on_dato(0, data(2, 3, 9));

    // Stash CompData with txn_id equal to dbid does not end the cluster's read
    expect_flags(0, "ReadShared with txn 7", req(REQ_READ_SHARED, 3, 7, c));
    snp.opcode = SNP_STASH;
    snp.tgt_id = NODE_W'(3);
    snp.txn_id = HOME_ID_W'(7);
    snp.addr   = a;
    m.on_snp(0, snp);
    m.on_dato(0, data(3, 7, 7));
    expect_flags(1, "ReadShared while the first is live after a stash CompData", req(REQ_READ_SHARED, 3, 8, c));

    // A declined stash leaves no offer behind, so a CompData with txn_id equal
    // to dbid then ends the read
    m.on_dato(0, data(3, 8, 9));
    m.on_dato(0, data(3, 7, 9));
    expect_flags(0, "ReadShared with txn 9", req(REQ_READ_SHARED, 3, 9, c));
    snp.txn_id = HOME_ID_W'(9);
    m.on_snp(0, snp);
    decline.opcode = RSPI_SNP_RESP;
    decline.src_id = NODE_W'(3);
    decline.txn_id = HOME_ID_W'(9);
    m.on_rspi(0, decline);
    m.on_dato(0, data(3, 9, 9));
    expect_flags(0, "ReadShared after the CompData that followed a decline", req(REQ_READ_SHARED, 3, 10, c));

    // TxnID reuse while live, and the I/O agent is not bound by the rule
    expect_flags(1, "TxnID reused while live", req(REQ_READ_SHARED, 3, 10, a));
    expect_flags(0, "I/O WriteUnique", req(REQ_WRITE_UNIQUE, cfg.io_node, 1, b));
    expect_flags(0, "second I/O WriteUnique of the line", req(REQ_WRITE_UNIQUE, cfg.io_node, 2, b));

    // A reset clears every record
    m.reset();
    expect_flags(0, "ReadShared after a reset", req(REQ_READ_SHARED, 3, 10, c));

    m.report();
    $display("rule 1 monitor: %0d steps, %0d flags raised as expected", cases, m.expected_seen);
    check(m.expected_seen == 6, $sformatf("%0d expected flags raised, the steps above raise 6", m.expected_seen));
    env.final_check();
  endtask
endclass

// =============================================================================
// Resend and WriteBack decided past a waiting head
// =============================================================================
// One fill read uses a short memory latency, so exactly one tracker frees
// and is granted to the owed credit. A new head that arrives just before the
// resend fails with that tracker held, and a WriteBack follows it.
class blr_test_admit_pass_head extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t timer = line_of(0, 999);
    line_addr_t wb = line_of(0, 2000);
    line_addr_t first = line_of(0, 3000);
    line_addr_t head = line_of(0, 3001);
    int         a_first, a_head, a_resend, a_wb;
    longint     reads0, t0, al_resend, al_wb, grant_at = -1;
    start();
    store(1, wb);

    cfg.rd_lat = 400;
    reads0 = env.mem[0].reads;
    load(4, timer, 0);
    t0 = tb_cycle;
    while (env.mem[0].reads == reads0 && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads > reads0, "setup: the short read never reached memory");
    fill(FILL - 1, 1000, 1);

    // One normal credit owed
    load(0, first, 0);
    wait_arrival(first, 1, a_first);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_first, "first request");

    // The short read retires and its tracker is granted
    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < 2000) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_first, RW_GRANT);
    end
    if (grant_at < 0) begin
      tb_error("no PCrdGrant for the first request");
      drain();
      return;
    end

    // New head first, then the resend and a WriteBack in the priority lane
    env.cycles(cfg.lat - 4);
    load(2, head, 0);
    env.cl[1].evict_line(wb);
    wait_arrival(first, 0, a_resend);
    wait_arrival(wb, 1, a_wb);
    env.cycles(RSP_SLACK + 4);
    a_head = find_arrival(head, 1);
    check(a_head >= 0 && a_head < a_resend && a_head < a_wb,
          "setup: the new request did not arrive ahead of the resend and the WriteBack");
    al_resend = alloc_cycle(a_resend);
    if (al_resend < 0) tb_error("resend not admitted past the waiting head");
    else check(al_resend <= rw_log[0][a_resend].cycle + 4,
               $sformatf("resend admitted %0d cycles after arrival", al_resend - rw_log[0][a_resend].cycle));
    expect_passed(a_wb, "WriteBack behind the waiting head");
    al_wb = alloc_cycle(a_wb);
    check(al_resend != al_wb, "resend and WriteBack admitted in the same cycle");
    check(rsp_cycle(a_head, RW_RETRY) < 0, "head answered when requests were queued behind it");

    // The head keeps its own count
    env.cycles(RETRY_WAIT + RSP_SLACK);
    expect_held(a_head, "head with a resend and a WriteBack behind it");
    void'(check_claims());
    drain();
  endtask
endclass

// =============================================================================
// Stream that starts in Retry and leaves it
// =============================================================================
// The fill keeps every normal tracker for FILL_LAT cycles while new reads
// arrive every other cycle, so heads time out and credits are owed. When the
// fill retires, freed trackers go to the owed credits first. The stream goes
// on at a rate the trackers can serve, so once nothing is owed no head should
// wait out its count again. DRAIN_BOUND is this test's bound, the
// specification gives no figure. The drain is timed from the first grant after
// the fill is due, because the credits owed early in the stream can all be
// granted before it, while the fill still holds the trackers and heads still
// time out.
class blr_test_admit_owed_drain extends blr_test_retry_wait_claims;
  localparam int unsigned FILL_LAT    = 800;
  localparam int unsigned STREAM_LAT  = 100;
  localparam int unsigned LOAD_CYCLES = 5000;
  localparam int unsigned DRAIN_BOUND = 1000;

  int unsigned stream_set;
  tag_t        stream_tag[SETS];

  // Lines are spread over every set. Consecutive lines of one slice fold
  // into only a quarter of the sets at 256 sets, and the SF pressure that
  // follows would make BIs wait for trackers.
  function line_addr_t next_line();
    line_addr_t la;
    stream_set = (stream_set + 1) % SETS;
    do begin
      stream_tag[stream_set]++;
      la = addr_of(stream_tag[stream_set], set_t'(stream_set));
    end while (cfg.slice_of(la) != 0);
    return la;
  endfunction

  virtual task body();
    longint      t_load, t_end, t_retire = -1, t_grant = -1, t_zero = -1, late_retry = -1;
    int          owed = 0, peak = 0, early = 0, retries = 0, grants = 0, admitted = 0;
    int unsigned c = 0;
    line_addr_t  la;
    start();
    fill(FILL, 1000, 0, FILL_LAT);
    cfg.rd_lat = STREAM_LAT;
    foreach (env.mem[0].rd_pend[i])
      if (t_retire < 0 || env.mem[0].rd_pend[i].due < t_retire) t_retire = env.mem[0].rd_pend[i].due;
    for (int k = 0; k < SETS; k++) stream_tag[k] = tag_t'(32'h2_0000 + k);
    la = next_line();

    // One new read every other cycle, round robin over the clusters
    t_load = tb_cycle;
    while (tb_cycle - t_load < LOAD_CYCLES) begin
      if (env.cl[c].access(la, 1'b0)) la = next_line();
      c = (c + 1) % CLUSTERS;
      env.cycles(2);
    end
    t_end = tb_cycle;

    // Owed credits over time, rebuilt from the ingress output
    foreach (rw_log[0][i]) begin
      rw_event_t e = rw_log[0][i];
      case (e.kind)
        RW_RETRY: begin
          owed++;
          retries++;
          if (e.cycle < t_retire) early++;
          if (t_zero >= 0 && late_retry < 0) late_retry = e.cycle;
        end
        RW_GRANT: begin
          owed--;
          grants++;
          if (t_grant < 0 && e.cycle >= t_retire) t_grant = e.cycle;
        end
        RW_ALLOC: if (t_zero >= 0 && e.allow_retry) admitted++;
        default: ;
      endcase
      if (owed > peak) peak = owed;
      if (t_grant >= 0 && owed == 0 && t_zero < 0) t_zero = e.cycle;
    end
    $display("owed drain: fill due from cycle %0d, %0d RetryAcks before it, first grant after it in cycle %0d, peak %0d owed, none owed from cycle %0d, %0d new requests admitted after it, RetryAck after it in cycle %0d",
             t_retire, early, t_grant, peak, t_zero, admitted, late_retry);

    check(early >= 5, $sformatf("setup: %0d RetryAcks before the fill retired, the stream did not start in Retry", early));
    if (t_retire < 0) tb_error("setup: no fill read pending at memory");
    else if (t_grant < 0) tb_error("no PCrdGrant after the fill retired");
    else if (t_zero < 0) tb_error($sformatf("owed credits never drained to zero under the load (%0d left)", owed));
    else begin
      check(t_zero - t_grant <= DRAIN_BOUND,
            $sformatf("owed credits took %0d cycles to drain after the first grant", t_zero - t_grant));
      check(late_retry < 0, $sformatf("RetryAck in cycle %0d after the owed credits had drained", late_retry));
      check(admitted >= (t_end - t_zero) / 8,
            $sformatf("setup: only %0d new requests admitted in the %0d cycles after the drain", admitted, t_end - t_zero));
    end
    drain();

    // Every RetryAck followed by one PCrdGrant
    retries = 0;
    grants = 0;
    for (int k = 0; k < CLUSTERS; k++) begin
      retries += int'(env.cl[k].retry_acks);
      grants  += int'(env.cl[k].pcrd_grants);
    end
    check(retries == grants, $sformatf("%0d RetryAcks and %0d PCrdGrants at the clusters", retries, grants));
  endtask
endclass

// =============================================================================
// Retried Evict, then a read of the same line by the same cluster
// =============================================================================
// The fill and four WriteBacks whose CBWriteData is held take all 96
// trackers, so cluster 0's Evict waits at the head of the priority lane and
// is retried. The cluster then wants the line back. Rule 1 keeps its read
// back until the Evict's resend has completed, and a later ReadUnique from
// another cluster must then snoop it.
class blr_test_admit_evict_read extends blr_test_retry_wait_claims;

  virtual task body();
    line_addr_t x = line_of(0, 2500);
    line_addr_t wb[4];
    int         a_evict, a_resend, a_read;
    int unsigned refused = 0;
    longint     t0, evict_done = -1, issued = -1, snoops0;
    bit         released = 0;
    start();
    load(0, x);
    expect_state(0, x, ST_E, "setup");
    for (int i = 0; i < 4; i++) begin
      wb[i] = line_of(0, 2000 + i);
      store(1 + i, wb[i]);
    end
    fill(FILL);

    // WriteBacks hold the reserved trackers
    for (int i = 0; i < 4; i++) begin
      env.cl[1 + i].hold_cb_data = 1'b1;
      env.cl[1 + i].evict_line(wb[i]);
    end
    wait_count(RW_ALLOC, 4, 200, "setup: WriteBacks admitted");
    env.cycles(RSP_SLACK);
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free with the WriteBacks held", rw_free[0]));

    // Evict, retried after its own wait
    cfg.evict_notice = 1;
    env.cl[0].evict_line(x);
    cfg.evict_notice = 0;
    wait_arrival(x, 1, a_evict);

    // The cluster asks for the line in every cycle. The WriteBacks' data is
    // let go once the Evict has its RetryAck, so trackers free and the owed
    // eviction credit is granted.
    t0 = tb_cycle;
    forever begin
      if (evict_done < 0 && env.cl[0].done_by_op[REQ_EVICT] > 0) evict_done = tb_cycle;
      if (env.cl[0].access(x, 1'b0)) break;
      refused++;
      if (!released && rsp_cycle(a_evict, RW_RETRY) >= 0) begin
        for (int i = 0; i < 4; i++) env.cl[1 + i].release_cb_data();
        released = 1;
      end
      env.cycles(1);
      if (tb_cycle - t0 > 5000) begin
        tb_error("read of the evicted line never issued");
        break;
      end
    end
    issued = tb_cycle;
    if (!released) for (int i = 0; i < 4; i++) env.cl[1 + i].release_cb_data();
    wait_line(0, x);

    expect_held(a_evict, "Evict at the head of the priority lane");
    a_resend = find_req(x, 0, REQ_EVICT, 0);
    a_read   = find_req(x, 0, REQ_READ_SHARED, 1);
    if (a_resend < 0) tb_error("no resend of the Evict");
    if (a_read < 0) tb_error("read of the evicted line never reached slice 0");
    if (a_resend >= 0 && a_read >= 0) begin
      check(alloc_cycle(a_resend) >= 0, "resend of the Evict not admitted");
      check(rw_log[0][a_read].cycle > rw_log[0][a_resend].cycle, "read arrived ahead of the Evict's resend");
    end
    check(refused > RETRY_WAIT, $sformatf("setup: the cluster asked for the line in only %0d cycles", refused));
    check(evict_done >= 0 && issued >= evict_done,
          $sformatf("read issued in cycle %0d, the Evict completed in cycle %0d", issued, evict_done));
    expect_state(0, x, ST_E, "after the read that followed the Evict");

    // The reader must be snooped by a ReadUnique from another cluster
    snoops0 = env.cl[0].snoops_seen[SNP_UNIQUE];
    store(6, x);
    check(env.cl[0].snoops_seen[SNP_UNIQUE] == snoops0 + 1,
          $sformatf("cluster 0 got %0d SnpUnique for the ReadUnique of cluster 6",
                    env.cl[0].snoops_seen[SNP_UNIQUE] - snoops0));
    expect_state(0, x, ST_I, "after the ReadUnique of cluster 6");
    expect_state(6, x, ST_M, "after its store");
    drain();
  endtask
endclass

// =============================================================================
// Back-invalidation table full
// =============================================================================
// WAYS lines of one set, each read by two clusters, fill its SF set with
// shared entries. With the SNP credits of slice 0 held, the BI of each further
// miss in the set cannot snoop once the slice has spent the credits it holds,
// and stays live. Misses are sent one at a time until the 16 BI entries and
// the number of overflow BIs asked for are live, which the free count shows
// with nothing else live.
//
// The first WAYS victims are made shared because the BI of a unique victim
// that is not in the LLC reserves a WBB entry. Unique victims alone would take
// all 16 WBB entries first, and the next miss would sleep for one while the
// credits are held. Later victims are setup misses and unique, but fewer of
// them stay live than the WBB holds.
//
// BI_SET is a set that none of the fill reads, the short read or the heads of
// the test below falls in. A fill read in the BI set would wait for a BI
// tracker and stop admission before the case is set up.
class blr_test_admit_bi_base extends blr_test_retry_wait_claims;
  localparam int unsigned BI_SET     = 41;
  localparam int unsigned MISS_BOUND = 2000;

  line_addr_t  set_lines[$];
  int unsigned next_set_line;

  function int unsigned ovf_live();
    int unsigned n = 0;
    for (int k = 0; k < RSVD_TRACKERS; k++) n += rw_ovf_valid[0][k];
    return n;
  endfunction

  task fill_bis(output bit ok, input int unsigned overflow = RSVD_TRACKERS);
    int unsigned cap;
    longint      t0;
    ok = 0;
    lines_in_set(0, set_t'(BI_SET), 2 * WAYS + BI_ENTRIES + 3 * RSVD_TRACKERS + cfg.out_slots, set_lines);
    cap = set_lines.size() - 2;
    cfg.rd_lat = RD_SHORT;

    // Shared SF entries
    for (int i = 0; i < WAYS; i++) begin
      load(i % CLUSTERS, set_lines[i]);
      load((i + CLUSTERS / 2) % CLUSTERS, set_lines[i]);
      expect_state(i % CLUSTERS, set_lines[i], ST_S, "setup, first reader");
      expect_state((i + CLUSTERS / 2) % CLUSTERS, set_lines[i], ST_S, "setup, second reader");
    end
    env.cycles(32);
    next_set_line = WAYS;
    env.mesh.hold_snp_crd[0] = 1;

    // One miss at a time until every BI entry and the overflow BIs are taken
    while (rw_bi_busy[0] < BI_ENTRIES || rw_free[0] > TRACKERS - overflow) begin
      int unsigned c = next_set_line % CLUSTERS;
      line_addr_t  la = set_lines[next_set_line];
      if (next_set_line >= cap) begin
        tb_error($sformatf("setup: %0d misses in set %0d left %0d trackers free", next_set_line - WAYS, BI_SET, rw_free[0]));
        return;
      end
      load(c, la, 0);
      t0 = tb_cycle;
      while (env.cl[c].by_line.exists(la) && tb_cycle - t0 < MISS_BOUND) env.cycles(1);
      if (env.cl[c].by_line.exists(la)) begin
        tb_error($sformatf("setup: miss %0d in set %0d not done within %0d cycles with %0d of %0d BI entries and %0d trackers busy, so the BI table cannot be filled",
                           next_set_line - WAYS + 1, BI_SET, MISS_BOUND, rw_bi_busy[0], BI_ENTRIES,
                           TRACKERS - rw_free[0]));
        for (int k = 0; k < TRACKERS; k++)
          if (rw_trk_state[0][k] != 0) begin
            blr_tracker_pkg::trk_state_e state;
            res_e                        res;
            state = blr_tracker_pkg::trk_state_e'(rw_trk_state[0][k]);
            res   = res_e'(rw_trk_res[0][k]);
            $display("  tracker %0d: %s, sleep resource %s", k, state.name(), res.name());
          end
        for (int k = 0; k < RSVD_TRACKERS; k++)
          $display("  overflow slot %0d: %s, tracker %0d", k, rw_ovf_valid[0][k] ? "valid" : "free", rw_ovf_id[0][k]);
        env.dump_outstanding();
        return;
      end
      next_set_line++;
      env.cycles(32);
    end
    check(rw_free[0] == TRACKERS - overflow && ovf_live() == overflow,
          $sformatf("setup: %0d trackers free and %0d overflow BIs live with the BI table full, expected %0d and %0d",
                    rw_free[0], ovf_live(), TRACKERS - overflow, overflow));
    $display("BI table full after %0d misses in set %0d: %0d BI entries, %0d overflow BIs and %0d trackers busy",
             next_set_line - WAYS, BI_SET, rw_bi_busy[0], ovf_live(), TRACKERS - rw_free[0]);
    ok = 1;
  endtask

  function line_addr_t next_bi_line();
    return set_lines[next_set_line++];
  endfunction

  // Every RetryAck sent within the BI wait and none after it
  function bit during_trk(longint c);
    return trk_high.size() > 0 && c >= trk_high[0] && c <= trk_high[trk_high.size() - 1] + RSP_SLACK;
  endfunction

  task release_bis(int unsigned limit = 4000);
    longint t0 = tb_cycle;
    longint last;
    env.mesh.hold_snp_crd[0] = 0;
    last = rw_trk_wait[0];
    forever begin
      env.cycles(16);
      if (rw_trk_wait[0] == last) break;
      last = rw_trk_wait[0];
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("the pass still waits for a BI tracker %0d cycles after the snoops were let go", limit));
        break;
      end
    end
  endtask
endclass

// =============================================================================
// New requests that arrive while a pass waits for a BI tracker
// =============================================================================
// Two phases, each checked against section 5.7: no PCrdGrant and no new
// request admitted while a pass waits for a BI tracker, and heads answered
// during the wait before their counts run out.
//
// The held phase keeps one such wait for HOLD cycles. Shared SF entries fill
// the BI set, and with every snoop held in the mesh each further miss in the
// set leaves a BI live, until all 16 BI entries are busy with fewer than four
// overflow BIs live. The fill leaves only the reserved trackers free. A read
// of a line that the I/O agent wrote, so that it hits in the LLC and misses in
// the SF, is retried, and a timer read's tracker is granted to it. Four
// WriteBacks with held CBWriteData then take the trackers beyond the held
// one, so the resend's pass needs an overflow tracker and finds none, and
// waits while the heads that follow it are retried and their credits owed.
// One WriteBack is then let go, and its tracker must go to the pass and not
// to a PCrdGrant. The test fails when no wait of RSP_SLACK + 1 cycles with a
// credit owed was seen, because the PCrdGrant check did not run then.
//
// The stream phase sends reads of slice-0 lines in a quarter of the sets,
// every other cycle, while the fill holds the normal trackers for FILL_LAT
// cycles. Their BIs wait behind reads still in flight and the BI entries run
// out. Whether a pass then waits for a BI tracker depends on the overflow
// slots, so this phase is not required to raise a wait. A domain reset
// between the phases gives the stream a clean slice.
class blr_test_retry_wait_trk_wait extends blr_test_admit_bi_base;
  localparam int unsigned FILL_LAT    = 800;
  localparam int unsigned STREAM_LAT  = 100;
  localparam int unsigned LOAD_CYCLES = 5000;
  localparam int unsigned HOLD        = 200;
  localparam int unsigned HEADS       = 3;
  localparam int unsigned TIMER_LAT   = 500;
  localparam longint      LIMIT       = 80000;

  int unsigned stream_set;
  tag_t        stream_tag[SETS / 4];
  bit          high_at[longint];

  // Round robin over the first quarter of the sets, a new tag each time
  function line_addr_t next_line();
    line_addr_t la;
    stream_set = (stream_set + 1) % (SETS / 4);
    do begin
      stream_tag[stream_set]++;
      la = addr_of(stream_tag[stream_set], set_t'(stream_set));
    end while (cfg.slice_of(la) != 0);
    return la;
  endfunction

  // trk_wait high in some cycle from c - back to c. A BI wait can be
  // shorter than the lag of a RetryAck to the ingress output.
  function bit trk_within(longint c, int unsigned back);
    for (longint t = c - back; t <= c; t++) if (high_at.exists(t)) return 1;
    return 0;
  endfunction

  // trk_wait high in every cycle from c - back to c
  function bit trk_through(longint c, int unsigned back);
    for (longint t = c - back; t <= c; t++) if (!high_at.exists(t)) return 0;
    return 1;
  endfunction

  // Section 5.7 over the log of one phase. Returns the number of cycles in
  // which a PCrdGrant would have been caught: trk_wait high through the
  // RSP_SLACK cycles before it while a credit was owed.
  function int check_wait(string phase, output int early);
    int grants_in = 0, allocs_in = 0, armed = 0, owed = 0;
    early = 0;
    high_at.delete();
    foreach (trk_high[i]) high_at[trk_high[i]] = 1'b1;
    foreach (rw_log[0][i]) begin
      rw_event_t e = rw_log[0][i];
      if (e.kind == RW_RETRY) owed++;
      if (e.kind == RW_GRANT && owed > 0) owed--;
      if (e.kind == RW_TRK && owed > 0 && trk_through(e.cycle, RSP_SLACK)) armed++;
      if (e.kind == RW_GRANT && trk_through(e.cycle, RSP_SLACK)) grants_in++;
      if (e.kind == RW_ALLOC && e.allow_retry && trk_through(e.cycle, 2)) allocs_in++;
      if (e.kind == RW_RETRY && trk_within(e.cycle, RSP_SLACK))
        for (int j = i - 1; j >= 0; j--)
          if (rw_log[0][j].kind == RW_ARRIVE && rw_log[0][j].node == e.node && rw_log[0][j].txn == e.txn) begin
            if (e.cycle - rw_log[0][j].cycle < RETRY_WAIT) early++;
            break;
          end
    end
    $display("trk_wait %s: %0d cycles with a pass waiting for a BI tracker, %0d of them checked for PCrdGrant, %0d RetryAcks inside the wait before the count ran out",
             phase, trk_high.size(), armed, early);
    check(grants_in == 0, $sformatf("%s: %0d PCrdGrants while a pass waited for a BI tracker", phase, grants_in));
    check(allocs_in == 0, $sformatf("%s: %0d new requests admitted while a pass waited for a BI tracker", phase,
                                    allocs_in));
    check(trk_high.size() == 0 || early > 0,
          $sformatf("%s: no head was answered during the BI wait before its count ran out", phase));
    return armed;
  endfunction

  function void let_go();
    for (int i = 0; i < RSVD_TRACKERS; i++) env.cl[1 + i].release_cb_data();
    for (int c = 0; c < CLUSTERS; c++) env.mesh.hold_snp_to[c] = 1'b0;
  endfunction

  // Longest run of consecutive cycles in trk_high from cycle from on
  function int unsigned longest_run(longint first);
    int unsigned run = 0, best = 0;
    longint      last = -2;
    foreach (trk_high[i]) begin
      if (trk_high[i] < first) continue;
      run  = trk_high[i] == last + 1 ? run + 1 : 1;
      last = trk_high[i];
      if (run > best) best = run;
    end
    return best;
  endfunction

  // Busy trackers and overflow slots, for setup messages
  function void show_trackers();
    for (int k = 0; k < TRACKERS; k++)
      if (rw_trk_state[0][k] != 0) begin
        blr_tracker_pkg::trk_state_e state;
        res_e                        res;
        state = blr_tracker_pkg::trk_state_e'(rw_trk_state[0][k]);
        res   = res_e'(rw_trk_res[0][k]);
        $display("  tracker %0d: %s, sleep resource %s", k, state.name(), res.name());
      end
    for (int k = 0; k < RSVD_TRACKERS; k++)
      $display("  overflow slot %0d: %s, tracker %0d", k, rw_ovf_valid[0][k] ? "valid" : "free", rw_ovf_id[0][k]);
  endfunction

  task held_phase();
    line_addr_t  wb[RSVD_TRACKERS];
    line_addr_t  timer = line_of(0, 999);
    line_addr_t  x;
    line_addr_t  heads[HEADS];
    int          a_x, a_resend, a_head, early, armed;
    int unsigned overflow;
    longint      t0, reads0, rose, released, grant_at = -1, fell = -1, last;
    lines_in_set(0, set_t'(BI_SET), 2 * WAYS + BI_ENTRIES, set_lines);
    for (int i = 0; i < RSVD_TRACKERS; i++) begin
      wb[i] = line_of(0, 2000 + i);
      store(1 + i, wb[i]);
    end

    // Shared SF entries fill the BI set
    for (int i = 0; i < WAYS; i++) begin
      load(i % CLUSTERS, set_lines[i]);
      load((i + CLUSTERS / 2) % CLUSTERS, set_lines[i]);
    end
    env.cycles(32);
    next_set_line = WAYS;

    // Every BI entry busy behind its held snoop
    for (int c = 0; c < CLUSTERS; c++) env.mesh.hold_snp_to[c] = 1'b1;
    while (rw_bi_busy[0] < BI_ENTRIES) begin
      int unsigned c = next_set_line % CLUSTERS;
      line_addr_t  la;
      if (next_set_line >= set_lines.size() - 1) begin
        tb_error($sformatf("setup: %0d misses in set %0d left %0d BI entries busy", next_set_line - WAYS, BI_SET,
                           rw_bi_busy[0]));
        let_go();
        return;
      end
      la = next_bi_line();
      load(c, la, 0);
      t0 = tb_cycle;
      while (env.cl[c].by_line.exists(la) && tb_cycle - t0 < MISS_BOUND) env.cycles(1);
      if (env.cl[c].by_line.exists(la)) begin
        tb_error($sformatf("setup: miss in set %0d not done within %0d cycles with %0d BI entries busy", BI_SET,
                           MISS_BOUND, rw_bi_busy[0]));
        let_go();
        return;
      end
      env.cycles(32);
    end
    overflow = 0;
    for (int k = 0; k < RSVD_TRACKERS; k++) if (rw_ovf_valid[0][k]) overflow++;
    $display("trk_wait held: %0d BI entries busy after %0d misses in set %0d, %0d overflow BIs live, %0d trackers busy",
             rw_bi_busy[0], next_set_line - WAYS, BI_SET, overflow, TRACKERS - rw_free[0]);
    show_trackers();
    check(overflow < RSVD_TRACKERS, "setup: every overflow slot is live, so no freed tracker could serve a pass");
    x = next_bi_line();
    io_write(x, '1);

    // A timer read, then the fill leaves only the reserved trackers free
    cfg.rd_lat = TIMER_LAT;
    reads0 = env.mem[0].reads;
    load(4, timer, 0);
    t0 = tb_cycle;
    while (env.mem[0].reads == reads0 && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads > reads0, "setup: the timer read never reached memory");
    fill(rw_free[0] - RSVD_TRACKERS, 1000, TRACKERS - rw_free[0]);
    watch_trk_wait();

    // The read of X is retried, and the timer read's tracker is granted to it
    load(5, x, 0);
    wait_arrival(x, 1, a_x);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_x, "read of X");
    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < 2 * TIMER_LAT) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_x, RW_GRANT);
    end
    if (grant_at < 0) begin
      tb_error("setup: no PCrdGrant for the read of X");
      let_go();
      return;
    end

    // WriteBacks with held data take the trackers beyond the held one before
    // the resend arrives, and heads wait behind them
    for (int i = 0; i < RSVD_TRACKERS; i++) begin
      env.cl[1 + i].hold_cb_data = 1'b1;
      env.cl[1 + i].evict_line(wb[i]);
    end
    for (int i = 0; i < HEADS; i++) begin
      heads[i] = line_of(0, 3000 + i);
      load(6 + i, heads[i], 0);
    end
    t0 = tb_cycle;
    while (trk_high.size() == 0 && tb_cycle - t0 < 400) env.cycles(1);
    a_resend = find_arrival(x, 0);
    if (trk_high.size() == 0) begin
      tb_error($sformatf("setup: no pass waited for a BI tracker (resend of X %s, %0d trackers free, %0d held)",
                         a_resend < 0 ? "not arrived" : "arrived", rw_free[0], rw_held[0]));
      show_trackers();
      let_go();
      return;
    end
    rose = trk_high[0];
    check(a_resend >= 0, "setup: the resend of X did not arrive before the wait");

    // Held wait, then one tracker frees and must go to the pass
    env.cycles(HOLD);
    check(longest_run(rose) >= HOLD - 4,
          $sformatf("setup: the BI wait broke off, longest run %0d cycles of %0d", longest_run(rose), HOLD));
    released = tb_cycle;
    env.cl[1].release_cb_data();
    last = rw_trk_wait[0];
    t0 = tb_cycle;
    while (fell < 0 && tb_cycle - t0 < 2000) begin
      env.cycles(1);
      if (rw_trk_wait[0] == last) fell = tb_cycle;
      last = rw_trk_wait[0];
    end
    if (fell < 0) tb_error("the pass still waited for a BI tracker 2000 cycles after a tracker was freed");
    else $display("trk_wait held: wait from cycle %0d, tracker freed in cycle %0d, wait over by cycle %0d", rose,
                  released, fell);
    a_head = find_arrival(heads[0], 1);
    if (a_head >= 0) begin
      longint r = rsp_cycle(a_head, RW_RETRY);
      check(r >= 0 && r < rw_log[0][a_head].cycle + RETRY_WAIT && r <= rose + 4 + 2 * RSP_SLACK,
            $sformatf("first head answered in cycle %0d, arrived in %0d, the BI wait began in %0d", r,
                      rw_log[0][a_head].cycle, rose));
    end else tb_error("first head never reached slice 0");

    // Everything let go, then the checks over the log
    env.cycles(RSP_SLACK);
    let_go();
    wait_line(5, x, 10000);
    for (int i = 0; i < HEADS; i++) wait_line(6 + i, heads[i], 10000);
    trk_watch = 0;
    armed = check_wait("held", early);
    check(armed > 0, "the PCrdGrant check did not run: no BI wait of RSP_SLACK + 1 cycles with a credit owed");
    settle();
  endtask

  task stream_phase();
    longint      t_load;
    int unsigned c = 0;
    int          early;
    line_addr_t  la;
    trk_high.delete();
    fill(FILL, 1000, 0, FILL_LAT);
    watch_trk_wait();
    cfg.rd_lat = STREAM_LAT;
    for (int k = 0; k < SETS / 4; k++) stream_tag[k] = tag_t'(32'h3_0000 + k);
    la = next_line();

    t_load = tb_cycle;
    while (tb_cycle - t_load < LOAD_CYCLES) begin
      if (env.cl[c].access(la, 1'b0)) la = next_line();
      c = (c + 1) % CLUSTERS;
      env.cycles(2);
    end
    trk_watch = 0;
    void'(check_wait("stream", early));
    settle();
  endtask

  virtual task body();
    int retries = 0, grants = 0;
    cycle_limit(LIMIT);
    start();
    held_phase();

    // A clean slice for the stream, as the held phase leaves lines in the
    // clusters and the SF
    env.reset_domain(3);
    env.wait_ready();
    env.cycles(32);
    stream_phase();
    env.final_check();
    for (int k = 0; k < CLUSTERS; k++) begin
      retries += int'(env.cl[k].retry_acks);
      grants  += int'(env.cl[k].pcrd_grants);
    end
    check(retries == grants, $sformatf("%0d RetryAcks and %0d PCrdGrants at the clusters", retries, grants));
  endtask
endclass

// =============================================================================
// BI overflow while new requests already wait
// =============================================================================
// The 16 BI entries and all but one overflow slot hold BIs, and the fill
// leaves only the reserved trackers free. A read of a line of the full BI set
// is retried, and a short read's tracker is granted to it. WriteBacks with
// held CBWriteData then take every tracker beyond the held one, and two new
// requests reach the head ahead of the resend and wait. The resend is decided
// past them, and its pass finds an overflow slot free but no tracker for the
// overflow offer, so it waits for a BI tracker and both waiting heads must be
// answered at once. A WriteBack sent during the wait is retried, so an
// eviction credit is owed that a single free tracker could grant. The
// CBWriteData is then let go, and the freed trackers must go to the waiting
// pass before any PCrdGrant.
//
// The line is first written by the I/O agent, so it is in the LLC and in no
// cluster and the read hits in the LLC and misses in the SF. The fill holds
// all 64 memory read trackers, and a read that missed in the LLC would be
// replayed for one of them before it asked for a BI tracker.
class blr_test_admit_bi_overflow extends blr_test_admit_bi_base;
  localparam int unsigned OVF_LIVE   = RSVD_TRACKERS - 1;
  localparam int unsigned WBS        = RSVD_TRACKERS;
  localparam int unsigned WB_CLUSTER = 8;
  localparam int unsigned LEND_BOUND = 500;

  line_addr_t wb[WBS + 1];

  function void release_wbs();
    for (int i = 0; i < WBS; i++) env.cl[WB_CLUSTER + i].release_cb_data();
  endfunction

  // Admission events and BI wait spans from the release to now
  function void show_release(longint from);
    longint span = -1;
    $display("bi_overflow: CBWriteData let go in cycle %0d", from);
    foreach (rw_log[0][i]) begin
      rw_event_t e = rw_log[0][i];
      if (e.cycle < from) continue;
      if (e.kind == RW_TRK) begin
        if (span < 0) span = e.cycle;
        if (i + 1 < rw_log[0].size() && rw_log[0][i + 1].kind == RW_TRK && rw_log[0][i + 1].cycle == e.cycle + 1)
          continue;
        $display("  cycles %0d to %0d: BI wait high", span, e.cycle);
        span = -1;
      end else
        $display("  cycle %0d: event %0d of node %0d, %0d trackers free", e.cycle, e.kind, e.node, e.free);
    end
  endfunction

  virtual task body();
    line_addr_t  timer = line_of(0, 999);
    line_addr_t  bi_miss;
    line_addr_t  h[2];
    int          a_miss, a_resend, a_h[2], a_late;
    int unsigned fill_n;
    longint      reads0, t0, grant_at = -1, r[2], al, lend_at, waited, late_grant;
    bit          ok;
    start();

    // Test lines outside the BI set
    fill_n = FILL - OVF_LIVE - 1;
    for (int i = 0; i < 2; i++) h[i] = line_of(0, 3000 + i);
    for (int i = 0; i <= WBS; i++) wb[i] = line_of(0, 2000 + i);
    check(set_of(timer) != BI_SET, "setup: the short read falls in the BI set");
    foreach (h[i]) check(set_of(h[i]) != BI_SET, $sformatf("setup: head %0d falls in the BI set", i));
    foreach (wb[i]) check(set_of(wb[i]) != BI_SET, $sformatf("setup: WriteBack %0d falls in the BI set", i));
    for (int i = 0; i < fill_n; i++)
      check(set_of(line_of(0, 1000 + i)) != BI_SET, $sformatf("setup: fill read %0d falls in the BI set", i));

    // Dirty lines for the WriteBacks
    foreach (wb[i]) begin
      store(WB_CLUSTER + i, wb[i]);
      expect_state(WB_CLUSTER + i, wb[i], ST_M, "setup, WriteBack line");
    end

    fill_bis(ok, OVF_LIVE);
    if (!ok) begin
      finish();
      return;
    end
    bi_miss = next_bi_line();
    io_write(bi_miss, '1);

    // The fill leaves exactly the reserved trackers free
    cfg.rd_lat = 500;
    reads0 = env.mem[0].reads;
    load(4, timer, 0);
    t0 = tb_cycle;
    while (env.mem[0].reads == reads0 && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads > reads0, "setup: the short read never reached memory");
    fill(fill_n, 1000, 1 + OVF_LIVE);
    watch_trk_wait();

    // Read in the set, retried after its own wait
    load(2, bi_miss, 0);
    wait_arrival(bi_miss, 1, a_miss);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_miss, "miss in the BI set");
    check(trk_high.size() == 0, "setup: a pass waited for a BI tracker before the resend");

    // The short read retires and its tracker is granted
    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < 2000) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_miss, RW_GRANT);
    end
    if (grant_at < 0) begin
      tb_error("no PCrdGrant for the miss in the BI set");
      finish();
      return;
    end

    // WriteBacks ahead of the resend in the priority lane, two heads in the new lane
    for (int i = 0; i < WBS; i++) begin
      env.cl[WB_CLUSTER + i].hold_cb_data = 1'b1;
      env.cl[WB_CLUSTER + i].evict_line(wb[i]);
    end
    for (int i = 0; i < 2; i++) load(5 + i, h[i], 0);
    wait_arrival(bi_miss, 0, a_resend);
    for (int i = 0; i < 2; i++) a_h[i] = find_arrival(h[i], 1);
    t0 = tb_cycle;
    while (trk_high.size() == 0 && tb_cycle - t0 < 200) env.cycles(1);
    env.cycles(4 + 4 * RSP_SLACK);

    check(a_h[0] >= 0 && a_h[0] < a_resend, "setup: the first head did not arrive ahead of the resend");
    al = alloc_cycle(a_resend);
    if (al < 0) tb_error("resend not admitted past the waiting heads");
    else check(al <= rw_log[0][a_resend].cycle + 4,
               $sformatf("resend admitted %0d cycles after arrival", al - rw_log[0][a_resend].cycle));
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free with the WriteBacks and the resend admitted", rw_free[0]));
    check(ovf_live() == OVF_LIVE && rw_bi_busy[0] == BI_ENTRIES,
          $sformatf("setup: %0d BI entries and %0d overflow BIs live at the resend's pass, expected %0d and %0d",
                    rw_bi_busy[0], ovf_live(), BI_ENTRIES, OVF_LIVE));
    if (trk_high.size() == 0) begin
      tb_error("the resend's pass did not wait for a BI tracker");
      release_wbs();
      release_bis();
      finish();
      return;
    end
    for (int i = 0; i < 2; i++) begin
      r[i] = rsp_cycle(a_h[i], RW_RETRY);
      if (r[i] < 0) tb_error($sformatf("waiting head %0d got no RetryAck during the BI wait", i));
      else begin
        check(r[i] >= trk_high[0], $sformatf("waiting head %0d answered before the BI wait began", i));
        check(r[i] <= trk_high[0] + 4 + 2 * RSP_SLACK,
              $sformatf("waiting head %0d answered %0d cycles into the BI wait", i, r[i] - trk_high[0]));
        check(r[i] < rw_log[0][a_h[i]].cycle + RETRY_WAIT,
              $sformatf("waiting head %0d answered %0d cycles after arrival, by its count and not by the BI wait",
                        i, r[i] - rw_log[0][a_h[i]].cycle));
      end
    end

    // An eviction credit owed during the wait
    env.cl[WB_CLUSTER + WBS].evict_line(wb[WBS]);
    wait_arrival(wb[WBS], 1, a_late);
    env.cycles(RSP_SLACK + 4);
    check(rsp_cycle(a_late, RW_RETRY) >= 0, "setup: the WriteBack sent during the BI wait got no RetryAck");

    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_GRANT && rw_log[0][i].cycle > trk_high[0] + RSP_SLACK)
        tb_error($sformatf("PCrdGrant in cycle %0d while a pass waits for a BI tracker", rw_log[0][i].cycle));

    // The WriteBacks retire, and the overflow lend goes to the waiting pass
    release_wbs();
    t0 = tb_cycle;
    while (ovf_live() < RSVD_TRACKERS && tb_cycle - t0 < LEND_BOUND) env.cycles(1);
    show_release(t0);
    lend_at = tb_cycle;
    if (ovf_live() < RSVD_TRACKERS)
      tb_error($sformatf("no tracker lent to the waiting pass within %0d cycles of the CBWriteData, %0d trackers free",
                         LEND_BOUND, rw_free[0]));
    else begin
      foreach (rw_log[0][i])
        if (rw_log[0][i].kind == RW_GRANT && rw_log[0][i].cycle > grant_at && rw_log[0][i].cycle <= lend_at)
          tb_error($sformatf("PCrdGrant in cycle %0d, before the waiting pass got its tracker in cycle %0d",
                             rw_log[0][i].cycle, lend_at));
      env.cycles(RSP_SLACK);
      waited = rw_trk_wait[0];
      env.cycles(16);
      check(rw_trk_wait[0] == waited, "the BI wait stayed high after the waiting pass got its tracker");
      late_grant = rsp_cycle(a_late, RW_GRANT);
      check(late_grant > lend_at, "the owed eviction credit was not granted after the lend");
      wait_line(2, bi_miss, LEND_BOUND);
      $display("bi_overflow: BI wait from cycle %0d, tracker lent in cycle %0d, eviction credit granted in cycle %0d",
               trk_high[0], lend_at, late_grant);
    end

    release_bis();
    finish();
  endtask
endclass

// =============================================================================
// Two I/O writes to one line, the first retried
// =============================================================================
// W1 waits out its count and is retried, W2 waits behind it. Three short
// reads retire just after W1's RetryAck: the first freed tracker is granted
// to W1, and the next ones admit W2 while W1's resend is still in the fabric.
// The line must end with the data of the write accepted last.
class blr_test_retry_wait_order_io extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t x = line_of(0, 2600);
    blr_req     w[2];
    int         a_w1, a_resend;
    longint     due, al_w2 = -1, al_resend = -1;
    int         later;
    start();
    timed_reads(3, 400, 990, due);
    fill(FILL - 3, 1000, 3);

    // W1 arrives 24 cycles before the short reads are due
    while (tb_cycle < due - 24 - cfg.lat) env.cycles(1);
    for (int i = 0; i < 2; i++) begin
      void'(env.io.write(x, '1, -1));
      foreach (env.io.by_txn[t]) if (env.io.by_txn[t].la == x && (i == 0 || env.io.by_txn[t] != w[0])) w[i] = env.io.by_txn[t];
    end
    wait_arrival(x, 1, a_w1);
    io_wait(x);

    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].addr == x) begin
        if (rw_log[0][i].allow_retry) al_w2 = rw_log[0][i].cycle;
        else al_resend = rw_log[0][i].cycle;
      end
    a_resend = find_arrival(x, 0);
    expect_held(a_w1, "first write");
    if (al_w2 < 0 || al_resend < 0) begin
      tb_error($sformatf("write admissions: W2 in cycle %0d, W1's resend in cycle %0d", al_w2, al_resend));
      drain();
      return;
    end
    check(al_w2 < al_resend, "setup: W1's resend was accepted before W2, not the case of the review");
    later = al_w2 < al_resend ? 0 : 1;
    $display("order io: W2 admitted in cycle %0d, W1's resend in cycle %0d", al_w2, al_resend);

    // Read back through a cluster: the write accepted last wins
    cfg.rd_lat = RD_SHORT;
    load(1, x);
    check(env.cl[1].cdata.exists(x) && env.cl[1].cdata[x] == w[later].data,
          $sformatf("line holds the data of W%0d, expected that of W%0d, accepted last",
                    (env.cl[1].cdata.exists(x) && env.cl[1].cdata[x] == w[1 - later].data) ? 2 - later : 0,
                    later + 1));
    drain();
  endtask
endclass

// =============================================================================
// WriteBack waiting in the REQ queue while its line is snooped
// =============================================================================
// Eight snoops spend slice 0's SNP credits with the mesh holding their
// return. Cluster 0's ReadUnique of X, which cluster 1 holds in M, is then
// admitted and its SnpUnique waits in the slice. The fill and four WriteBacks
// with held CBWriteData take every tracker, and cluster 1 writes X back. Its
// WriteBack waits at the head of the priority lane. The snoop is let go: by
// rule 7 cluster 1 answers with the WriteBack's data, the ReadUnique completes
// and frees its tracker, and the WriteBack is answered within its wait and
// later sends its CBWriteData cancelled. Nothing waits on the REQ queue.
class blr_test_retry_wait_writeback_snoop extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t x = line_of(0, 2500);
    line_addr_t y[$];
    line_addr_t wb[4];
    int         a_wb, a_resend;
    longint     r, al, t0, cancels0, read_done = -1;
    start();
    store(1, x);
    for (int i = 0; i < 8; i++) begin
      y.push_back(line_of(0, 2700 + i));
      store(8, y[i]);
    end
    for (int i = 0; i < 4; i++) begin
      wb[i] = line_of(0, 2000 + i);
      store(2 + i, wb[i]);
    end

    // Spend the SNP credits
    env.mesh.hold_snp_crd[0] = 1;
    env.cycles(4);
    foreach (y[i]) load(9, y[i]);
    env.cycles(16);

    // ReadUnique of X with its snoop held in the slice
    fill(FILL - 1, 1000);
    rw_on = 1'b1;
    store(0, x, 0);
    wait_count(RW_ALLOC, 1, 200, "setup: ReadUnique admitted");
    for (int i = 0; i < 4; i++) begin
      env.cl[2 + i].hold_cb_data = 1'b1;
      env.cl[2 + i].evict_line(wb[i]);
    end
    wait_count(RW_ALLOC, 5, 200, "setup: WriteBacks admitted");
    env.cycles(RSP_SLACK);
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free", rw_free[0]));

    // X written back while the snoop waits
    cancels0 = env.cl[1].wb_cancelled;
    env.cl[1].evict_line(x);
    t0 = tb_cycle;
    a_wb = find_req(x, 1, REQ_WRITE_BACK, 1);
    while (a_wb < 0 && tb_cycle - t0 < 500) begin
      env.cycles(1);
      a_wb = find_req(x, 1, REQ_WRITE_BACK, 1);
    end
    if (a_wb < 0) begin
      tb_error("WriteBack of X never reached slice 0");
      env.mesh.hold_snp_crd[0] = 0;
      for (int i = 0; i < 4; i++) env.cl[2 + i].release_cb_data();
      drain();
      return;
    end
    env.cycles(8);
    check(rsp_cycle(a_wb, RW_RETRY) < 0 && alloc_cycle(a_wb) < 0,
          $sformatf("WriteBack at the priority-lane head decided within 8 cycles of its arrival in cycle %0d (RetryAck in cycle %0d, admitted in cycle %0d, %0d trackers free)",
                    rw_log[0][a_wb].cycle, rsp_cycle(a_wb, RW_RETRY), alloc_cycle(a_wb), rw_free[0]));
    env.mesh.hold_snp_crd[0] = 0;

    t0 = tb_cycle;
    while (env.cl[0].by_line.exists(x) && tb_cycle - t0 < 2000) env.cycles(1);
    if (env.cl[0].by_line.exists(x)) tb_error("ReadUnique of X did not complete while the WriteBack waited");
    else read_done = tb_cycle;
    wait_line(1, x);
    env.cycles(RSP_SLACK);

    // The WriteBack head was answered within its wait
    r  = rsp_cycle(a_wb, RW_RETRY);
    al = alloc_cycle(a_wb);
    check(r >= 0 || al >= 0, "WriteBack neither retried nor admitted");
    if (r >= 0) check(r <= rw_log[0][a_wb].cycle + RETRY_WAIT + RSP_SLACK,
                      $sformatf("WriteBack answered %0d cycles after arrival", r - rw_log[0][a_wb].cycle));
    a_resend = find_req(x, 1, REQ_WRITE_BACK, 0);
    if (r >= 0) check(a_resend >= 0 && alloc_cycle(a_resend) >= 0, "retried WriteBack not resent and admitted");
    check(env.cl[1].wb_cancelled == cancels0 + 1, "WriteBack's data not taken by the snoop (rule 7)");
    expect_state(0, x, ST_M, "after the ReadUnique and its store");

    for (int i = 0; i < 4; i++) env.cl[2 + i].release_cb_data();
    drain();
  endtask
endclass

// =============================================================================
// Heads waiting in both lanes with a credit owed
// =============================================================================
// The fill and four WriteBacks with held CBWriteData take every tracker. One
// new request is retried first, so a credit is owed. A new ReadShared then
// waits at the head of the new lane and an Evict at the head of the priority
// lane.
class blr_test_admit_heads_base extends blr_test_retry_wait_claims;
  line_addr_t wb[4];
  line_addr_t owed_line, head, evicted;
  int         a_owed, a_head, a_evict;

  task setup_heads();
    owed_line = line_of(0, 3000);
    head      = line_of(0, 3001);
    evicted   = line_of(0, 2500);
    load(7, evicted);
    for (int i = 0; i < 4; i++) begin
      wb[i] = line_of(0, 2000 + i);
      store(1 + i, wb[i]);
    end
    fill(FILL);

    load(0, owed_line, 0);
    wait_arrival(owed_line, 1, a_owed);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_owed, "request retried before the heads");

    for (int i = 0; i < 4; i++) begin
      env.cl[1 + i].hold_cb_data = 1'b1;
      env.cl[1 + i].evict_line(wb[i]);
    end
    env.cycles(cfg.lat + RSP_SLACK + 8);
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free with the WriteBacks held", rw_free[0]));

    load(5, head, 0);
    cfg.evict_notice = 1;
    env.cl[7].evict_line(evicted);
    cfg.evict_notice = 0;
    wait_arrival(head, 1, a_head);
    wait_arrival(evicted, 1, a_evict);
  endtask

  function bit undecided(int a);
    return rsp_cycle(a, RW_RETRY) < 0 && alloc_cycle(a) < 0;
  endfunction

  task release_wbs();
    for (int i = 0; i < 4; i++) env.cl[1 + i].release_cb_data();
  endtask
endclass

// =============================================================================
// Domain reset while heads wait in both lanes
// =============================================================================
class blr_test_admit_heads_reset extends blr_test_admit_heads_base;
  virtual task body();
    line_addr_t after = line_of(0, 3002);
    int         a_after;
    longint     t_reset, resets0, al;
    start();
    setup_heads();
    env.cycles(RETRY_WAIT / 2);
    check(undecided(a_head) && undecided(a_evict), "setup: a head was decided before the reset");
    check(rsp_cycle(a_owed, RW_GRANT) < 0, "setup: the owed credit was granted before the reset");

    // The held CBWriteData is dropped with the agents
    t_reset = tb_cycle;
    resets0 = env.reset_count;
    env.reset_domain(3);
    check(env.reset_count == resets0 + 1, "setup: no reset");
    env.wait_ready();
    env.cycles(4 * RETRY_WAIT);
    foreach (rw_log[0][i])
      if (rw_log[0][i].cycle > t_reset && rw_log[0][i].kind inside {RW_RETRY, RW_GRANT, RW_COMP})
        tb_error($sformatf("%s in cycle %0d after the reset",
                           rw_log[0][i].kind == RW_GRANT ? "PCrdGrant" : "response", rw_log[0][i].cycle));
    check_credits("after the reset");

    // Every tracker free again
    rw_log[0].delete();
    cfg.rd_lat = RD_SHORT;
    load(1, after, 0);
    wait_arrival(after, 1, a_after);
    env.cycles(RSP_SLACK + 4);
    al = alloc_cycle(a_after);
    check(rsp_cycle(a_after, RW_RETRY) < 0, "first request after the reset got RetryAck");
    if (al < 0) tb_error("first request after the reset not admitted");
    else check(al <= rw_log[0][a_after].cycle + 2 + RSP_SLACK,
               $sformatf("first request after the reset admitted %0d cycles after arrival", al - rw_log[0][a_after].cycle));
    wait_line(1, after);
    drain();
  endtask
endclass

// =============================================================================
// RETENTION and OFF requested while heads wait in both lanes
// =============================================================================
// The fill trackers are live as well, so the denial cannot be traced to the
// waiting heads or the owed credit alone.
class blr_test_admit_heads_pmu extends blr_test_admit_heads_base;
  virtual task body();
    bit     ok;
    longint answered[2];
    pwr_state_e to[2] = '{PWR_RETENTION, PWR_OFF};
    start();
    setup_heads();
    for (int i = 0; i < 2; i++) begin
      env.pmu[0].request_checked(to[i], PMU_DENY, ok);
      answered[i] = tb_cycle;
      check(!ok, $sformatf("%s accepted while heads wait in both lanes", to[i].name()));
    end
    check(env.pmu[0].state == PWR_ON, "power state left ON");

    // Both heads still wait out their own counts
    env.cycles(RETRY_WAIT + 2 * RSP_SLACK);
    expect_held(a_head, "new-lane head during the PMU requests");
    expect_held(a_evict, "priority-lane head during the PMU requests");
    for (int i = 0; i < 2; i++) begin
      longint r = rsp_cycle(a_head, RW_RETRY);
      check(r < 0 || answered[i] <= r,
            $sformatf("setup: %s answered in cycle %0d, after the head's RetryAck in %0d", to[i].name(), answered[i], r));
    end
    release_wbs();
    drain();
  endtask
endclass

// =============================================================================
// Scrub repairs while new requests are admitted with five trackers free
// =============================================================================
// 91 normal trackers are held, so a new head passes with exactly five free.
// Single-bit flips in resident lines make the patrol scrub ask for repairs
// throughout, one new read at a time is sent, and each retires quickly. A
// repair that takes a tracker in the cycle a head is admitted must leave the
// head to take the next free one, so no new normal request may ever be
// admitted with four or fewer free beyond the claims, and every head must be
// decided within its wait. Whether a repair and an admission met in one
// cycle is not visible at the ingress, so the test counts rounds with a
// repair in flight instead.
//
// The fill reads are made with CTRL.alloc_en clear. An allocated way stays
// busy until its fill data arrives, and a scrub pass repeats on a busy way, so
// fills that allocate would hold the walk for FILL_LAT cycles at the first set
// that holds one, and no repair would meet an admission.
class blr_test_retry_wait_scrub_repair extends blr_test_retry_wait_claims;
  localparam int unsigned ROUNDS   = 120;
  localparam int unsigned RESIDENT = 32;
  localparam int unsigned FILL_LAT = 20000;

  blr_scrub_kit kit;
  line_addr_t   resident[$];
  bit           flipping;
  longint       flips;
  logic [GRANULES-1:0] flipped[int unsigned];

  task automatic flipper();
    while (flipping) begin
      line_addr_t la = resident[urand(0, resident.size() - 1)];
      set_t       set = set_of(la);
      int         w;
      env.cycles(urand(4, 16));
      if (!flipping) break;
      arrays_read(env, 0, set);
      w = llc_way_of(0, la);
      if (w >= 0) begin
        int unsigned g = urand(0, GRANULES - 1);
        int unsigned key = set * WAYS + unsigned'(w);

        // One flip per granule of a way for the whole test, so that no
        // granule ever holds two and every error stays correctable
        if (!flipped.exists(key)) flipped[key] = '0;
        for (int k = 0; k < GRANULES && flipped[key][g]; k++) g = (g + 1) % GRANULES;
        if (!flipped[key][g]) begin
          kit.flip(kit.data_ram(0, set, w), kit.data_row(set, w), GRAN_CW * g + urand(0, 63));
          flipped[key][g] = 1'b1;
          flips++;
        end
      end
    end
  endtask

  virtual task body();
    logic [31:0] d0, d1;
    int          a;
    longint      r, al;
    int unsigned admitted = 0, retried = 0;
    start();
    kit = new(env);
    if (!arrays_found(1)) begin
      tb_error("RAM backdoor not found, no error can be injected");
      env.final_check();
      return;
    end
    for (int i = 0; i < RESIDENT; i++) begin
      resident.push_back(line_of(0, 5000 + i));
      io_write(resident[i], '1);
    end

    // Fill without allocation, then the scrub with allocation back on
    kit.wr(0, CTRL_OFFSET, 32'h2);
    fill(FILL - 1, 1000, 0, FILL_LAT);
    cfg.rd_lat = RD_SHORT;
    for (int k = 0; k < 3; k++) kit.wr(0, ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * k), 32'h1);
    kit.rd(0, ERR_STATUS_OFFSET, d0);
    kit.scrub_on(0, 8);
    flipping = 1;
    fork flipper(); join_none

    for (int i = 0; i < ROUNDS; i++) begin
      line_addr_t la = line_of(0, 6000 + i);
      load(i % CLUSTERS, la, 0);
      wait_arrival(la, 1, a);
      wait_line(i % CLUSTERS, la, RETRY_WAIT + 2000);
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
    flipping = 0;
    env.cycles(64);
    kit.rd(0, ERR_STATUS_OFFSET, d1);
    void'(check_claims());
    $display("scrub repair: %0d flips, corrected-error count %0d, %0d heads admitted at once, %0d retried",
             flips, d1[31:16], admitted, retried);
    check(d1[0] && d1[31:16] > 0, "setup: the scrub logged no corrected data error, so no repair was asked for");
    check(admitted > ROUNDS / 2, $sformatf("setup: only %0d of %0d heads admitted", admitted, ROUNDS));
    kit.wr(0, CTRL_OFFSET, 32'h3);
    drain();
  endtask
endclass

// =============================================================================
// Head answers held back at the mesh stop
// =============================================================================
// The fill takes every normal tracker, then the mesh stop withholds slice 0's
// RSP credits. Sixteen new reads wait out their counts at the head of the new
// lane. The first RetryAcks spend the credits that the slice still holds, the
// next HEAD_RSP_DEPTH fill the queue of head answers, and the head behind them
// must wait with the queue full. Each decided head frees its lane slot, so the
// REQ credits returned count the decided heads. Once the credits are let go,
// every RetryAck leaves in arrival order, the fill reads retire, and each read
// gets its PCrdGrant, is resent and completes.
class blr_test_head_rsp_full extends blr_test_retry_wait_claims;

  // Bolster-LLC Ingress, Egress and Registers, section 2.4
  localparam int unsigned HEAD_RSP_DEPTH = 4;

  virtual task body();
    line_addr_t  news[$];
    int          a[$];
    int          resend;
    int unsigned credits;
    int unsigned decided;
    int unsigned waited;
    longint      retry0;
    longint      prev = -1;
    start();
    fill(FILL);

    // RSP credits withheld, then the heads
    env.mesh.hold_rsp_crd[0] = 1;
    env.cycles(4);
    credits = env.mesh.held[0][1];
    retry0  = env.mesh.rsp_count[0][RSP_RETRY_ACK];
    rw_log[0].delete();
    check(credits + HEAD_RSP_DEPTH < NEW_SLOTS,
          $sformatf("setup: slice 0 holds %0d RSP credits, too many to fill the queue with %0d heads",
                    credits, NEW_SLOTS));
    for (int i = 0; i < NEW_SLOTS; i++) begin
      news.push_back(line_of(0, 3000 + i));
      load(i % CLUSTERS, news[i], 0);
    end
    foreach (news[i]) begin
      int k;
      wait_arrival(news[i], 1, k);
      a.push_back(k);
    end

    // Answers past the credits stay in the slice
    wait_count(RW_RETRY, credits, (credits + 1) * (RETRY_WAIT + RSP_SLACK) + 200,
               "RetryAcks on the credits held");
    env.cycles((HEAD_RSP_DEPTH + 3) * (RETRY_WAIT + RSP_SLACK));
    decided = count(RW_CREDIT);
    waited  = 0;
    foreach (a[i]) if (rsp_cycle(a[i], RW_RETRY) < 0 && alloc_cycle(a[i]) < 0) waited++;
    $display("held RSP credits: %0d credits, %0d RetryAcks sent, %0d heads decided, %0d still waiting",
             credits, count(RW_RETRY), decided, waited);
    check(count(RW_RETRY) == credits,
          $sformatf("%0d RetryAcks left the ingress on %0d RSP credits", count(RW_RETRY), credits));
    check(env.mesh.rsp_count[0][RSP_RETRY_ACK] - retry0 == credits,
          $sformatf("%0d RetryAcks reached the mesh on %0d RSP credits",
                    env.mesh.rsp_count[0][RSP_RETRY_ACK] - retry0, credits));
    check(decided == credits + HEAD_RSP_DEPTH,
          $sformatf("%0d heads decided with the RSP credits held, expected %0d on the credits and %0d queued",
                    decided, credits, HEAD_RSP_DEPTH));
    check(count(RW_ALLOC) == 0, "a new read was admitted with every normal tracker busy");
    check(count(RW_GRANT) == 0, "setup: PCrdGrant sent before a fill read retired");

    // Credits back: every RetryAck leaves, in arrival order
    env.mesh.hold_rsp_crd[0] = 0;
    wait_count(RW_RETRY, news.size(), news.size() * (RETRY_WAIT + RSP_SLACK) + 200, "RetryAcks after the release");
    foreach (a[i]) begin
      longint r = rsp_cycle(a[i], RW_RETRY);
      if (r < 0) tb_error($sformatf("read %0d got no RetryAck", i));
      else begin
        check(r >= prev, $sformatf("RetryAck of read %0d sent before that of the read ahead of it", i));
        prev = r;
      end
    end

    // Grants, resends and completions once the fill reads retire
    foreach (news[i]) wait_line(i % CLUSTERS, news[i], 2 * RD_LONG + 4000);
    check(count(RW_GRANT) == news.size(),
          $sformatf("%0d PCrdGrants for %0d RetryAcks", count(RW_GRANT), news.size()));
    foreach (news[i]) begin
      check(rsp_cycle(a[i], RW_GRANT) >= 0, $sformatf("read %0d got no PCrdGrant", i));
      resend = find_arrival(news[i], 0);
      if (resend < 0) tb_error($sformatf("read %0d was never resent", i));
      else check(alloc_cycle(resend) >= 0, $sformatf("resend of read %0d not admitted", i));
      check(env.cl[i % CLUSTERS].state_of(news[i]) != ST_I, $sformatf("read %0d left its cluster without the line", i));
    end
    finish();
  endtask
endclass
