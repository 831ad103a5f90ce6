// =============================================================================
// blr_tests_retry_wait.svh : Retry wait of a new request at the REQ head
// =============================================================================

// =============================================================================
// Admission event log, filled by blr_retry_probe
// =============================================================================
localparam int RW_ARRIVE = 0;
localparam int RW_ALLOC  = 1;
localparam int RW_RETRY  = 2;
localparam int RW_GRANT  = 3;
localparam int RW_COMP   = 4;
localparam int RW_CREDIT = 5;
localparam int RW_TRK    = 6;
localparam int RW_CREDIT_PRIORITY = 7;

typedef struct {
  longint            cycle;
  int                kind;
  logic [NODE_W-1:0] node;
  logic [TXN_W-1:0]  txn;
  line_addr_t        addr;
  logic [3:0]        op;
  bit                allow_retry;
  logic [1:0]        err;
  int                free;
} rw_event_t;

bit        rw_on = 1'b0;
rw_event_t rw_log[4][$];
int        rw_free[4];
int        rw_held[4];
int        rw_bi_busy[4];
int        rw_trk_state[4][TRACKERS];
int        rw_trk_res[4][TRACKERS];
int        rw_ovf_id[4][RSVD_TRACKERS];
bit        rw_ovf_valid[4][RSVD_TRACKERS];
longint    rw_trk_wait[4];

// =============================================================================
// Common setup and log queries
// =============================================================================
// Every test works on slice 0 with 92 normal trackers kept busy by reads that
// wait RD_LONG cycles for memory. The mesh runs without jitter or stalls, so
// flits reach the slice in the order they were sent.
class blr_test_retry_wait_base extends blr_test;
  localparam int unsigned RD_LONG = 3000;
  localparam int unsigned RD_SHORT = 40;
  localparam int unsigned FILL = TRACKERS - RSVD_TRACKERS;

  // The wait of the specification, kept apart from the design's package value
  localparam int unsigned RETRY_WAIT = 32;

  // Cycles from a head's decision to its response at the ingress output
  localparam int unsigned RSP_SLACK = 8;

  // REQ slots of each lane in the specification, as the mesh stop counts them
  localparam int unsigned NEW_SLOTS = blr_mesh::NEW_LANE_SLOTS;
  localparam int unsigned PRIORITY_SLOTS = blr_mesh::PRIORITY_LANE_SLOTS;

  virtual function void configure(blr_tb_cfg cfg);
    cfg.c_sets     = 64;
    cfg.c_ways     = 8;
    cfg.c_max_out  = 64;
    cfg.rd_lat     = RD_SHORT;
    cfg.mem_jitter = 0;
    cfg.lat        = 8;
    cfg.jitter     = 0;
    cfg.bp_pm      = 0;
  endfunction

  // Reads from clusters 4 to 15 that hold n trackers of slice 0 for lat
  // cycles of memory latency, with already_busy trackers taken before
  task fill(int unsigned n, int unsigned base = 1000, int unsigned already_busy = 0,
            int unsigned lat = RD_LONG);
    longint t0 = tb_cycle;
    cfg.rd_lat = lat;
    rw_log[0].delete();
    rw_on = 1'b1;
    for (int i = 0; i < n; i++) load(4 + i % 12, line_of(0, base + i), 0);
    while (count(RW_ALLOC) < n) begin
      env.cycles(1);
      if (tb_cycle - t0 > 2000) begin
        tb_error($sformatf("setup: %0d of %0d fill reads allocated", count(RW_ALLOC), n));
        return;
      end
    end
    env.cycles(16);
    check(count(RW_RETRY) == 0, "setup: a fill read got RetryAck");
    check(rw_free[0] == TRACKERS - n - already_busy,
          $sformatf("setup: %0d free trackers after the fill, expected %0d", rw_free[0],
                    TRACKERS - n - already_busy));
    rw_log[0].delete();
  endtask

  function int unsigned count(int kind);
    int unsigned n = 0;
    foreach (rw_log[0][i]) if (rw_log[0][i].kind == kind) n++;
    return n;
  endfunction

  // Arrival of the request for a line (first try or resend), -1 if none
  function int find_arrival(line_addr_t la, bit allow_retry);
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ARRIVE && rw_log[0][i].addr == la &&
          rw_log[0][i].allow_retry == allow_retry) return i;
    return -1;
  endfunction

  // Arrival of one node's request of one opcode for a line, -1 if none
  function int find_req(line_addr_t la, int unsigned node, req_op_e op, bit allow_retry);
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ARRIVE && rw_log[0][i].addr == la && rw_log[0][i].node == NODE_W'(node) &&
          rw_log[0][i].op == 4'(op) && rw_log[0][i].allow_retry == allow_retry) return i;
    return -1;
  endfunction

  task wait_arrival(line_addr_t la, bit allow_retry, output int idx, input int unsigned limit = 500);
    longint t0 = tb_cycle;
    idx = find_arrival(la, allow_retry);
    while (idx < 0) begin
      env.cycles(1);
      idx = find_arrival(la, allow_retry);
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("request for 0x%011h never reached slice 0", la));
        return;
      end
    end
  endtask

  // First response of a kind to the request logged at index a, -1 if none.
  // A PCrdGrant carries no TxnID, so only its node is compared.
  function longint rsp_cycle(int a, int kind);
    if (a < 0) return -1;
    for (int i = a + 1; i < rw_log[0].size(); i++)
      if (rw_log[0][i].kind == kind && rw_log[0][i].node == rw_log[0][a].node &&
          (kind == RW_GRANT || rw_log[0][i].txn == rw_log[0][a].txn)) return rw_log[0][i].cycle;
    return -1;
  endfunction

  function longint alloc_cycle(int a);
    if (a < 0) return -1;
    for (int i = a + 1; i < rw_log[0].size(); i++)
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].addr == rw_log[0][a].addr &&
          rw_log[0][i].allow_retry == rw_log[0][a].allow_retry) return rw_log[0][i].cycle;
    return -1;
  endfunction

  // A lone new request that fails: answered after RETRY_WAIT failed cycles
  function void expect_held(int a, string what);
    longint r;
    if (a < 0) return;
    r = rsp_cycle(a, RW_RETRY);
    if (r < 0) tb_error($sformatf("%s: no RetryAck", what));
    else if (r < rw_log[0][a].cycle + RETRY_WAIT)
      tb_error($sformatf("%s: RetryAck %0d cycles after arrival, before the wait of %0d ran out",
                         what, r - rw_log[0][a].cycle, RETRY_WAIT));
    else if (r > rw_log[0][a].cycle + RETRY_WAIT + RSP_SLACK)
      tb_error($sformatf("%s: RetryAck %0d cycles after arrival, later than the wait of %0d",
                         what, r - rw_log[0][a].cycle, RETRY_WAIT));
  endfunction

  // Waits until n events of a kind are logged
  task wait_count(int kind, int unsigned n, int unsigned limit, string what);
    longint t0 = tb_cycle;
    while (count(kind) < n) begin
      env.cycles(1);
      if (tb_cycle - t0 > limit) begin
        tb_error($sformatf("%s: %0d of %0d seen in %0d cycles", what, count(kind), n, limit));
        return;
      end
    end
  endtask

  // A head loaded when the one before it was answered waits its own count
  function void expect_own_wait(longint prev, longint r, string what);
    if (r < 0) tb_error($sformatf("%s: no RetryAck", what));
    else if (r < prev + RETRY_WAIT || r > prev + RETRY_WAIT + RSP_SLACK)
      tb_error($sformatf("%s: RetryAck %0d cycles after the head before it, expected %0d to %0d",
                         what, r - prev, RETRY_WAIT, RETRY_WAIT + RSP_SLACK));
  endfunction

  // Admitted past a waiting head within a few cycles of its arrival
  function void expect_passed(int a, string what);
    longint al = alloc_cycle(a);
    if (a < 0) return;
    if (al < 0) tb_error($sformatf("%s: not admitted", what));
    else check(al <= rw_log[0][a].cycle + 2 + RSP_SLACK,
               $sformatf("%s: admitted %0d cycles after arrival", what, al - rw_log[0][a].cycle));
    check(rsp_cycle(a, RW_RETRY) < 0, $sformatf("%s: got RetryAck", what));
  endfunction

  // Every REQ credit of slice 0 back at the mesh stop
  function void check_credits(string when);
    int n = env.mesh.crd_req[0][blr_mesh::LANE_NEW];
    int p = env.mesh.crd_req[0][blr_mesh::LANE_PRIORITY];
    check(n == NEW_SLOTS && p == PRIORITY_SLOTS,
          $sformatf("%0d new-lane and %0d priority-lane REQ credits at the mesh stop %s, expected %0d and %0d",
                    n, p, when, NEW_SLOTS, PRIORITY_SLOTS));
  endfunction

  task drain();
    rw_on = 1'b0;
    check(rw_trk_wait[0] == 0, "trk_wait rose, which no case here provokes");
    cfg.rd_lat = RD_SHORT;
    env.wait_quiet();
    env.final_check();
  endtask
