// =============================================================================
// blr_tests_scrub_rows.svh : scrub repair rows behind held heads
// =============================================================================

// =============================================================================
// Memory release of fill reads
// =============================================================================
class blr_test_scrub_rows_timed extends blr_test_retry_wait_claims;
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

  virtual task settle();
    void'(release_reads(TRACKERS));
    super.settle();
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
//
// The fill reads are made with CTRL.alloc_en clear. An allocated way stays
// busy until its fill data arrives, and the scrub pass repeats on a busy way,
// so fills that allocate would hold the walk for FILL_LAT cycles at the first
// set that holds one, and no repair would meet an admission.
class blr_test_retry_wait_scrub_rows extends blr_test_scrub_rows_timed;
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
    longint       r, al, took, bound, longest = 0;
    int unsigned  admitted = 0, retried = 0, at_four = 0, repaired = 0, early = 0;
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

    // Fill without allocation, then the scrub with allocation back on
    kit.wr(0, CTRL_OFFSET, 32'h2);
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
      if (al >= 0) begin
        admitted++;
        if (al - rw_log[0][a].cycle > longest) longest = al - rw_log[0][a].cycle;
      end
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

    // Rows already written back while the heads were sent
    foreach (ids[i]) begin
      ram_row_t now;
      kit.backdoor(ids[i], rows[i], now);
      if (now === good[i]) early++;
    end

    // Every flipped row written back as it was
    bound = kit.walk_bound(0, kit.valid_lines(0));
    foreach (ids[i]) begin
      kit.wait_row(ids[i], rows[i], good[i], bound, took);
      if (took >= 0) repaired++;
      else tb_error($sformatf("row of 0x%011h not repaired within %0d cycles", x[i], bound));
    end
    kit.scrub_off(0);
    kit.rd(0, ERR_STATUS_OFFSET, status);
    $display("scrub repair: %0d of %0d rows repaired (%0d while the heads were sent), %0d corrected errors counted, %0d heads admitted at once (%0d with four free, longest wait %0d cycles), %0d retried",
             repaired, ids.size(), early, status[31:16], admitted, at_four, longest, retried);
    check(status[0] && status[31:16] > 0, "setup: the scrub logged no corrected data error, so no repair was asked for");
    check(admitted > ROUNDS / 2, $sformatf("setup: only %0d of %0d heads admitted", admitted, ROUNDS));
    kit.clear_log(0, 0);
    finish();
  endtask
endclass
