// =============================================================================
// blr_tests_retry_review.svh : admission review cases at the REQ lanes
// =============================================================================

// =============================================================================
// Resend queued behind failing eviction requests
// =============================================================================
// The fill and four WriteBacks whose CBWriteData is held take every tracker.
// Cluster 7's Evict is retried, one held WriteBack is let go, and its tracker
// is granted to cluster 7. The WriteBacks of clusters 2 and 3 are sent as the
// grant leaves the slice, so they enter the priority lane ahead of the resend.
// Both fail on the tracker held for the resend behind them. The lane is served
// in order, so each WriteBack is answered after its own wait and the resend
// is allocated after the second answer, as Bolster-LLC Slice Interface
// Specification, section 13, states for eviction requests ahead of resends.
class blr_test_retry_wait_resend_behind_evict extends blr_test_retry_wait_claims;
  localparam longint LIMIT = 60000;

  virtual task body();
    line_addr_t held_wb[4];
    line_addr_t ev = line_of(0, 2500);
    line_addr_t wb2 = line_of(0, 2010);
    line_addr_t wb3 = line_of(0, 2011);
    int         a_ev, a_wb2, a_wb3, a_resend;
    longint     t0, grant_at = -1, r2, r3, al;
    start();
    cycle_limit(LIMIT);
    load(7, ev);
    store(2, wb2);
    store(3, wb3);
    for (int i = 0; i < 4; i++) begin
      held_wb[i] = line_of(0, 2000 + i);
      store(8 + i, held_wb[i]);
    end
    fill(FILL);

    // Reserved trackers taken by WriteBacks that wait for their data
    for (int i = 0; i < 4; i++) begin
      env.cl[8 + i].hold_cb_data = 1'b1;
      env.cl[8 + i].evict_line(held_wb[i]);
    end
    env.cycles(cfg.lat + RSP_SLACK + 8);
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free with the WriteBacks held", rw_free[0]));

    // Evict of cluster 7 retried
    cfg.evict_notice = 1;
    env.cl[7].evict_line(ev);
    cfg.evict_notice = 0;
    wait_arrival(ev, 1, a_ev);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_ev, "Evict of cluster 7");

    // One tracker freed and granted to cluster 7
    env.cl[8].release_cb_data();
    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < 2000) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_ev, RW_GRANT);
    end
    if (grant_at < 0) begin
      tb_error("no PCrdGrant for the Evict of cluster 7");
      for (int i = 1; i < 4; i++) env.cl[8 + i].release_cb_data();
      finish();
      return;
    end

    // WriteBacks ahead of the resend
    env.cl[2].evict_line(wb2);
    env.cl[3].evict_line(wb3);
    wait_arrival(ev, 0, a_resend);
    a_wb2 = find_arrival(wb2, 1);
    a_wb3 = find_arrival(wb3, 1);
    check(a_wb2 >= 0 && a_wb3 > a_wb2 && a_resend > a_wb3,
          "setup: the WriteBacks did not reach the priority lane ahead of the resend");
    check(rw_held[0] == 1 && rw_free[0] == 1,
          $sformatf("setup: %0d free and %0d held trackers when the resend arrived, expected 1 and 1",
                    rw_free[0], rw_held[0]));

    // Each WriteBack waits its own count, then the resend is decided
    env.cycles(2 * (RETRY_WAIT + 1) + 2 * RSP_SLACK + 8);
    r2 = rsp_cycle(a_wb2, RW_RETRY);
    r3 = rsp_cycle(a_wb3, RW_RETRY);
    al = alloc_cycle(a_resend);
    expect_held(a_wb2, "first WriteBack ahead of the resend");
    if (r2 >= 0) expect_own_wait(r2, r3, "second WriteBack ahead of the resend");
    check(alloc_cycle(a_wb2) < 0 && alloc_cycle(a_wb3) < 0,
          "a WriteBack took the tracker held for the resend behind it");
    check(rsp_cycle(a_resend, RW_RETRY) < 0, "resend got RetryAck");
    if (al < 0) tb_error("resend not allocated after both WriteBacks ahead of it were answered");
    else begin
      check(r2 < 0 || al > r2,
            $sformatf("resend allocated in cycle %0d, past the failing eviction head answered in %0d", al, r2));
      check(r3 < 0 || (al >= r3 - RSP_SLACK && al <= r3 + RSP_SLACK),
            $sformatf("resend allocated in cycle %0d, the WriteBack ahead of it was answered in %0d", al, r3));
      check(al <= rw_log[0][a_resend].cycle + 2 * (RETRY_WAIT + 1) + RSP_SLACK,
            $sformatf("resend allocated %0d cycles after arrival, beyond two eviction waits",
                      al - rw_log[0][a_resend].cycle));
    end
    $display("resend_behind_evict: WriteBacks arrived %0d and %0d, answered %0d and %0d, resend arrived %0d, allocated %0d",
             a_wb2 < 0 ? -1 : rw_log[0][a_wb2].cycle, a_wb3 < 0 ? -1 : rw_log[0][a_wb3].cycle, r2, r3,
             rw_log[0][a_resend].cycle, al);

    for (int i = 1; i < 4; i++) env.cl[8 + i].release_cb_data();
    drain();
  endtask