endclass

// =============================================================================
// Eviction request behind a waiting head
// =============================================================================
// A WriteBack queued behind a waiting new request is decided past it in the
// priority lane, and the new request still waits its own count.
class blr_test_retry_wait_evict_behind_head extends blr_test_retry_wait_base;
  virtual task body();
    line_addr_t wb[2];
    line_addr_t lone = line_of(0, 3000);
    line_addr_t head = line_of(0, 3001);
    line_addr_t news[$];
    int         a_lone, a_head, a_wb0, a_wb1;
    longint     r, al, prev;
    start();
    wb[0] = line_of(0, 2000);
    wb[1] = line_of(0, 2001);
    store(1, wb[0]);
    store(2, wb[1]);
    fill(FILL);

    // A lone new request waits out the count
    load(0, lone, 0);
    wait_arrival(lone, 1, a_lone);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_lone, "lone new request");

    // WriteBack in slot 2
    load(3, head, 0);
    wait_arrival(head, 1, a_head);
    env.cl[1].evict_line(wb[0]);
    wait_arrival(wb[0], 1, a_wb0);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_passed(a_wb0, "WriteBack in slot 2");
    expect_held(a_head, "head with a WriteBack behind it");
    r  = rsp_cycle(a_head, RW_RETRY);
    al = alloc_cycle(a_wb0);
    check(r < 0 || al < 0 || al < r, "head answered before the WriteBack behind it was admitted");

    // WriteBack in slot 16 behind fifteen new requests
    for (int i = 0; i < NEW_SLOTS - 1; i++) news.push_back(line_of(0, 3100 + i));
    foreach (news[i]) load(4 + i % 12, news[i], 0);
    env.cl[2].evict_line(wb[1]);
    wait_arrival(wb[1], 1, a_wb1);
    env.cycles(RSP_SLACK + 4);
    expect_passed(a_wb1, "WriteBack in slot 16");
    check(rsp_cycle(find_arrival(news[0], 1), RW_RETRY) < 0 ||
          rsp_cycle(find_arrival(news[0], 1), RW_RETRY) > alloc_cycle(a_wb1),
          "first head answered before the WriteBack behind it was admitted");

    // Every new request then waits its own count at the head
    wait_count(RW_RETRY, 2 + news.size(), news.size() * (RETRY_WAIT + RSP_SLACK) + 200, "RetryAcks of the fifteen");
    expect_held(find_arrival(news[0], 1), "first of fifteen new requests");
    prev = rsp_cycle(find_arrival(news[0], 1), RW_RETRY);
    for (int i = 1; i < news.size(); i++) begin
      r = rsp_cycle(find_arrival(news[i], 1), RW_RETRY);
      expect_own_wait(prev, r, $sformatf("new request %0d of fifteen", i));
      if (r >= 0) prev = r;
    end
    drain();
  endtask
