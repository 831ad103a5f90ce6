// =============================================================================
// tb_maint_scrub.sv : patrol scrub walk of the maintenance engine
// =============================================================================

module tb_maint_scrub;

  import blr_pkg::*;
  import blr_maint_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned PassLatency = 5;
  localparam int unsigned LastSet = SETS - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  `include "tb_maint_dut.svh"

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef struct {
    int    due;
    pick_t pick;
  } flight_t;

  typedef struct {
    int         due;
    set_t       set;
    way_t       way;
    line_addr_t addr;
    int         outcome;  // 0 clean, 1 corrected, 2 uncorrectable
    logic [7:0] syndrome;
  } check_t;

  string       test_name;
  int unsigned seed;
  int          cycle;
  int          errors;

  // Stored lines of the modelled cache, by set
  logic  [WAYS-1:0] lines    [SETS];

  // Pick and pipeline
  flight_t          flights  [$];
  check_t           checks   [$];
  bit               shown_prev;
  bit               en_prev;

  // Walk as the engine should keep it
  int               walk_set;
  int               walk_way;
  bit               lap_found;
  bit               lap_clean;
  bit               read_in_lap[SETS][WAYS];
  int               last_read;
  int               earliest_pick;
  bit               line_pending;

  // Expected error report and repair
  bit               err_due;
  int               err_cycle;
  err_report_t      err_expect;
  bit               repair_due;
  line_addr_t       repair_expect;

  // Knobs
  int               p_ready;
  int               p_busy;
  int               p_replay;
  int               p_repair_ready;
  int               p_ce;
  int               p_ue;
  int               check_min;
  int               check_max;
  int               p_hold;
  int               p_en_toggle;
  bit               tight_rate;
  int               rate_slack;
  bit               block_pick;

  // Statistics
  int n_scrub_picks, n_reads, n_none, n_revisit, n_replay, n_ce, n_ue, n_repairs, n_laps;
  int n_job_picks, n_scrub_in_job, n_hold_cycles, n_locked_takes, max_gap;
  int n_offs, n_offer_at_block;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic bit pct(int p);
    return $urandom_range(99) < p;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic tag_t line_tag(int s, int w);
    return tag_t'(32'h0004_0000 + s * WAYS + w);
  endfunction

  function automatic void fill_lines(int density);
    foreach (lines[s]) begin
      lines[s] = '0;
      if (pct(25)) continue;
      for (int w = 0; w < WAYS; w++) lines[s][w] = pct(density);
    end
    lap_clean = 0;
  endfunction

  function automatic void clear_lap();
    foreach (read_in_lap[s, w]) read_in_lap[s][w] = 0;
  endfunction

  // Every stored line was read once in the lap that just ended
  function automatic void check_lap();
    int missed;
    n_laps++;
    if (lap_clean) begin
      missed = 0;
      foreach (lines[s])
      for (int w = 0; w < WAYS; w++) if (lines[s][w] && !read_in_lap[s][w]) missed++;
      if (missed != 0) fail($sformatf("%0d stored lines not read in a whole lap", missed));
    end
    clear_lap();
    lap_clean = 1;
  endfunction

  function automatic void advance_set();
    walk_way = 0;
    if (walk_set == int'(LastSet)) begin
      walk_set = 0;
      check_lap();
    end else begin
      walk_set++;
    end
  endfunction

  // ===========================================================================
  // Pass results, as the tag pipeline gives them five cycles after the pick
  // ===========================================================================
  task automatic give_result(pick_t pick);
    pass_result_t r;
    scrub_line_t  l;
    int s, first, way;
    r       = '0;
    l       = '0;
    r.valid = 1'b1;
    r.id    = pick.id;
    if (pick.kind == PASS_SCRUB) begin
      s     = int'(set_of(pick.addr));
      first = int'(tag_of(pick.addr) % WAYS);
      way   = -1;
      for (int w = WAYS - 1; w >= first; w--) if (lines[s][w]) way = w;
      if (pct(p_replay)) begin
        r.replay   = 1'b1;
        r.wake_res = pct(50) ? RES_BANK_Q : RES_SET_BUSY;
        n_replay++;
      end else if (way >= 0 && pct(p_busy)) begin
        r.revisit = 1'b1;
        r.way     = way_t'(way);
        n_revisit++;
      end else if (way >= 0) begin
        check_t c;
        r.llc_hit = 1'b1;
        r.way     = way_t'(way);
        l.valid   = 1'b1;
        l.addr    = addr_of(line_tag(s, way), set_t'(s));
        l.way     = way_t'(way);
        c.due     = cycle + $urandom_range(check_min, check_max);
        c.set     = set_t'(s);
        c.way     = way_t'(way);
        c.addr    = l.addr;
        c.outcome = pct(p_ce) ? 1 : (pct(p_ue) ? 2 : 0);
        c.syndrome = 8'($urandom());
        checks.push_back(c);
        n_reads++;
      end else begin
        n_none++;
      end
      expect_walk(r, s, way);
    end
    pass_result = r;
    scrub_line  = l;
  endtask

  // The walk table: a read moves past its way, a pass with no line moves to
  // the next set, a busy way or a replay stays
  function automatic void expect_walk(pass_result_t r, int s, int way);
    if (r.replay || r.revisit) return;
    if (r.llc_hit) begin
      if (read_in_lap[s][way]) fail($sformatf("set %0d way %0d read twice in a lap", s, way));
      read_in_lap[s][way] = 1;
      if (last_read >= 0 && cycle - last_read < int'(scrub_interval))
        fail($sformatf("lines read %0d cycles apart, interval %0d", cycle - last_read,
                       scrub_interval));
      if (tight_rate && last_read >= 0 && cycle - last_read > int'(scrub_interval) + rate_slack)
        fail($sformatf("lines read %0d cycles apart with nothing in the way, interval %0d",
                       cycle - last_read, scrub_interval));
      if (last_read >= 0 && cycle - last_read > max_gap) max_gap = cycle - last_read;
      last_read = cycle;
      line_pending = 1;
      if (way == WAYS - 1) begin
        if (walk_set == int'(LastSet)) lap_found = 0;
        else lap_found = 1;
        advance_set();
      end else begin
        lap_found = 1;
        walk_way  = way + 1;
      end
    end else begin
      if (walk_set == int'(LastSet)) begin
        if (!lap_found) earliest_pick = cycle - int'(PassLatency) + int'(scrub_interval);
        lap_found = 0;
      end
      advance_set();
    end
  endfunction

  // ===========================================================================
  // Per-cycle drive and check
  // ===========================================================================
  task automatic step();
    bit take, hold_now;

    // Results due now
    pass_result = '0;
    scrub_line  = '0;
    if (flights.size() > 0 && flights[0].due == cycle) begin
      flight_t f;
      f = flights.pop_front();
      give_result(f.pick);
    end

    // Check outcome from the data array
    scrub_check = '0;
    if (checks.size() > 0 && checks[0].due <= cycle) begin
      check_t c;
      c = checks.pop_front();
      scrub_check.valid         = 1'b1;
      scrub_check.set           = c.set;
      scrub_check.way           = c.way;
      scrub_check.corrected     = c.outcome == 1;
      scrub_check.uncorrectable = c.outcome == 2;
      scrub_check.syndrome      = c.syndrome;
      line_pending              = 0;
      if (c.outcome != 0) begin
        err_due             = 1;
        err_cycle           = cycle + 1;
        err_expect          = '0;
        err_expect.valid    = 1'b1;
        err_expect.etype    = (c.outcome == 1) ? ERR_DATA_CE : ERR_DATA_UE;
        err_expect.addr     = c.addr;
        err_expect.set      = c.set;
        err_expect.way      = c.way;
        err_expect.syndrome = c.syndrome;
        if (c.outcome == 1) begin
          n_ce++;
          repair_due    = 1;
          repair_expect = c.addr;
        end else begin
          n_ue++;
        end
      end
    end

    // Inputs of this cycle
    maint_pick_ready = pct(p_ready) && !(block_pick && scrub_hold);
    repair_ready     = pct(p_repair_ready);
    if (p_hold > 0 && pct(p_hold)) scrub_hold = !scrub_hold;
    if (p_en_toggle > 0 && pct(p_en_toggle)) scrub_en = !scrub_en;
    hold_now = scrub_hold;

    #1;

    // Error report, a pulse one cycle after the check
    if (scrub_err.valid) begin
      if (!err_due || err_cycle != cycle) fail("scrub error report with no check outcome");
      else if (scrub_err !== err_expect)
        fail($sformatf("scrub error report %p, expected %p", scrub_err, err_expect));
      err_due = 0;
    end else if (err_due && err_cycle <= cycle) begin
      fail("no scrub error report for a check outcome with an error");
      err_due = 0;
    end

    // Repair request, held until taken
    if (repair_valid) begin
      if (!repair_due) fail("repair request with no corrected line");
      else if (repair_addr !== repair_expect)
        fail($sformatf("repair address %h, expected %h", repair_addr, repair_expect));
      if (repair_ready) begin
        repair_due = 0;
        n_repairs++;
      end
    end else if (repair_due && !err_due) begin
      fail("corrected line with no repair request");
      repair_due = 0;
    end

    // Pick
    take = maint_pick_valid && maint_pick_ready;
    if (take) begin
      flight_t f;
      f.due  = cycle + PassLatency;
      f.pick = maint_pick;
      flights.push_back(f);
      if (maint_pick.kind == PASS_SCRUB) begin
        n_scrub_picks++;
        if (maint_busy) n_scrub_in_job++;
        if (maint_pick.id !== SCRUB_ID) fail("scrub pass without the scrub home ID");
        if (int'(set_of(maint_pick.addr)) != walk_set ||
            int'(tag_of(maint_pick.addr)) != walk_way)
          fail($sformatf("scrub pass at set %0d way %0d, walk at set %0d way %0d",
                         set_of(maint_pick.addr), tag_of(maint_pick.addr), walk_set, walk_way));
        if (!init_done) fail("scrub pass before the initialization sweep ended");
        if (init_req) fail("scrub pass taken in the cycle that starts the sweep");
        if (flights.size() > 1)
          foreach (flights[i])
          if (i < flights.size() - 1 && flights[i].pick.kind == PASS_SCRUB)
            fail("two scrub passes in flight");
        if (line_pending) fail("scrub pass before the check outcome of the last line");
        if (repair_valid) fail("scrub pass while a repair request waits");
        if (cycle < earliest_pick) fail("scrub pass sooner than the interval after an empty lap");
        if (hold_now && !shown_prev) fail("scrub pass offered while the pick is blocked");
        if (hold_now && shown_prev) n_locked_takes++;
        if (!en_prev && !scrub_en && !shown_prev) fail("scrub pass offered with the scrub off");
      end else begin
        n_job_picks++;
      end
    end
    shown_prev = maint_pick_valid && !maint_pick_ready && maint_pick.kind == PASS_SCRUB;
    en_prev = scrub_en;
    if (hold_now) n_hold_cycles++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      step();
      cycle++;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits for the walk to come back to set 0 and the pipeline to drain
  task automatic until_lap_end(int limit);
    int start_laps;
    start_laps = n_laps;
    for (int i = 0; i < limit && n_laps == start_laps; i++) @(posedge clk);
    if (n_laps == start_laps) fail($sformatf("no lap ended within %0d cycles", limit));
  endtask

  task automatic software_flush(int limit);
    int start;
    @(negedge clk);
    maint_op    = MAINT_FLUSH;
    maint_start = 1'b1;
    @(negedge clk);
    maint_start = 1'b0;
    start = cycle;
    while (!maint_done && cycle - start < limit) @(negedge clk);
    if (!maint_done) fail($sformatf("software flush did not end within %0d cycles", limit));
  endtask

  // Entry to OFF and the wake as the power controller runs them. The flush
  // request stays up after flush_done until the pick is blocked, the block
  // falls in the cycle of init_req, and the blocked pick takes nothing.
  task automatic off_round();
    int start;
    @(negedge clk);
    flush_req = 1'b1;
    start = cycle;
    while (!flush_done && cycle - start < 8 * SETS) @(negedge clk);
    if (!flush_done) fail("flush for OFF not done");
    repeat ($urandom_range(0, 12)) @(negedge clk);
    if (u_dut.scrub_state_q == SCRUB_OFFER) n_offer_at_block++;
    scrub_hold = 1'b1;
    flush_req  = 1'b0;
    repeat (16 + $urandom_range(0, 40)) @(negedge clk);
    init_req   = 1'b1;
    scrub_hold = 1'b0;
    @(negedge clk);
    init_req = 1'b0;
    start = cycle;
    while (!init_done && cycle - start < 8 * SETS) @(negedge clk);
    if (!init_done) fail("sweep after the wake not done");
    n_offs++;
    repeat ($urandom_range(20, 200)) @(negedge clk);
  endtask

  function automatic void random_knobs();
    p_ready        = 70;
    p_busy         = 10;
    p_replay       = 5;
    p_repair_ready = 30;
    p_ce           = 20;
    p_ue           = 15;
    check_min      = 2;
    check_max      = 20;
    p_hold         = 0;
    p_en_toggle    = 0;
    tight_rate     = 0;
    block_pick     = 0;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "scrub_walk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle            = 0;
    errors           = 0;
    maint_pick_ready = 1'b0;
    pass_result      = '0;
    tracker_idle     = 1'b1;
    bi_live          = '0;
    wbb_free         = '1;
    wr_live          = '0;
    maint_start      = 1'b0;
    maint_op         = MAINT_NONE;
    maint_part       = '0;
    maint_addr       = '0;
    maint_set        = '0;
    maint_way        = '0;
    drain_req        = 1'b0;
    drain_groups     = '0;
    flush_req        = 1'b0;
    init_req         = 1'b0;
    scrub_en         = 1'b1;
    scrub_interval   = SCRUB_INTVL_W'(16);
    scrub_hold       = 1'b0;
    scrub_line       = '0;
    scrub_check      = '0;
    repair_ready     = 1'b0;
    shown_prev       = 0;
    en_prev          = 1;
    walk_set         = 0;
    walk_way         = 0;
    lap_found        = 0;
    lap_clean        = 1;
    last_read        = -1;
    earliest_pick    = 0;
    line_pending     = 0;
    err_due          = 0;
    repair_due       = 0;
    max_gap          = 0;
    random_knobs();
    fill_lines(8);
    lap_clean = 1;
    clear_lap();

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      // Random pick, busy ways, replays, check delays and outcomes, and
      // repair back-pressure over several laps, with intervals 16 and 0
      "scrub_walk": begin
        until_lap_end(400000);
        until_lap_end(400000);
        scrub_interval = '0;
        until_lap_end(400000);
        p_ce = 60;
        p_repair_ready = 5;
        until_lap_end(400000);
      end

      // Software flushes while the scrub runs: neither starves the other.
      // With every wait short, the scrub asks for a pass about every ten
      // cycles, so behind a job that offers a pass in every cycle it gets one
      // per SCRUB_PATIENCE and a few cycles.
      "scrub_jobs": begin
        p_ready = 100;
        p_busy = 0;
        p_replay = 0;
        p_repair_ready = 100;
        check_min = 2;
        check_max = 2;
        scrub_interval = SCRUB_INTVL_W'(4);
        until_lap_end(400000);
        for (int i = 0; i < 6; i++) begin
          int scrub_before, job_start;
          scrub_before = n_scrub_in_job;
          job_start = cycle;
          software_flush(SETS + SETS / SCRUB_PATIENCE + 40);
          if (n_scrub_in_job - scrub_before < SETS / (SCRUB_PATIENCE + 16))
            fail($sformatf("%0d scrub passes during a software flush of %0d cycles",
                           n_scrub_in_job - scrub_before, cycle - job_start));
        end
        until_lap_end(400000);
      end

      // Nothing in the way: one line per interval exactly
      "scrub_rate": begin
        p_ready = 100;
        p_busy = 0;
        p_replay = 0;
        p_repair_ready = 100;
        check_min = 3;
        check_max = 3;
        scrub_interval = SCRUB_INTVL_W'(40);
        foreach (lines[s]) lines[s] = '1;
        until_lap_end(2000000);
        tight_rate = 1;
        rate_slack = 1;
        last_read = -1;
        until_lap_end(2000000);
      end

      // Pick blocked and scrub turned off at random, then an empty cache
      "scrub_hold": begin
        p_hold = 3;
        p_en_toggle = 1;
        until_lap_end(800000);
        until_lap_end(800000);
        p_hold = 0;
        p_en_toggle = 0;
        scrub_hold = 1'b0;
        scrub_en = 1'b1;
        foreach (lines[s]) lines[s] = '0;
        until_lap_end(800000);
        until_lap_end(800000);
        until_lap_end(800000);
      end

      // Entries to OFF and wakes while the scrub runs with short waits
      "scrub_off": begin
        p_busy = 0;
        p_replay = 0;
        p_repair_ready = 100;
        check_min = 1;
        check_max = 3;
        scrub_interval = '0;
        block_pick = 1;
        fill_lines(60);
        for (int i = 0; i < 12; i++) off_round();
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    scrub_en = 1'b0;
    p_hold = 0;
    scrub_hold = 1'b0;
    run_cycles(200);
    if (checks.size() != 0 || line_pending) fail("check outcome never delivered");

    $display("RESULT %s seed %0d laps %0d scrub_picks %0d reads %0d none %0d revisit %0d replay %0d",
             test_name, seed, n_laps, n_scrub_picks, n_reads, n_none, n_revisit, n_replay);
    $display("RESULT ce %0d ue %0d repairs %0d job_picks %0d scrub_in_job %0d hold_cycles %0d",
             n_ce, n_ue, n_repairs, n_job_picks, n_scrub_in_job, n_hold_cycles);
    $display("RESULT locked_takes %0d longest_gap_between_reads %0d offs %0d offer_at_block %0d",
             n_locked_takes, max_gap, n_offs, n_offer_at_block);
    if (n_reads == 0 && test_name != "scrub_hold") fail("no line read");
    if (test_name == "scrub_walk" && (n_ce == 0 || n_ue == 0 || n_revisit == 0 || n_replay == 0))
      fail("scenario not reached: every pass and check outcome");
    if (test_name == "scrub_hold" && n_hold_cycles == 0) fail("scenario not reached: hold");
    if (test_name == "scrub_off" && (n_offs < 12 || n_offer_at_block == 0))
      fail("scenario not reached: a scrub pass waiting when the pick was blocked for OFF");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 6000000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED (cycle watchdog at %0d cycles)", limit);
    $finish;
  end

endmodule