endclass

// =============================================================================
// Pass waiting for a BI entry with every overflow BI live
// =============================================================================
// With slice 0's SNP credits held, misses in the BI set are sent until the
// 16 BI entries and the four overflow trackers are all live and one more miss
// waits for a BI. No freed tracker can serve that pass, so it is not a pass
// waiting for a BI tracker (Bolster-LLC Slice Interface Specification, section
// 5.7). New requests must still be admitted while trackers are free, a new
// request that fails must wait out its own count, and an owed credit must be
// granted when a tracker frees.
//
// A miss is sent while the one before it is still waiting, because with one
// overflow slot left a single pass can miss the offer for thousands of cycles
// (Bolster-LLC Known Issues, dir_admit_bi_overflow).
class blr_test_retry_wait_bi_entry extends blr_test_admit_bi_base;
  localparam longint      LIMIT      = 60000;
  localparam int unsigned STEP       = 300;
  localparam int unsigned SETTLE     = 200;
  localparam int unsigned TIMER_LAT  = 600;
  localparam int unsigned NEWS       = 4;

  line_addr_t  waiting[$];
  int unsigned waiting_cl[$];

  function bit bis_full();
    return rw_bi_busy[0] == BI_ENTRIES && ovf_live() == RSVD_TRACKERS;
  endfunction

  function bit set_miss_pending();
    foreach (waiting[i]) if (env.cl[waiting_cl[i]].by_line.exists(waiting[i])) return 1;
    return 0;
  endfunction

  function void drop_done();
    for (int i = waiting.size() - 1; i >= 0; i--)
      if (!env.cl[waiting_cl[i]].by_line.exists(waiting[i])) begin
        waiting.delete(i);
        waiting_cl.delete(i);
      end
  endfunction

  // Every BI entry and overflow BI live, and a miss in the set waiting
  task fill_bi_wait(output bit ok);
    int unsigned cap;
    longint      t0, full_at;
    ok = 0;
    lines_in_set(0, set_t'(BI_SET), 2 * WAYS + BI_ENTRIES + 8 * RSVD_TRACKERS + cfg.out_slots + 16, set_lines);
    cap = set_lines.size();
    cfg.rd_lat = RD_SHORT;

    for (int i = 0; i < WAYS; i++) begin
      load(i % CLUSTERS, set_lines[i]);
      load((i + CLUSTERS / 2) % CLUSTERS, set_lines[i]);
    end
    env.cycles(32);
    next_set_line = WAYS;
    env.mesh.hold_snp_crd[0] = 1;

    full_at = -1;
    forever begin
      int unsigned c = next_set_line % CLUSTERS;
      line_addr_t  la;
      drop_done();
      if (bis_full() && set_miss_pending()) begin
        if (full_at < 0) full_at = tb_cycle;
        if (tb_cycle - full_at >= SETTLE) break;
        env.cycles(1);
        continue;
      end
      full_at = -1;
      if (next_set_line >= cap) begin
        tb_error($sformatf("setup: %0d misses in set %0d left %0d BI entries and %0d overflow BIs live",
                           next_set_line - WAYS, BI_SET, rw_bi_busy[0], ovf_live()));
        return;
      end
      la = set_lines[next_set_line++];
      load(c, la, 0);
      waiting.push_back(la);
      waiting_cl.push_back(c);
      t0 = tb_cycle;
      while (env.cl[c].by_line.exists(la) && !bis_full() && tb_cycle - t0 < STEP) env.cycles(1);
      env.cycles(32);
    end
    drop_done();
    $display("bi_entry: %0d BI entries and %0d overflow BIs live after %0d misses in set %0d, %0d misses waiting, %0d trackers free",
             rw_bi_busy[0], ovf_live(), next_set_line - WAYS, BI_SET, waiting.size(), rw_free[0]);
    ok = 1;
  endtask

  virtual task body();
    line_addr_t timer = line_of(0, 999);
    line_addr_t head = line_of(0, 3100);
    line_addr_t news[$];
    int         a_head, a_resend;
    longint     due, t0, grant_at = -1, r;
    bit         ok;
    start();
    cycle_limit(LIMIT);
    for (int i = 0; i < NEWS; i++) news.push_back(line_of(0, 3000 + i));
    check(set_of(timer) != BI_SET && set_of(head) != BI_SET, "setup: a test line falls in the BI set");
    foreach (news[i]) check(set_of(news[i]) != BI_SET, "setup: a new request falls in the BI set");
    fill_bi_wait(ok);
    if (!ok) begin
      release_bis();
      finish();
      return;
    end
    rw_log[0].delete();
    rw_on = 1'b1;
    watch_trk_wait();

    // New requests admitted while trackers are free
    foreach (news[i]) load(4 + i, news[i], 0);
    foreach (news[i]) begin
      int a;
      wait_arrival(news[i], 1, a);
    end
    env.cycles(RSP_SLACK + 4);
    foreach (news[i]) expect_passed(find_arrival(news[i], 1), $sformatf("new request %0d during the BI wait", i));
    check(count(RW_RETRY) == 0, $sformatf("%0d RetryAcks with %0d trackers free during the BI wait",
                                           count(RW_RETRY), rw_free[0]));
    if (tb_errors != 0) begin
      $display("bi_entry: a pass waiting for a BI entry stopped admission (%0d cycles of trk_wait seen)",
               trk_high.size());
      release_bis();
      finish();
      return;
    end
    foreach (news[i]) wait_line(4 + i, news[i], 2000);

    // A failing head waits out its count, and the owed credit is granted
    timed_reads(1, TIMER_LAT, 999, due);
    fill(rw_free[0] - RSVD_TRACKERS, 1000, TRACKERS - rw_free[0]);
    check(bis_full() && set_miss_pending(), "setup: the BI wait ended before the failing head");
    load(0, head, 0);
    wait_arrival(head, 1, a_head);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_head, "new request with the trackers busy during the BI wait");
    r = rsp_cycle(a_head, RW_RETRY);
    check(r < 0 || r < due, "setup: the timer read retired before the head was answered");

    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < TIMER_LAT + 1000) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_head, RW_GRANT);
    end
    if (grant_at < 0) tb_error("no PCrdGrant for the owed credit after a tracker freed during the BI wait");
    else begin
      check(bis_full() && set_miss_pending(), "setup: the BI wait ended before the PCrdGrant");
      wait_arrival(head, 0, a_resend);
      env.cycles(RSP_SLACK);
      check(alloc_cycle(a_resend) >= 0, "resend not allocated during the BI wait");
    end
    $display("bi_entry: head answered %0d, timer read due %0d, PCrdGrant %0d, %0d cycles of trk_wait seen",
             r, due, grant_at, trk_high.size());

    release_bis();
    foreach (waiting[i]) wait_line(waiting_cl[i], waiting[i], 2 * RD_LONG + 4000);
    finish();
  endtask