endclass

// =============================================================================
// Resend behind a waiting head
// =============================================================================
// One fill read uses a short memory latency, so exactly one tracker frees
// during the case and goes to the owed credit as a PCrdGrant.
class blr_test_retry_wait_resend_behind_head extends blr_test_retry_wait_base;
  virtual task body();
    line_addr_t timer = line_of(0, 999);
    line_addr_t wb = line_of(0, 2000);
    line_addr_t first = line_of(0, 3000);
    line_addr_t head = line_of(0, 3001);
    int         a_first, a_head, a_resend, a_wb;
    longint     reads0, t0, r, al, grant_at = -1;
    start();
    store(1, wb);

    cfg.rd_lat = 400;
    reads0 = env.mem[0].reads;
    load(4, timer, 0);
    t0 = tb_cycle;
    while (env.mem[0].reads == reads0 && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads > reads0, "setup: the short read never reached memory");
    fill(FILL - 1, 1000, 1);

    // First request waits out its count with a WriteBack admitted past it
    load(0, first, 0);
    wait_arrival(first, 1, a_first);
    env.cl[1].evict_line(wb);
    wait_arrival(wb, 1, a_wb);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_passed(a_wb, "WriteBack behind the first request");
    expect_held(a_first, "first request with a WriteBack behind it");

    // The short read retires and its tracker is granted to the first request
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
    check(rw_held[0] == 1, $sformatf("%0d trackers held after the grant, expected 1", rw_held[0]));
    check(rw_free[0] == RSVD_TRACKERS + 1,
          $sformatf("%0d free trackers after the grant, expected %0d", rw_free[0], RSVD_TRACKERS + 1));

    // A new request reaches the head just before the resend. With one of five
    // free trackers held it fails, and the resend is decided past it.
    env.cycles(cfg.lat - 4);
    load(2, head, 0);
    wait_arrival(first, 0, a_resend);
    env.cycles(RSP_SLACK + 4);
    a_head = find_arrival(head, 1);
    check(a_head >= 0 && a_head < a_resend, "setup: the new request did not arrive ahead of the resend");
    al = alloc_cycle(a_resend);
    if (al < 0) tb_error("resend not admitted");
    else check(al <= rw_log[0][a_resend].cycle + 4,
               $sformatf("resend admitted %0d cycles after arrival", al - rw_log[0][a_resend].cycle));
    check(rsp_cycle(a_head, RW_RETRY) < 0, "head answered when the resend was queued behind it");
    env.cycles(RETRY_WAIT + RSP_SLACK);
    expect_held(a_head, "head with a resend behind it");
    drain();
  endtask
endclass

