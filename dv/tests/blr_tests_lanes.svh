// =============================================================================
// blr_tests_lanes.svh : REQ lane independence and priority-lane waits
// =============================================================================

// =============================================================================
// Priority lane full of failing heads
// =============================================================================
// The fill and four WriteBacks whose CBWriteData is held take every tracker,
// so every eviction request that reaches the head of the priority lane fails
// its class test and is answered after its own wait.
class blr_test_lanes_base extends blr_test_retry_wait_claims;
  localparam longint      LIMIT   = 40000;
  localparam int unsigned HELD_WB = 4;

  line_addr_t held_wb[HELD_WB];
  line_addr_t evictions[$];

  // Priority lane at the mesh stop: no credit and requests waiting
  function bit priority_lane_full();
    return env.mesh.crd_req[0][blr_mesh::LANE_PRIORITY] == 0 &&
           env.mesh.req_q[0][blr_mesh::LANE_PRIORITY].size() != 0;
  endfunction

  // Dirty lines for the held WriteBacks when asked, and n more, from
  // clusters 0 to 3
  task dirty_lines(int unsigned n, bit reserved = 1);
    if (reserved)
      for (int i = 0; i < HELD_WB; i++) begin
        held_wb[i] = line_of(0, 2000 + i);
        store(i, held_wb[i]);
      end
    evictions.delete();
    for (int i = 0; i < n; i++) begin
      evictions.push_back(line_of(0, 2100 + i));
      store(i % 4, evictions[i]);
    end
  endtask

  // WriteBacks with held data take the reserved trackers
  task hold_reserved();
    for (int i = 0; i < HELD_WB; i++) begin
      env.cl[i].hold_cb_data = 1'b1;
      env.cl[i].evict_line(held_wb[i]);
    end
    wait_count(RW_ALLOC, HELD_WB, 200, "setup: held WriteBacks admitted");
    env.cycles(RSP_SLACK);
  endtask

  // First n queued eviction requests sent at once
  function void send_evictions(int unsigned first, int unsigned n);
    for (int i = first; i < first + n; i++) env.cl[i % 4].evict_line(evictions[i]);
  endfunction

  task release_reserved();
    for (int i = 0; i < HELD_WB; i++) env.cl[i].release_cb_data();
  endtask

  // RetryAck of the request logged at index a, -1 if none
  function longint retry_of(int a);
    return rsp_cycle(a, RW_RETRY);
  endfunction
endclass