endclass

// =============================================================================
// PCrdGrant decided and not sent when RETENTION is requested
// =============================================================================
// A new read is retried while the fill holds the normal trackers. The mesh
// stop then withholds slice 0's RSP credits, and Evicts spend the credits that
// the slice still holds. When the fill retires, the first freed tracker is
// granted, but the PCrdGrant cannot leave. Once no tracker is live, RETENTION
// is requested. An unsent PCrdGrant keeps the slice busy (Bolster-LLC Slice
// Interface Specification, section 10.2), so the request must be denied, or
// accepted only after the PCrdGrant has left the slice.
class blr_test_retry_wait_pmu_grant_queued extends blr_test_retry_wait_claims;
  localparam longint      LIMIT    = 60000;
  localparam int unsigned FILL_LAT = 1200;

  virtual task body();
    line_addr_t  head = line_of(0, 3000);
    line_addr_t  ev[$];
    int          a_head, a_resend;
    int unsigned credits;
    longint      t0, grants0, port0, acks0;
    bit          ok, woke;
    string       answer, grant;
    start();
    cycle_limit(LIMIT);
    for (int i = 0; i < cfg.out_slots; i++) begin
      ev.push_back(line_of(0, 2500 + i));
      load(8 + i % 8, ev[i]);
    end
    fill(FILL, 1000, 0, FILL_LAT);

    // One normal credit owed, its RetryAck delivered
    acks0 = env.cl[0].retry_acks;
    load(0, head, 0);
    wait_arrival(head, 1, a_head);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_head, "retried request");
    env.cycles(2 * cfg.lat);
    check(env.cl[0].retry_acks == acks0 + 1, "setup: RetryAck did not reach cluster 0");

    // RSP credits withheld and the slice's own spent by Evicts
    env.mesh.hold_rsp_crd[0] = 1;
    env.cycles(4);
    credits = env.mesh.held[0][1];
    check(credits <= ev.size(), $sformatf("setup: slice 0 holds %0d RSP credits, more than the %0d Evicts",
                                          credits, ev.size()));
    cfg.evict_notice = 1;
    for (int i = 0; i < credits && i < ev.size(); i++) begin
      env.cl[8 + i % 8].evict_line(ev[i]);
      wait_line(8 + i % 8, ev[i], 2000);
    end
    cfg.evict_notice = 0;
    env.cycles(RSP_SLACK);
    check(env.mesh.held[0][1] == 0, $sformatf("setup: slice 0 still holds %0d RSP credits", env.mesh.held[0][1]));

    // The fill retires and the grant is decided with no credit to send it
    grants0 = env.cl[0].pcrd_grants;
    port0   = env.mesh.rsp_count[0][RSP_PCRD_GRANT];
    t0 = tb_cycle;
    while (rw_free[0] != TRACKERS && tb_cycle - t0 < FILL_LAT + 3000) env.cycles(1);
    env.cycles(64);
    check(rw_free[0] == TRACKERS, $sformatf("setup: %0d trackers still live", TRACKERS - rw_free[0]));
    check(rw_held[0] == 1, $sformatf("setup: %0d trackers held, the grant was not decided", rw_held[0]));
    check(env.mem[0].rd_pend.size() == 0 && !env.mem[0].busy(), "setup: memory transfers still pending");
    check(env.mesh.rsp_count[0][RSP_PCRD_GRANT] == port0 && env.cl[0].pcrd_grants == grants0,
          "setup: the PCrdGrant left the slice without an RSP credit");

    // RETENTION requested with only the PCrdGrant pending
    env.pmu[0].request_checked(PWR_RETENTION, PMU_FREE, ok);
    if (ok && env.mesh.rsp_count[0][RSP_PCRD_GRANT] == port0)
      tb_error("RETENTION accepted while a PCrdGrant was decided and not sent");
    answer = ok ? "accepted" : "denied";
    grant  = env.mesh.rsp_count[0][RSP_PCRD_GRANT] == port0 ? "unsent" : "sent";
    $display("pmu_grant_queued: RETENTION %s in cycle %0d with the PCrdGrant %s", answer, tb_cycle, grant);

    // Credits back, the grant leaves and the resend is served
    env.mesh.hold_rsp_crd[0] = 0;
    if (ok) env.pmu[0].wake(woke);
    t0 = tb_cycle;
    while (env.cl[0].pcrd_grants == grants0 && tb_cycle - t0 < 2000) env.cycles(1);
    check(env.cl[0].pcrd_grants == grants0 + 1, "PCrdGrant never reached cluster 0");
    wait_line(0, head, 4000);
    a_resend = find_arrival(head, 0);
    if (a_resend < 0) tb_error("no resend of the retried request");
    else check(alloc_cycle(a_resend) >= 0, "resend not allocated");
    check(env.cl[0].state_of(head) != ST_I, "cluster 0 does not hold the line after its resend");

    // Idle again: RETENTION is accepted
    rw_on = 1'b0;
    env.wait_quiet();
    env.cycles(300);
    env.pmu[0].request_checked(PWR_RETENTION, PMU_ACCEPT, ok);
    if (ok) env.pmu[0].wake(woke);
    finish();
  endtask