// =============================================================================
// Full REQ queue with flits waiting at the mesh stop
// =============================================================================
class blr_test_retry_wait_stalled_queue extends blr_test_retry_wait_base;
  virtual task body();
    line_addr_t wb = line_of(0, 2000);
    line_addr_t late = line_of(0, 3200);
    line_addr_t news[$];
    int         a[$];
    int         a_wb, a_late;
    longint     r, prev, first_r, last_arrival;
    start();
    store(1, wb);
    fill(FILL);

    // Sixteen new requests fill the queue. A WriteBack and one more new
    // request wait at the mesh stop with no REQ credit.
    for (int i = 0; i < NEW_SLOTS; i++) news.push_back(line_of(0, 3100 + i));
    foreach (news[i]) load(4 + i % 12, news[i], 0);
    env.cl[1].evict_line(wb);
    load(3, late, 0);
    wait_count(RW_RETRY, NEW_SLOTS + 1, (NEW_SLOTS + 1) * (RETRY_WAIT + RSP_SLACK) + cfg.lat + 200,
               "RetryAcks of the seventeen new requests");

    foreach (news[i]) a.push_back(find_arrival(news[i], 1));
    foreach (a[i]) if (a[i] < 0) tb_error($sformatf("new request %0d never arrived", i));
    if (tb_errors != 0) begin
      drain();
      return;
    end
    last_arrival = rw_log[0][a[NEW_SLOTS-1]].cycle;

    // The first head waits out the count, and no credit leaves meanwhile
    expect_held(a[0], "first of sixteen queued requests");
    first_r = rsp_cycle(a[0], RW_RETRY);
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_CREDIT && rw_log[0][i].cycle > last_arrival &&
          rw_log[0][i].cycle < first_r)
        tb_error($sformatf("REQ credit returned in cycle %0d while the head was held", rw_log[0][i].cycle));

    // Every later head waits its own count
    prev = first_r;
    for (int i = 1; i < NEW_SLOTS; i++) begin
      r = rsp_cycle(a[i], RW_RETRY);
      expect_own_wait(prev, r, $sformatf("queued request %0d", i));
      if (r >= 0) prev = r;
    end

    // The WriteBack enters on a priority-lane credit while the new lane is
    // full and is decided past the waiting heads. The late request enters
    // only once a new-lane slot frees and waits its own count after the
    // last of the sixteen.
    a_wb = find_arrival(wb, 1);
    a_late = find_arrival(late, 1);
    if (a_wb < 0 || a_late < 0) tb_error("WriteBack or late request never arrived");
    else begin
      check(rw_log[0][a_wb].cycle < first_r, "WriteBack waited for a new-lane slot to free");
      expect_passed(a_wb, "WriteBack from the mesh stop");
      check(alloc_cycle(a_wb) < first_r, "WriteBack admitted after the first head was answered");
      check(rw_log[0][a_late].cycle > first_r, "late request entered before a new-lane slot was freed");
      expect_own_wait(prev, rsp_cycle(a_late, RW_RETRY), "late request");
    end
    drain();
  endtask
endclass

// =============================================================================
// WriteBack and resend at the mesh stop while the new lane is full
// =============================================================================
// Sixteen ReadShared first sends hold every new-lane slot and sixteen more wait
// at the mesh stop behind them. A WriteBack and a resend whose tracker is held
// are sent in that state. Each must enter on a priority-lane credit without
// waiting and be allocated while every new-lane head still waits.
class blr_test_retry_wait_lane_full extends blr_test_retry_wait_base;
  localparam int unsigned EXTRA = 16;
  localparam int unsigned TIMER_LAT = 400;

  // The mesh stop's new lane is full: no credit and requests waiting
  function bit new_lane_full();
    return env.mesh.crd_req[0][blr_mesh::LANE_NEW] == 0 &&
           env.mesh.req_q[0][blr_mesh::LANE_NEW].size() != 0;
  endfunction

  function bit resend_at_stop(line_addr_t la);
    foreach (env.mesh.req_q[0][blr_mesh::LANE_PRIORITY][i])
      if (env.mesh.req_q[0][blr_mesh::LANE_PRIORITY][i].f.addr == la &&
          !env.mesh.req_q[0][blr_mesh::LANE_PRIORITY][i].f.allow_retry) return 1;
    return 0;
  endfunction

  // Allocation of a new request before cycle c
  function int new_allocs_before(longint c);
    int n = 0;
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].cycle < c && rw_log[0][i].allow_retry &&
          !(rw_log[0][i].op inside {4'(REQ_WRITE_BACK), 4'(REQ_EVICT)})) n++;
    return n;
  endfunction

  // Enters without a wait at the mesh stop and is allocated past the heads
  function void expect_entered(int a, longint sent, longint last_head, string what);
    longint al;
    if (a < 0) begin
      tb_error($sformatf("%s never reached slice 0", what));
      return;
    end
    check(rw_log[0][a].cycle <= sent + cfg.lat + 2,
          $sformatf("%s arrived %0d cycles after it was sent, so it waited for a credit", what,
                    rw_log[0][a].cycle - sent));
    expect_passed(a, what);
    al = alloc_cycle(a);
    if (al < 0) return;
    check(new_allocs_before(al + 1) == 0,
          $sformatf("%s: a new-lane request was allocated before it", what));
    check(last_head < 0 || al < last_head,
          $sformatf("%s allocated in cycle %0d, after the last queued head was answered in %0d", what, al,
                    last_head));
  endfunction

  virtual task body();
    line_addr_t timer = line_of(0, 999);
    line_addr_t wb = line_of(0, 2000);
    line_addr_t first = line_of(0, 3000);
    line_addr_t news[$];
    int         a_first, a_last, a_wb, a_resend;
    longint     reads0, t0, sent_wb, sent_resend = -1, last_head;
    start();
    store(1, wb);

    // One read with a shorter memory latency frees the tracker that is
    // granted to the first request while the new lane is full
    cfg.rd_lat = TIMER_LAT;
    reads0 = env.mem[0].reads;
    load(4, timer, 0);
    t0 = tb_cycle;
    while (env.mem[0].reads == reads0 && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads > reads0, "setup: the timer read never reached memory");
    fill(FILL - 1, 1000, 1);

    // One normal credit owed to cluster 0
    load(0, first, 0);
    wait_arrival(first, 1, a_first);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_first, "first request");

    // New lane full, more first sends waiting at the mesh stop
    for (int i = 0; i < NEW_SLOTS + EXTRA; i++) news.push_back(line_of(0, 3100 + i));
    foreach (news[i]) load(4 + i % 12, news[i], 0);
    wait_arrival(news[NEW_SLOTS-1], 1, a_last);
    env.cycles(2);
    check(new_lane_full(), $sformatf("setup: new lane not full, %0d new-lane credits and %0d requests at the mesh stop",
                                     env.mesh.crd_req[0][blr_mesh::LANE_NEW],
                                     env.mesh.req_q[0][blr_mesh::LANE_NEW].size()));
    check(count(RW_GRANT) == 0, "setup: PCrdGrant before the new lane was full");

    // WriteBack sent while the lane is full
    sent_wb = tb_cycle;
    env.cl[1].evict_line(wb);

    // The resend follows the PCrdGrant when the timer read retires
    t0 = tb_cycle;
    while (sent_resend < 0 && tb_cycle - t0 < 2 * TIMER_LAT) begin
      if (resend_at_stop(first) || find_arrival(first, 0) >= 0) begin
        sent_resend = tb_cycle;
        check(new_lane_full(), "setup: new lane no longer full when the resend was sent");
      end else env.cycles(1);
    end
    if (sent_resend < 0) begin
      tb_error("no resend of the first request");
      drain();
      return;
    end
    wait_arrival(first, 0, a_resend);
    env.cycles(RSP_SLACK + 4);

    // Both allocated while every new-lane head still waits
    a_wb = find_arrival(wb, 1);
    last_head = rsp_cycle(find_arrival(news[news.size()-1], 1), RW_RETRY);
    expect_entered(a_wb, sent_wb, last_head, "WriteBack");
    expect_entered(a_resend, sent_resend, last_head, "resend");
    $display("lane_full: WriteBack sent %0d arrived %0d allocated %0d, resend sent %0d arrived %0d allocated %0d",
             sent_wb, a_wb < 0 ? -1 : rw_log[0][a_wb].cycle, alloc_cycle(a_wb), sent_resend,
             a_resend < 0 ? -1 : rw_log[0][a_resend].cycle, alloc_cycle(a_resend));

    // The new-lane heads still get RetryAck after their own wait
    wait_count(RW_RETRY, 1 + news.size(), news.size() * (RETRY_WAIT + RSP_SLACK) + 400,
               "RetryAcks of the new requests");
    check(new_allocs_before(tb_cycle + 1) == 0, "a new-lane request was allocated with no tracker beyond the claims");
    drain();
  endtask