// =============================================================================
// New-lane first sends while the priority lane is full
// =============================================================================
// Eight WriteBacks fill the priority lane of slice 0 and EXTRA more wait at
// the mesh stop for its credits. Four ReadShared first sends are then sent.
// They must enter on new-lane credits without waiting behind the queued
// WriteBacks, and each new-lane head must be answered after its own wait,
// while the priority lane is still full, with its lane's credit returned.
class blr_test_lanes_full_mirror extends blr_test_lanes_base;
  localparam int unsigned EXTRA = 8;
  localparam int unsigned READS = 4;

  virtual task body();
    line_addr_t reads[READS];
    int         a_read[READS];
    int         a_last_wb;
    longint     sent, prev, r, last_wb_decided, t0;
    int         credits = 0;
    cycle_limit(LIMIT);
    start();
    dirty_lines(PRIORITY_SLOTS + EXTRA);
    fill(FILL);
    hold_reserved();
    check(rw_free[0] == 0, $sformatf("setup: %0d trackers free with the WriteBacks held", rw_free[0]));

    // Priority lane full in the slice and at the mesh stop
    send_evictions(0, PRIORITY_SLOTS + EXTRA);
    t0 = tb_cycle;
    while (!priority_lane_full() && tb_cycle - t0 < 200) env.cycles(1);
    env.cycles(2);
    check(priority_lane_full(),
          $sformatf("setup: priority lane not full, %0d credits and %0d requests at the mesh stop",
                    env.mesh.crd_req[0][blr_mesh::LANE_PRIORITY],
                    env.mesh.req_q[0][blr_mesh::LANE_PRIORITY].size()));

    // First sends of the new lane
    sent = tb_cycle;
    for (int i = 0; i < READS; i++) begin
      reads[i] = line_of(0, 3000 + i);
      load(4 + i, reads[i], 0);
    end
    for (int i = 0; i < READS; i++) wait_arrival(reads[i], 1, a_read[i]);
    foreach (a_read[i])
      if (a_read[i] >= 0)
        check(rw_log[0][a_read[i]].cycle <= sent + cfg.lat + 2 + i,
              $sformatf("read %0d arrived %0d cycles after it was sent, so it waited at the mesh stop", i,
                        rw_log[0][a_read[i]].cycle - sent));
    check(priority_lane_full(), "setup: priority lane no longer full when the reads arrived");

    // Each new-lane head waits its own count
    t0 = tb_cycle;
    while (retry_of(a_read[READS-1]) < 0 && tb_cycle - t0 < READS * (RETRY_WAIT + RSP_SLACK) + 200) env.cycles(1);
    env.cycles(RSP_SLACK);
    prev = -1;
    foreach (a_read[i]) begin
      if (a_read[i] < 0) continue;
      r = retry_of(a_read[i]);
      if (i == 0) expect_held(a_read[i], "first read");
      else expect_own_wait(prev, r, $sformatf("read %0d", i));
      check(alloc_cycle(a_read[i]) < 0, $sformatf("read %0d admitted with no tracker free", i));
      prev = r;
    end

    // Decided while the priority lane is still full. The specification
    // gives no cycle between a RetryAck and its credit, so every new-lane
    // credit up to now is counted, and only the reads used that lane.
    foreach (rw_log[0][i])
      if (rw_log[0][i].kind == RW_CREDIT) credits++;
    check(priority_lane_full(), "priority lane no longer full when the reads had been answered");
    check(credits >= READS, $sformatf("%0d new-lane credits returned for %0d decided reads", credits, READS));
    a_last_wb = find_arrival(evictions[evictions.size() - 1], 1);
    last_wb_decided = a_last_wb < 0 ? -1 : retry_of(a_last_wb);
    check(last_wb_decided < 0 || prev < last_wb_decided,
          $sformatf("last read answered in cycle %0d, after the last queued WriteBack in cycle %0d", prev,
                    last_wb_decided));
    check(env.mesh.req_q[0][blr_mesh::LANE_PRIORITY].size() != 0 || a_last_wb >= 0,
          "setup: WriteBacks neither queued at the mesh stop nor arrived");
    $display("lane_full_mirror: reads sent %0d, arrived %0d to %0d, answered by cycle %0d, %0d WriteBacks still at the mesh stop",
             sent, a_read[0] < 0 ? -1 : rw_log[0][a_read[0]].cycle,
             a_read[READS-1] < 0 ? -1 : rw_log[0][a_read[READS-1]].cycle, prev,
             env.mesh.req_q[0][blr_mesh::LANE_PRIORITY].size());

    void'(check_claims());
    release_reserved();
    drain();
  endtask
endclass