endclass

// =============================================================================
// Resend from a node that holds no PCrdGrant
// =============================================================================
// Cluster 5 sends a ReadShared with allow_retry clear that no RetryAck or
// PCrdGrant preceded, while cluster 1's credit is owed. The bad resend waits
// at the head of the priority lane under the test of a new request, and
// cluster 1's resend queues behind it when its credit is granted. A second
// freed tracker lets the bad resend pass. It is logged as ERR_BAD_REQ with
// reason 2 when it takes its tracker and is served normally, and the resend
// behind it is allocated next (Bolster-LLC Slice Interface Specification,
// sections 5.7 and 11, and Bolster-LLC Ingress, Egress and Registers, sections
// 2.4 and 2.6).
//
// The ingress asserts on a resend without a grant, so assertions are off from
// the send of the bad resend until it has been allocated.
class blr_test_retry_wait_bad_resend extends blr_test_retry_wait_claims;
  localparam longint      LIMIT      = 60000;
  localparam int unsigned TIMER1_LAT = 700;
  localparam int unsigned TIMER2_LAT = 1100;
  localparam logic [1:0]  NO_CREDIT  = 2'd2;

  localparam logic [11:0] ErrStatus2 = ERR_STATUS_OFFSET + 12'(ERR_STATUS_STRIDE * 2);
  localparam logic [11:0] ErrAddrLo2 = ERR_ADDR_LO_OFFSET + 12'(ERR_ADDR_LO_STRIDE * 2);
  localparam logic [11:0] ErrAddrHi2 = ERR_ADDR_HI_OFFSET + 12'(ERR_ADDR_HI_STRIDE * 2);
  localparam logic [11:0] ErrLoc2    = ERR_LOC_OFFSET + 12'(ERR_LOC_STRIDE * 2);
  localparam logic [11:0] EvtErrors  = EVT_CNT_OFFSET + 12'(EVT_CNT_STRIDE * 8);

  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.allow_protocol_errors = 1;
  endfunction

  function bit send_bad_resend(int unsigned c, line_addr_t la);
    blr_req r;
    if (!env.cl[c].make_room(la)) return 0;
    r             = env.cl[c].new_req(REQ_READ_SHARED, la);
    r.part        = PART_W'(c);
    r.allow_retry = 1'b0;
    env.cl[c].by_line[la] = r;
    env.cl[c].issue(r);
    return 1;
  endfunction

  virtual task body();
    line_addr_t  first = line_of(0, 3000);
    line_addr_t  bad = line_of(0, 3001);
    int unsigned bad_cl = 5;
    int          a_first, a_bad, a_resend, k_bad;
    longint      due1, due2, t0, al_bad, al_resend;
    logic [31:0] status, evt0, evt1;
    logic [7:0]  syndrome;
    start();
    cycle_limit(LIMIT);
    timed_reads(1, TIMER1_LAT, 990, due1);
    timed_reads(1, TIMER2_LAT, 991, due2);
    fill(FILL - 2, 1000, 2);

    // Cluster 1 owed a normal credit
    load(1, first, 0);
    wait_arrival(first, 1, a_first);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_first, "request of cluster 1");
    env.apb[0].read(ErrStatus2, status);
    check(status[0] == 1'b0, $sformatf("setup: ERR_STATUS[2] 0x%08h before the bad resend", status));
    env.apb[0].read(EvtErrors, evt0);
    check(tb_cycle < due1 - 100, "setup: the first timer read is due before the bad resend");

    // Bad resend at the priority head, cluster 1's resend behind it
    $assertoff;
    env.rule1.expected = 2;
    if (!send_bad_resend(bad_cl, bad)) begin
      $asserton;
      tb_error("setup: cluster 5 has no room for the line");
      finish();
      return;
    end
    wait_arrival(bad, 0, a_bad);
    wait_arrival(first, 0, a_resend, TIMER1_LAT + 1000);
    env.cycles(RSP_SLACK);
    check(a_resend > a_bad, "setup: cluster 1's resend did not arrive behind the bad resend");
    check(alloc_cycle(a_bad) < 0, $sformatf("bad resend allocated in cycle %0d with no tracker beyond the claims",
                                            alloc_cycle(a_bad)));
    check(alloc_cycle(a_resend) < 0, "cluster 1's resend allocated past the bad resend ahead of it");
    env.apb[0].read(ErrStatus2, status);
    check(status[0] == 1'b0, $sformatf("ERR_STATUS[2] 0x%08h while the bad resend waits without a tracker", status));

    // The second timer read frees the tracker that lets it pass
    t0 = tb_cycle;
    al_bad = -1;
    while (al_bad < 0 && tb_cycle - t0 < TIMER2_LAT + 1000) begin
      env.cycles(1);
      al_bad = alloc_cycle(a_bad);
    end
    env.cycles(RSP_SLACK + 4);
    $asserton;
    al_resend = alloc_cycle(a_resend);
    if (al_bad < 0) tb_error("bad resend never allocated after the second tracker freed");
    else begin
      check(al_bad >= due2, $sformatf("bad resend allocated in cycle %0d, before the second timer read was due in %0d",
                                      al_bad, due2));
      k_bad = -1;
      foreach (rw_log[0][i])
        if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].cycle == al_bad && rw_log[0][i].addr == bad) k_bad = i;
      if (k_bad >= 0)
        check(rw_log[0][k_bad].free - 1 > RSVD_TRACKERS,
              $sformatf("bad resend allocated with %0d free and one held, the normal test needs more than %0d",
                        rw_log[0][k_bad].free, RSVD_TRACKERS + 1));
    end
    if (al_resend < 0) tb_error("cluster 1's resend not allocated after the bad resend");
    else if (al_bad >= 0)
      check(al_resend > al_bad && al_resend <= al_bad + RSP_SLACK,
            $sformatf("cluster 1's resend allocated in cycle %0d, the bad resend ahead of it in %0d", al_resend, al_bad));
    foreach (rw_log[0][i])
      if (rw_log[0][i].node == NODE_W'(env.cl[bad_cl].node_id) && rw_log[0][i].kind inside {RW_RETRY, RW_COMP})
        tb_error($sformatf("%s to cluster 5 in cycle %0d", rw_log[0][i].kind == RW_RETRY ? "RetryAck" : "Comp",
                           rw_log[0][i].cycle));

    // Served normally and logged once with reason 2
    wait_line(bad_cl, bad, 2 * RD_LONG + 4000);
    wait_line(1, first, 2 * RD_LONG + 4000);
    check(env.cl[bad_cl].state_of(bad) != ST_I, "cluster 5 does not hold the line of its bad resend");
    check(env.cl[1].state_of(first) != ST_I, "cluster 1 does not hold the line of its resend");
    check(env.rule1.expected == 0, $sformatf("%0d of the 2 rule-1 flags of the bad resend not raised", env.rule1.expected));
    env.rule1.expected = 0;
    syndrome = {NO_CREDIT, 6'(env.cl[bad_cl].node_id)};
    env.apb[0].expect_read(ErrStatus2, {16'd1, syndrome, 4'(ERR_BAD_REQ), 4'b0001}, 32'hFFFF_FFF3);
    env.apb[0].expect_read(ErrAddrLo2, bad[31:0]);
    env.apb[0].expect_read(ErrAddrHi2, 32'(bad[LA_W-1:32]), 32'h0000_03FF);
    env.apb[0].expect_read(ErrLoc2, 32'(set_of(bad)), 32'h0000_0FFF);
    env.apb[0].read(EvtErrors, evt1);
    check(evt1 - evt0 == 1, $sformatf("EVT_CNT[8] rose by %0d for one bad resend", evt1 - evt0));
    env.apb[0].write(ErrStatus2, 32'h1);
    finish();
  endtask
endclass