endclass

// =============================================================================
// Illegal request while no tracker is free
// =============================================================================
class blr_test_retry_wait_bad_req extends blr_test_retry_wait_base;
  virtual function void configure(blr_tb_cfg cfg);
    super.configure(cfg);
    cfg.allow_protocol_errors = 1;
  endfunction

  virtual task body();
    line_addr_t bad0 = line_of(0, 3000);
    line_addr_t head = line_of(0, 3001);
    line_addr_t bad1 = line_of(0, 3002);
    int         a_bad0, a_head, a_bad1;
    longint     c, r;
    start();
    fill(FILL);

    // Alone at the head: completed at once
    env.io.issue_illegal(4'(REQ_READ_SHARED), bad0);
    wait_arrival(bad0, 1, a_bad0);
    env.cycles(RSP_SLACK + 4);
    c = rsp_cycle(a_bad0, RW_COMP);
    if (c < 0) tb_error("illegal request not completed");
    else check(c <= rw_log[0][a_bad0].cycle + 2 + RSP_SLACK,
               $sformatf("illegal request completed %0d cycles after arrival", c - rw_log[0][a_bad0].cycle));

    // Behind a waiting new request: the head waits out the count, and the
    // illegal request is completed as soon as it reaches the head
    load(0, head, 0);
    env.io.issue_illegal(4'(REQ_READ_SHARED), bad1);
    wait_arrival(bad1, 1, a_bad1);
    a_head = find_arrival(head, 1);
    env.cycles(RETRY_WAIT + 2 * RSP_SLACK);
    expect_held(a_head, "new request with an illegal one behind it");
    r = rsp_cycle(a_head, RW_RETRY);
    c = rsp_cycle(a_bad1, RW_COMP);
    if (c < 0) tb_error("illegal request behind the head not completed");
    else if (r >= 0) check(c <= r + 2, $sformatf("illegal request completed %0d cycles after the head", c - r));

    // Never retried and never granted
    foreach (rw_log[0][i])
      if (rw_log[0][i].node == NODE_W'(cfg.io_node) &&
          rw_log[0][i].kind inside {RW_RETRY, RW_GRANT})
        tb_error($sformatf("%s to the I/O agent in cycle %0d",
                           rw_log[0][i].kind == RW_RETRY ? "RetryAck" : "PCrdGrant", rw_log[0][i].cycle));
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_COMP && rw_log[0][i].node == NODE_W'(cfg.io_node))
        check(rw_log[0][i].err == 2'(RESP_NDERR), "error Comp without RESP_NDERR");
    drain();
  endtask
endclass

// =============================================================================
// Claim reference and timed reads
// =============================================================================
// Owed and granted credits are rebuilt from the log in the order of section 5.7
// of the specification. A RetryAck and a PCrdGrant are logged at the egress,
// some cycles after the ingress decided them, so the rebuilt claims can lag
// the design's by those cycles. The lag only lowers a claim, so the check
// below can miss a late violation but never flags a correct admission.
class blr_test_retry_wait_claims extends blr_test_retry_wait_base;
  int     owed[int][2];
  int     held[int][2];
  int     owed_total[2];
  int     held_total;
  longint trk_high[$];
  bit     trk_watch;

  function int class_of(logic [3:0] op);
    return op inside {4'(REQ_WRITE_BACK), 4'(REQ_EVICT)};
  endfunction

  // Class of the request that a RetryAck answers
  function int class_of_rsp(int r);
    for (int i = r - 1; i >= 0; i--)
      if (rw_log[0][i].kind == RW_ARRIVE && rw_log[0][i].node == rw_log[0][r].node &&
          rw_log[0][i].txn == rw_log[0][r].txn) return class_of(rw_log[0][i].op);
    return 0;
  endfunction

  // Walks the log and checks every admission of a new request against the
  // claim of its class. Returns the number of new requests admitted while a
  // credit was owed or held.
  function int check_claims();
    int under_claim = 0;
    owed.delete();
    held.delete();
    owed_total = '{0, 0};
    held_total = 0;
    foreach (rw_log[0][i]) begin
      rw_event_t e = rw_log[0][i];
      int n = int'(e.node);
      if (!owed.exists(n)) begin
        owed[n] = '{0, 0};
        held[n] = '{0, 0};
      end
      case (e.kind)
        RW_RETRY: begin
          int k = class_of_rsp(i);
          owed[n][k]++;
          owed_total[k]++;
        end
        RW_GRANT: begin
          int k = owed[n][0] > 0 ? 0 : 1;
          if (owed[n][k] == 0) tb_error($sformatf("PCrdGrant to node %0d in cycle %0d with no credit owed", n, e.cycle));
          else begin
            owed[n][k]--;
            owed_total[k]--;
            held[n][k]++;
            held_total++;
          end
        end
        RW_ALLOC: begin
          int k = class_of(e.op);
          if (!e.allow_retry) begin
            if (held[n][k] == 0) tb_error($sformatf("resend of node %0d admitted in cycle %0d with no grant", n, e.cycle));
            else begin
              held[n][k]--;
              held_total--;
            end
          end else begin
            int claim = held_total + (k == 0 ? owed_total[0] + owed_total[1] : owed_total[1]);
            int need  = k == 0 ? RSVD_TRACKERS : 0;
            if (held_total + owed_total[0] + owed_total[1] > 0) under_claim++;
            if (e.free - claim <= need)
              tb_error($sformatf("new %s request of node %0d admitted in cycle %0d with %0d free and a claim of %0d",
                                 k ? "eviction" : "normal", n, e.cycle, e.free, claim));
          end
        end
        default: ;
      endcase
    end
    return under_claim;
  endfunction

  // n reads of slice 0 that memory answers after lat cycles. Returns the
  // cycle in which the last of them is due.
  task timed_reads(int unsigned n, int unsigned lat, int unsigned base, output longint due);
    longint reads0 = env.mem[0].reads;
    longint t0 = tb_cycle;
    cfg.rd_lat = lat;
    for (int i = 0; i < n; i++) load(4 + i % 12, line_of(0, base + i), 0);
    while (env.mem[0].reads < reads0 + n && tb_cycle - t0 < 500) env.cycles(1);
    check(env.mem[0].reads == reads0 + n, "setup: the timed reads never reached memory");
    due = 0;
    foreach (env.mem[0].rd_pend[i])
      if (env.mem[0].rd_pend[i].due > due) due = env.mem[0].rd_pend[i].due;
  endtask

  // Records every cycle in which trk_wait is high
  task watch_trk_wait();
    longint last = rw_trk_wait[0];
    trk_watch = 1;
    fork
      while (trk_watch) begin
        env.cycles(1);
        if (rw_trk_wait[0] != last) trk_high.push_back(tb_cycle);
        last = rw_trk_wait[0];
      end
    join_none
  endtask

  function bit trk_high_at(longint c);
    foreach (trk_high[i]) if (trk_high[i] == c) return 1;
    return 0;
  endfunction

  // End of a case: logs off, every hold let go, then the quiet wait
  virtual task settle();
    trk_watch = 0;
    rw_on = 1'b0;
    cfg.rd_lat = RD_SHORT;
    env.mesh.hold_snp_crd[0] = 0;
    env.mesh.hold_rsp_crd[0] = 0;
    env.wait_quiet();
  endtask

  task finish();
    settle();
    env.final_check();
  endtask
endclass

// =============================================================================
// Eviction head under its own class claim
// =============================================================================
class blr_test_retry_wait_evict_claim extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t wb[2];
    line_addr_t news[$];
    int         a_wb[2];
    int         a_first;
    longint     al;
    start();
    wb[0] = line_of(0, 2000);
    wb[1] = line_of(0, 2001);
    store(1, wb[0]);
    store(2, wb[1]);
    fill(FILL);

    // Ten normal credits owed, each head after its own wait
    for (int i = 0; i < 10; i++) news.push_back(line_of(0, 3100 + i));
    foreach (news[i]) load(4 + i % 12, news[i], 0);
    a_first = -1;
    wait_arrival(news[9], 1, a_first);
    wait_count(RW_RETRY, 10, 10 * (RETRY_WAIT + RSP_SLACK) + 200, "setup: RetryAcks of the ten");
    env.cycles(RSP_SLACK);
    foreach (news[i])
      check(rsp_cycle(find_arrival(news[i], 1), RW_RETRY) >= 0,
            $sformatf("setup: new request %0d got no RetryAck", i));
    check(count(RW_GRANT) == 0, "PCrdGrant sent with no tracker freed");

    // Two WriteBacks back to back: the second finds three trackers free
    env.cl[1].evict_line(wb[0]);
    env.cl[2].evict_line(wb[1]);
    wait_arrival(wb[1], 1, a_wb[1]);
    a_wb[0] = find_arrival(wb[0], 1);
    env.cycles(RSP_SLACK + 4);
    foreach (a_wb[i]) begin
      al = alloc_cycle(a_wb[i]);
      check(rsp_cycle(a_wb[i], RW_RETRY) < 0, $sformatf("WriteBack %0d got RetryAck", i));
      if (al < 0) tb_error($sformatf("WriteBack %0d not admitted with ten normal credits owed", i));
      else check(al <= rw_log[0][a_wb[i]].cycle + 2 + RSP_SLACK,
                 $sformatf("WriteBack %0d admitted %0d cycles after arrival", i, al - rw_log[0][a_wb[i]].cycle));
    end
    check(check_claims() >= 2, "the WriteBacks were not admitted while normal credits were owed");
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_ALLOC && rw_log[0][i].addr == wb[1])
        check(rw_log[0][i].free <= RSVD_TRACKERS - 1,
              $sformatf("setup: second WriteBack admitted with %0d trackers free", rw_log[0][i].free));
    drain();
  endtask
endclass

// =============================================================================
// Owed credits and grants while a head waits
// =============================================================================
// Two reads with a shorter memory latency retire close together while a new
// head waits, with one normal credit owed.
class blr_test_retry_wait_owed extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t wb = line_of(0, 2000);
    line_addr_t first = line_of(0, 3000);
    line_addr_t head = line_of(0, 3001);
    int         a_first, a_head, a_wb, a_resend;
    longint     due, r, al, g, decided;
    start();
    store(2, wb);
    timed_reads(2, 900, 990, due);
    fill(FILL - 2, 1000, 2);

    // One normal credit owed to cluster 1
    load(1, first, 0);
    wait_arrival(first, 1, a_first);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_first, "first request");

    // A WriteBack is admitted on a reserved tracker, then the head arrives
    // shortly before the timed reads retire
    env.cl[2].evict_line(wb);
    wait_arrival(wb, 1, a_wb);
    env.cycles(RSP_SLACK + 4);
    check(alloc_cycle(a_wb) >= 0, "WriteBack not admitted");
    while (tb_cycle < due - 4) env.cycles(1);
    load(3, head, 0);
    wait_arrival(head, 1, a_head);
    env.cycles(RETRY_WAIT + 2 * RSP_SLACK);

    // Head answered within the wait, either way
    r  = rsp_cycle(a_head, RW_RETRY);
    al = alloc_cycle(a_head);
    check((r >= 0) != (al >= 0), "head neither admitted nor retried, or both");
    decided = r >= 0 ? r : al;
    if (decided >= 0)
      check(decided <= rw_log[0][a_head].cycle + RETRY_WAIT + RSP_SLACK,
            $sformatf("head decided %0d cycles after arrival", decided - rw_log[0][a_head].cycle));

    // The owed credit is granted, its resend admitted, and the grant came
    // while the head waited
    g = rsp_cycle(a_first, RW_GRANT);
    if (g < 0) tb_error("owed credit of the first request never granted while the head waited");
    else begin
      check(g >= rw_log[0][a_head].cycle && g <= decided + RSP_SLACK,
            $sformatf("setup: grant in cycle %0d, head waited from %0d to %0d", g, rw_log[0][a_head].cycle, decided));
      wait_arrival(first, 0, a_resend);
      env.cycles(RSP_SLACK);
      check(alloc_cycle(a_resend) >= 0, "resend of the first request not admitted");
    end
    if (check_claims() == 0 && al >= 0) tb_error("setup: head admitted with no credit owed or held");
    $display("owed: head arrived %0d, grant %0d, head %s in %0d", rw_log[0][a_head].cycle, g,
             al >= 0 ? "admitted" : "retried", decided);
    drain();
  endtask
endclass

// =============================================================================
// REQ credits around a held head
// =============================================================================
class blr_test_retry_wait_credits extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t news[$];
    int         a_first;
    int         inside_slice, peak;
    longint     r, last_arrival;
    int unsigned n_news = NEW_SLOTS + 4;
    start();
    env.cycles(64);
    check_credits("after the sweep");
    fill(FILL);
    check_credits("after the fill (setup)");

    // Twenty new requests, four more than the slots
    for (int i = 0; i < n_news; i++) news.push_back(line_of(0, 3100 + i));
    foreach (news[i]) load(4 + i % 12, news[i], 0);
    wait_arrival(news[0], 1, a_first);
    wait_count(RW_RETRY, n_news, n_news * (RETRY_WAIT + RSP_SLACK) + 2 * cfg.lat + 200, "RetryAcks of the twenty");
    env.cycles(2 * cfg.lat + 4 * RSP_SLACK);

    // No credit while the first head waits
    r = rsp_cycle(a_first, RW_RETRY);
    if (r < 0) tb_error("first head got no RetryAck");
    else
      foreach (rw_log[0][i])
        if (rw_log[0][i].kind == RW_CREDIT && rw_log[0][i].cycle < r - RSP_SLACK)
          tb_error($sformatf("REQ credit returned in cycle %0d while the head was held", rw_log[0][i].cycle));
    expect_held(a_first, "first head");

    // Never more than the slots held in the slice
    inside_slice = 0;
    peak = 0;
    foreach (rw_log[0][i]) begin
      if (rw_log[0][i].kind == RW_ARRIVE) inside_slice++;
      if (rw_log[0][i].kind == RW_CREDIT) inside_slice--;
      if (inside_slice > peak) peak = inside_slice;
      if (inside_slice > int'(NEW_SLOTS))
        tb_error($sformatf("%0d REQ flits in the slice in cycle %0d", inside_slice, rw_log[0][i].cycle));
    end
    check(peak == NEW_SLOTS, $sformatf("setup: at most %0d REQ flits queued, the case needs %0d", peak, NEW_SLOTS));

    // One credit per decided head, and every credit back at the mesh stop
    check(count(RW_ARRIVE) == n_news, $sformatf("%0d of %0d requests arrived", count(RW_ARRIVE), n_news));
    check(count(RW_RETRY) == n_news, $sformatf("%0d RetryAcks for %0d requests", count(RW_RETRY), n_news));
    check(count(RW_CREDIT) == n_news, $sformatf("%0d REQ credits returned for %0d decided heads", count(RW_CREDIT), n_news));
    check_credits("after the wait");

    // Resends after the fill retires, then the count is whole again
    rw_on = 1'b0;
    check(rw_trk_wait[0] == 0, "trk_wait rose, which no case here provokes");
    cfg.rd_lat = RD_SHORT;
    env.wait_quiet();
    env.cycles(16);
    check_credits("after the resends");
    env.final_check();
  endtask
endclass

// =============================================================================
// Domain reset while a head waits
// =============================================================================
class blr_test_retry_wait_reset extends blr_test_retry_wait_claims;
  virtual task body();
    line_addr_t head = line_of(0, 3000);
    line_addr_t after = line_of(0, 3001);
    line_addr_t second = line_of(0, 3002);
    int         a_head, a_after, a_second;
    longint     al, t_reset, resets0;
    start();
    fill(FILL);

    // Reset in the middle of the head's wait
    load(0, head, 0);
    wait_arrival(head, 1, a_head);
    env.cycles(RETRY_WAIT / 2);
    check(rsp_cycle(a_head, RW_RETRY) < 0 && alloc_cycle(a_head) < 0, "setup: head decided before the reset");
    t_reset = tb_cycle;
    resets0 = env.reset_count;
    env.reset_domain(3);
    check(env.reset_count == resets0 + 1, "setup: no reset");
    env.wait_ready();
    env.cycles(32);
    foreach (rw_log[0][i])
      if (rw_log[0][i].cycle > t_reset && rw_log[0][i].kind inside {RW_RETRY, RW_GRANT, RW_COMP})
        tb_error($sformatf("response in cycle %0d after the reset", rw_log[0][i].cycle));
    check_credits("after the reset");

    // First access after reset: every tracker free, admitted at once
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

    // A full wait again once the trackers are busy
    fill(FILL, 4000);
    load(2, second, 0);
    wait_arrival(second, 1, a_second);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_second, "first held head after the reset");
    drain();
  endtask
endclass

// =============================================================================
// Power request while a head waits
// =============================================================================
// The fill trackers are live as well, so the denial cannot be traced to the
// held head alone.
class blr_test_retry_wait_pmu extends blr_test_retry_wait_claims;
  task request_during_wait(line_addr_t la, int unsigned c, pwr_state_e to);
    int     a;
    bit     ok;
    longint answered, r;
    load(c, la, 0);
    wait_arrival(la, 1, a);
    env.pmu[0].request_checked(to, PMU_DENY, ok);
    answered = tb_cycle;
    check(!ok, $sformatf("%s accepted while a head waits", to.name()));
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a, $sformatf("head during the %s request", to.name()));
    r = rsp_cycle(a, RW_RETRY);
    check(r < 0 || answered <= r,
          $sformatf("setup: %s answered in cycle %0d, after the head's RetryAck in %0d", to.name(), answered, r));
  endtask

  virtual task body();
    line_addr_t wb = line_of(0, 2000);
    int         a_wb;
    start();
    store(1, wb);
    fill(FILL);
    request_during_wait(line_of(0, 3000), 0, PWR_RETENTION);

    // A WriteBack is admitted between the two heads
    env.cl[1].evict_line(wb);
    wait_arrival(wb, 1, a_wb);
    env.cycles(RSP_SLACK + 4);
    check(alloc_cycle(a_wb) >= 0, "WriteBack not admitted");
    request_during_wait(line_of(0, 3001), 2, PWR_OFF);
    check(env.pmu[0].state == PWR_ON, "power state left ON");
    drain();
  endtask
endclass