// =============================================================================
// Granted resend behind failing eviction heads
// =============================================================================
// Cluster 8's read is retried while only the four reserved trackers are free.
// A timer read then retires, and its tracker is granted to the read. As soon
// as the PCrdGrant leaves the slice, RSVD_TRACKERS + PRIORITY_SLOTS + EXTRA
// WriteBacks with held CBWriteData are sent. The first RSVD_TRACKERS take the
// trackers left beyond the held one, and the rest fail their class test. The
// resend queues at the mesh stop behind them and enters the slice with the
// priority lane full of failing eviction heads. Section 13 of the
// specification bounds its wait inside the slice: each failing eviction
// request ahead adds up to RETRY_WAIT + 1 cycles, and at most
// PRIORITY_SLOTS - 1 can be ahead. RESEND_SLACK is the testbench's allowance
// from arrival to allocation of a resend at the head.
class blr_test_lanes_priority_full_resend extends blr_test_lanes_base;
  localparam int unsigned EXTRA        = 2;
  localparam int unsigned RESEND_SLACK = 4;
  localparam int unsigned TIMER_LAT    = 400;

  // Wait of a resend with every other slot of the lane ahead of it
  function int unsigned lane_bound();
    return (PRIORITY_SLOTS - 1) * (RETRY_WAIT + 1) + RESEND_SLACK;
  endfunction

  // Priority-lane requests in the slice when the request at index a arrived:
  // the lane's arrivals before it less the lane's credits returned. The lane
  // is served in order, so these are the requests ahead of it.
  function int ahead_of(int a);
    int n = 0;
    for (int i = 0; i < a; i++) begin
      rw_event_t e = rw_log[0][i];
      if (e.kind == RW_ARRIVE && (e.op inside {4'(REQ_WRITE_BACK), 4'(REQ_EVICT)} || !e.allow_retry)) n++;
      if (e.kind == RW_CREDIT_PRIORITY) n--;
    end
    return n;
  endfunction

  virtual task body();
    line_addr_t first = line_of(0, 3000);
    int         a_first, a_resend, ahead;
    int unsigned sent = RSVD_TRACKERS + PRIORITY_SLOTS + EXTRA;
    longint     due, grant_at = -1, al, waited, bound, t0;
    cycle_limit(LIMIT);
    start();
    dirty_lines(sent, 0);
    timed_reads(1, TIMER_LAT, 990, due);
    fill(FILL - 1, 1000, 1);

    // One normal credit owed to cluster 8
    load(8, first, 0);
    wait_arrival(first, 1, a_first);
    env.cycles(RETRY_WAIT + RSP_SLACK + 4);
    expect_held(a_first, "first read");
    check(due > tb_cycle, "setup: the timer read was due before the first read was retried");

    // The timer read's tracker is granted, then the WriteBacks
    t0 = tb_cycle;
    while (grant_at < 0 && tb_cycle - t0 < 2 * TIMER_LAT) begin
      env.cycles(1);
      grant_at = rsp_cycle(a_first, RW_GRANT);
    end
    if (grant_at < 0) begin
      tb_error("no PCrdGrant for the first read");
      drain();
      return;
    end
    for (int c = 0; c < 4; c++) env.cl[c].hold_cb_data = 1'b1;
    send_evictions(0, sent);

    // The resend's wait inside the slice
    wait_arrival(first, 0, a_resend, (EXTRA + 2) * (RETRY_WAIT + RSP_SLACK) + 500);
    if (a_resend < 0) begin
      release_reserved();
      drain();
      return;
    end
    ahead = ahead_of(a_resend);
    check(ahead >= 1 && ahead <= PRIORITY_SLOTS - 1,
          $sformatf("setup: %0d eviction requests ahead of the resend in the priority lane, expected 1 to %0d",
                    ahead, PRIORITY_SLOTS - 1));
    t0 = tb_cycle;
    al = alloc_cycle(a_resend);
    while (al < 0 && tb_cycle - t0 < 2 * lane_bound()) begin
      env.cycles(1);
      al = alloc_cycle(a_resend);
    end
    bound = longint'(ahead) * (RETRY_WAIT + 1) + RESEND_SLACK;
    if (al < 0) tb_error($sformatf("resend not allocated within %0d cycles of its arrival", 2 * lane_bound()));
    else begin
      waited = al - rw_log[0][a_resend].cycle;
      $display("RESULT priority_lane_resend_wait %0d cycles behind %0d failing eviction heads, bound %0d (lane bound %0d)",
               waited, ahead, bound, lane_bound());
      check(waited <= bound, $sformatf("resend waited %0d cycles in the priority lane behind %0d eviction heads, bound %0d",
                                       waited, ahead, bound));
      check(rsp_cycle(a_resend, RW_RETRY) < 0, "resend got RetryAck");
    end

    void'(check_claims());
    release_reserved();
    drain();
  endtask
endclass
