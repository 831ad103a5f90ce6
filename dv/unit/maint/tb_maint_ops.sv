// =============================================================================
// tb_maint_ops.sv : sweep, operations, drain and flush of blr_maint
// =============================================================================

`include "blr_assert.svh"

module tb_maint_ops;

  import blr_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned PassLatency = 5;
  localparam int unsigned IdleLag = 3;
  localparam int unsigned MaintIdBase = 112;
  localparam int unsigned SfWays = 16;
  localparam int unsigned GroupWays = WAYS / WAY_GROUPS;

  // Cycles allowed from the moment a job has nothing left to do to its done
  // flag. The flush waits three more cycles for the tracker table's flag.
  localparam int unsigned DoneSlack = 8;
  localparam int unsigned FlushSlack = 14;
  localparam int unsigned StopSlack = 4;

  // Operation 4 waits for the BIs live at its walk's end, then the WBB
  // entries, then the write trackers, each one lifetime at most. The slack
  // covers the settle delay, the steps and the launch waits of the model.
  localparam int unsigned Op4Slack = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  `include "tb_maint_dut.svh"

  // ===========================================================================
  // Port rules
  // ===========================================================================
  `BLR_ASSERT(DrainDoneOnlyRequested, drain_done |-> drain_req, clk, rst_n)
  `BLR_ASSERT(FlushDoneOnlyRequested, flush_done |-> flush_req, clk, rst_n)
  `BLR_ASSERT(SwBusyIsBusy, sw_busy |-> maint_busy, clk, rst_n)
  `BLR_ASSERT(NoScrubPass, !(maint_pick_valid && maint_pick.kind == PASS_SCRUB), clk, rst_n)
  `BLR_ASSERT(NoRepair, !repair_valid && !scrub_err.valid, clk, rst_n)

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef enum int {
    EXP_IDLE,
    EXP_SWEEP,
    EXP_OP,
    EXP_DRAIN,
    EXP_FLUSH
  } expect_e;

  typedef struct {
    int    due;
    pick_t pick;
  } flight_t;

  // A BI is live after its create cycle up to its retire cycle
  typedef struct {
    int home;
    int create;
    int retire;
    bit own;
  } bi_t;

  // A write-back holds its WBB entry from the reservation until free_at, and
  // its write tracker after the launch until the cycle after its B response
  typedef struct {
    int entry;
    int ready;
    int launch;
    int tracker;
    int b_cycle;
    int free_at;
    bit own;
  } write_t;

  string                    test_name;
  int unsigned              seed;
  int                       cycle;
  int                       errors;

  // Tag and SF arrays of the modelled tag pipeline
  bit                       valid            [   SETS] [WAYS];
  bit                       dirty            [   SETS] [WAYS];
  int                       part             [   SETS] [WAYS];
  tag_t                     tags             [   SETS] [WAYS];
  int                       busy_until       [   SETS] [WAYS];
  logic        [SfWays-1:0] sf               [   SETS];

  // Tracker table: BIs, other work, and its lagging idle flag
  bi_t                      bis              [      $];
  bit                       tracker_work;
  bit                       idle_hist        [IdleLag];

  // Memory port: write-backs from reservation to B response
  write_t                   writes           [      $];
  int                       wbb_free_at      [WBB_ENTRIES];
  int                       wr_free_at       [AXI_WR_TRK];

  // Background traffic that never lets the slice go idle
  bit                       background;
  int                       op4_walked;
  int                       op4_deadline;

  // Pick and pipeline
  flight_t                  flights          [      $];
  bit                       held_prev;
  pick_t                    held_pick;

  // The job that should run, from the stimulus and the specification
  expect_e                  exp_job;
  maint_sel_e               exp_sel;
  tag_t                     exp_arg;
  int                       exp_first;
  int                       exp_last;
  int                       job_start;
  bit                       init_queued;
  int                       visits           [   SETS];
  int                       init_count       [   SETS];
  int                       quiet;
  bit                       late_flagged;

  // Stop of a drain or flush
  bit                       stopping;
  bit                       stop_offer_valid;
  pick_t                    stop_offer;
  int                       stop_takes;
  int                       stop_quiet;

  // Previous cycle's outputs and requests
  bit                       init_done_prev;
  bit                       init_req_prev;
  bit                       drain_req_prev;
  bit                       flush_req_prev;
  bit                       drain_done_prev;
  bit                       flush_done_prev;
  bit                       maint_done_prev;
  bit                       done_prev_cycle;

  // Knobs
  int                       p_ready;
  int                       p_replay;
  int                       p_short;
  int                       p_foreign;
  int                       p_work_on;
  int                       p_work_off;
  int                       p_alloc;
  int                       bi_life_max;
  int                       write_life_max;
  int                       p_launch;

  // Statistics
  int n_picks, n_replays, n_cleaned, n_short, n_busy_left, n_bis, n_foreign, n_multi;
  int last_init_pick, sweep_lag_min, sweep_lag_max;
  int n_sweeps, n_ops, n_drains, n_flushes, n_stops, n_dropped, n_allocs, n_ops_by[5];
  int n_flush_waits;
  int n_busy_slice, n_bg_cycles;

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

  function automatic logic [HOME_ID_W-1:0] sel_id(maint_sel_e sel);
    return HOME_ID_W'(MaintIdBase + int'(sel));
  endfunction

  function automatic bit selected(int s, int w, maint_sel_e sel, tag_t arg);
    if (!valid[s][w]) return 0;
    case (sel)
      MSEL_LINE:   return tags[s][w] == arg;
      MSEL_WAY:    return w == int'(arg[WAY_W-1:0]);
      MSEL_PART:   return part[s][w] == int'(arg[PART_W-1:0]);
      MSEL_ALL:    return 1;
      MSEL_GROUPS: return arg[w/GroupWays];
      default:     return 0;
    endcase
  endfunction

  function automatic bit set_clean(int s, maint_sel_e sel, tag_t arg);
    for (int w = 0; w < WAYS; w++) if (selected(s, w, sel, arg)) return 0;
    if (sel == MSEL_ALL && sf[s] != '0) return 0;
    return 1;
  endfunction

  // Every set of the job visited, and nothing it selects left
  function automatic bit job_complete();
    if (exp_job == EXP_SWEEP) begin
      foreach (init_count[s]) if (init_count[s] != 1) return 0;
      return 1;
    end
    for (int s = exp_first; s <= exp_last; s++)
    if (visits[s] == 0 || !set_clean(s, exp_sel, exp_arg)) return 0;
    return 1;
  endfunction

  function automatic int lines_left();
    int n = 0;
    for (int s = exp_first; s <= exp_last; s++)
    for (int w = 0; w < WAYS; w++) if (selected(s, w, exp_sel, exp_arg)) n++;
    return n;
  endfunction

  function automatic int bis_live(bit own_only);
    int n = 0;
    foreach (bis[i]) if (bis[i].retire >= cycle && (bis[i].own || !own_only)) n++;
    return n;
  endfunction

  // Write-backs of the job without their B response
  function automatic int writes_live();
    int n = 0;
    foreach (writes[i]) if (writes[i].own && (writes[i].b_cycle < 0 || writes[i].b_cycle >= cycle)) n++;
    return n;
  endfunction

  function automatic bit is_op4();
    return exp_job == EXP_OP && exp_sel == MSEL_ALL;
  endfunction

  // Resources free in this cycle. An entry or tracker is handed out again
  // only after one cycle in which it reads free.
  function automatic int free_entry();
    int list[$];
    foreach (wbb_free_at[e]) if (wbb_free_at[e] < cycle) list.push_back(e);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size() - 1)];
  endfunction

  function automatic int free_tracker();
    int list[$];
    foreach (wr_free_at[t]) if (wr_free_at[t] < cycle) list.push_back(t);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size() - 1)];
  endfunction

  function automatic int free_home();
    bit used[HOME_IDS];
    int list[$];
    foreach (bis[i]) if (bis[i].retire + 1 >= cycle) used[bis[i].home] = 1;
    for (int h = 0; h < HOME_IDS; h++) if (!used[h]) list.push_back(h);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size() - 1)];
  endfunction

  // The entry is allocated from the pass's P5, so it reads busy at once
  function automatic void reserve(int entry, int ready, bit own);
    write_t w;
    w.entry   = entry;
    w.ready   = ready;
    w.launch  = -1;
    w.tracker = -1;
    w.b_cycle = -1;
    w.free_at = 1 << 30;
    w.own     = own;
    wbb_free_at[entry] = 1 << 30;
    writes.push_back(w);
  endfunction

  function automatic void create_bi(int home, int life, bit own);
    bi_t b;
    b.home   = home;
    b.create = cycle;
    b.retire = cycle + life;
    b.own    = own;
    bis.push_back(b);
  endfunction

  // A dirty line cleaned by a pass goes to memory through a WBB entry, whose
  // data comes from the bank a few cycles later. Returns 0 with no entry.
  function automatic bit write_back(int s, int w);
    int e;
    if (!dirty[s][w]) return 1;
    e = free_entry();
    if (e < 0) return 0;
    reserve(e, cycle + $urandom_range(2, 12), is_op4() || exp_job == EXP_FLUSH);
    return 1;
  endfunction

  // Launches, B responses and frees of the memory port model
  function automatic void memory_step();
    for (int i = writes.size() - 1; i >= 0; i--) begin
      if (writes[i].launch < 0 && writes[i].ready <= cycle && pct(p_launch)) begin
        int t;
        t = free_tracker();
        if (t >= 0) begin
          writes[i].launch  = cycle;
          writes[i].tracker = t;
          writes[i].b_cycle = cycle + $urandom_range(1, write_life_max);
          writes[i].free_at = cycle + $urandom_range(3, 6);
          wbb_free_at[writes[i].entry] = writes[i].free_at;
          wr_free_at[t] = writes[i].b_cycle + 2;
        end
      end
      if (writes[i].launch >= 0 && writes[i].free_at < cycle && writes[i].b_cycle + 2 < cycle)
        writes.delete(i);
    end
    for (int i = bis.size() - 1; i >= 0; i--) if (bis[i].retire + 2 < cycle) bis.delete(i);
  endfunction

  // Two background BIs and two background write-backs at least, each with a
  // random life, so the tracker table and the memory port are never idle
  function automatic void background_step();
    int n_bi, n_wr;
    n_bi = 0;
    n_wr = 0;
    foreach (bis[i]) if (!bis[i].own && bis[i].retire >= cycle) n_bi++;
    foreach (writes[i]) if (!writes[i].own && writes[i].free_at >= cycle) n_wr++;
    if (n_bi < 2 || (n_bi < 8 && pct(10))) begin
      int h;
      h = free_home();
      if (h >= 0) create_bi(h, $urandom_range(20, bi_life_max), 0);
    end
    if (n_wr < 2 || (n_wr < 6 && pct(10))) begin
      int e;
      e = free_entry();
      if (e >= 0) reserve(e, cycle + $urandom_range(1, 20), 0);
    end
  endfunction

  // Ports of the tracker table and the memory port, from the model
  function automatic void drive_live();
    bi_live  = '0;
    wbb_free = '1;
    wr_live  = '0;
    foreach (bis[i]) if (bis[i].create < cycle && bis[i].retire >= cycle) bi_live[bis[i].home] = 1'b1;
    foreach (wbb_free_at[e]) if (wbb_free_at[e] > cycle) wbb_free[e] = 1'b0;
    foreach (writes[i])
    if (writes[i].launch >= 0 && writes[i].launch < cycle && writes[i].b_cycle + 1 >= cycle)
      wr_live[writes[i].tracker] = 1'b1;
  endfunction

  function automatic void start_job(expect_e job, maint_sel_e sel, tag_t arg, int first, int last);
    exp_job      = job;
    exp_sel      = sel;
    exp_arg      = arg;
    exp_first    = first;
    exp_last     = last;
    job_start    = cycle;
    op4_walked   = -1;
    quiet        = 0;
    late_flagged = 0;
    foreach (visits[s]) visits[s] = 0;
    if (job == EXP_SWEEP) foreach (init_count[s]) init_count[s] = 0;
  endfunction

  function automatic void end_job();
    exp_job = EXP_IDLE;
    if (init_queued) begin
      init_queued = 0;
      start_job(EXP_SWEEP, MSEL_INIT, '0, 0, SETS - 1);
    end
  endfunction

  // Random lines, dirty flags, partitions, busy ways and SF entries
  function automatic void fill(int density, int p_busy);
    foreach (valid[s, w]) begin
      valid[s][w]      = pct(density);
      dirty[s][w]      = valid[s][w] && pct(50);
      part[s][w]       = $urandom_range(3);
      tags[s][w]       = tag_t'({$urandom_range(4095), 4'(w)});
      busy_until[s][w] = pct(p_busy) ? cycle + $urandom_range(1, 120) : 0;
    end
    foreach (sf[s]) for (int e = 0; e < SfWays; e++) sf[s][e] = pct(density);
  endfunction

  // ===========================================================================
  // Pass results, as the tag pipeline gives them five cycles after the pick
  // ===========================================================================
  function automatic pass_result_t give_result(pick_t pick);
    pass_result_t r;
    maint_sel_e sel;
    tag_t arg;
    int s, taken, wbb_free, home, entry, life;
    bit left, multi, data;
    r       = '0;
    r.valid = 1'b1;
    r.id    = pick.id;
    sel     = maint_sel_e'(int'(pick.id) - MaintIdBase);
    s       = int'(set_of(pick.addr));
    arg     = tag_of(pick.addr);

    // Killed by the same-set check
    if (pct(p_replay)) begin
      r.replay   = 1'b1;
      r.revisit  = 1'b1;
      r.wake_res = RES_SET_BUSY;
      n_replays++;
      return r;
    end
    visits[s]++;

    if (sel == MSEL_INIT) begin
      for (int w = 0; w < WAYS; w++) begin
        valid[s][w] = 0;
        dirty[s][w] = 0;
      end
      sf[s] = '0;
      init_count[s]++;
      if (init_count[s] > 1) fail($sformatf("set %0d initialized twice in one sweep", s));
      return r;
    end

    // The lowest selected way that is not busy; a dirty line stays when the
    // bank queue or the WBB is short. Half of the drain passes instead take
    // every clean line and as many dirty lines as WBB entries are free.
    multi = (sel == MSEL_GROUPS) && pct(50);
    wbb_free = pct(p_short) ? 0 : $urandom_range(1, 4);
    taken = -1;
    left = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (!selected(s, w, sel, arg)) continue;
      if (busy_until[s][w] > cycle) begin
        left = 1;
        n_busy_left++;
      end else if (multi) begin
        if (dirty[s][w] && wbb_free == 0) begin
          left = 1;
          n_short++;
        end else if (!write_back(s, w)) begin
          left = 1;
          n_short++;
        end else begin
          if (dirty[s][w]) wbb_free--;
          valid[s][w] = 0;
          dirty[s][w] = 0;
          r.llc_hit   = 1'b1;
          if (taken < 0) r.way = way_t'(w);
          taken = w;
          n_cleaned++;
          n_multi++;
        end
      end else if (taken < 0) begin
        taken = w;
        if ((dirty[s][w] && pct(p_short)) || !write_back(s, w)) begin
          left = 1;
          n_short++;
        end else begin
          valid[s][w] = 0;
          dirty[s][w] = 0;
          r.llc_hit   = 1'b1;
          r.way       = way_t'(w);
          n_cleaned++;
        end
      end else begin
        left = 1;
      end
    end

    // The lowest SF entry is back-invalidated when a BI entry is free
    if (sel == MSEL_ALL && sf[s] != '0) begin
      int e;
      e = 0;
      while (!sf[s][e]) e++;
      home  = free_home();
      data  = pct(50);
      entry = data ? free_entry() : 0;
      if (pct(p_short) || home < 0 || entry < 0) begin
        n_short++;
      end else begin
        sf[s][e]   = 1'b0;
        r.bi_alloc = 1'b1;
        life       = $urandom_range(1, bi_life_max);
        create_bi(home, life, 1);

        // Dirty data from the cluster reaches the WBB entry reserved by the
        // pass. The BI retires a cycle after the copy, two cycles before
        // the data is written.
        if (data) reserve(entry, cycle + life + 2, 1);
        n_bis++;
      end
      if (sf[s] != '0) left = 1;
    end

    r.revisit = left;
    return r;
  endfunction

  // Results of tracker passes, which the engine must ignore
  function automatic pass_result_t foreign_result();
    pass_result_t r;
    r       = pass_result_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    r.valid = 1'b1;
    r.id    = HOME_ID_W'($urandom_range(MaintIdBase - 1));
    n_foreign++;
    return r;
  endfunction

  // ===========================================================================
  // Checks of each pass taken
  // ===========================================================================
  function automatic void check_pick(pick_t p);
    int   s;
    tag_t arg;
    s   = int'(set_of(p.addr));
    arg = tag_of(p.addr);
    n_picks++;

    if (stopping) begin
      if (stop_takes > 0 || !stop_offer_valid || p != stop_offer)
        fail("pass taken after its drain or flush was stopped");
      stop_takes++;
      return;
    end

    case (exp_job)
      EXP_IDLE: begin
        fail($sformatf("pass %p taken with no job running", p));
      end
      EXP_SWEEP: begin
        if (p.kind != PASS_INIT || p.id != sel_id(MSEL_INIT) || arg != '0)
          fail($sformatf(
               "sweep pass %p is not PASS_INIT with ID %0d and tag 0", p, sel_id(MSEL_INIT)));
      end
      default: begin
        if (p.kind != PASS_MAINT || p.id != sel_id(exp_sel))
          fail($sformatf("pass %s ID %0d, expected ID %0d", p.kind.name(), p.id, sel_id(exp_sel)));
        if (arg != exp_arg) fail($sformatf("pass tag field %h, expected %h", arg, exp_arg));
        if (s < exp_first || s > exp_last)
          fail($sformatf("pass to set %0d outside sets %0d to %0d", s, exp_first, exp_last));
      end
    endcase
  endfunction

  // ===========================================================================
  // Per-cycle drive and check
  // ===========================================================================
  task automatic step();
    bit take, done_event, offered, in_flight;

    // Tracker table and memory port
    memory_step();
    if (background) background_step();
    if (!tracker_work && pct(p_work_on)) tracker_work = 1;
    else if (tracker_work && pct(p_work_off)) tracker_work = 0;

    // Result due now, else now and then a tracker's
    pass_result = '0;
    if (flights.size() > 0 && flights[0].due == cycle) begin
      flight_t f;
      f = flights.pop_front();
      pass_result = give_result(f.pick);
    end else if (pct(p_foreign)) begin
      pass_result = foreign_result();
    end

    tracker_idle = idle_hist[IdleLag-1];
    for (int i = IdleLag - 1; i > 0; i--) idle_hist[i] = idle_hist[i-1];
    idle_hist[0] = bis_live(0) == 0 && !tracker_work;
    drive_live();
    if (background) begin
      n_bg_cycles++;
      if (bi_live != '0 && wbb_free != '1 && wr_live != '0) n_busy_slice++;
    end

    maint_pick_ready = pct(p_ready);

    // Requests and commands of this cycle
    if (init_req) begin
      init_queued = 1;
      foreach (init_count[s]) init_count[s] = 0;
      if (exp_job == EXP_IDLE) end_job();
    end
    if (drain_req && !drain_req_prev) begin
      if (exp_job != EXP_IDLE) fail("testbench raised a drain while a job runs");
      start_job(EXP_DRAIN, MSEL_GROUPS, tag_t'(drain_groups), 0, SETS - 1);
    end
    if (flush_req && !flush_req_prev) begin
      if (exp_job != EXP_IDLE) fail("testbench raised a flush while a job runs");
      start_job(EXP_FLUSH, MSEL_ALL, '0, 0, SETS - 1);
    end
    if (maint_start && maint_op != MAINT_NONE) begin
      if (exp_job == EXP_IDLE && !init_queued && !flush_req && !(drain_req && !drain_done_prev))
      begin
        n_ops++;
        n_ops_by[int'(maint_op)]++;
        unique case (maint_op)
          MAINT_ADDR:
          start_job(EXP_OP, MSEL_LINE, tag_of(maint_addr), int'(set_of(maint_addr)), int'(set_of(
                    maint_addr)));
          MAINT_SET_WAY:
          start_job(EXP_OP, MSEL_WAY, tag_t'(maint_way), int'(maint_set), int'(maint_set));
          MAINT_PART: start_job(EXP_OP, MSEL_PART, tag_t'(maint_part), 0, SETS - 1);
          default: start_job(EXP_OP, MSEL_ALL, '0, 0, SETS - 1);
        endcase
      end else begin
        n_dropped++;
      end
    end

    #1;

    // Stop
    if (((exp_job == EXP_DRAIN && !drain_req) || (exp_job == EXP_FLUSH && !flush_req)) &&
        !stopping) begin
      stopping         = 1;
      stop_offer_valid = maint_pick_valid;
      stop_offer       = maint_pick;
      stop_takes       = 0;
      stop_quiet       = 0;
      n_stops++;
    end

    // Pass offered and taken
    if (held_prev && !(maint_pick_valid && maint_pick == held_pick))
      fail("offered pass withdrawn or changed before the pick took it");
    take = maint_pick_valid && maint_pick_ready;
    if (maint_pick_valid && init_done && maint_pick.kind == PASS_INIT)
      fail("initialization pass offered while init_done is high");
    if (take) begin
      flight_t f;
      f.due  = cycle + PassLatency;
      f.pick = maint_pick;
      flights.push_back(f);
      check_pick(maint_pick);
      if (maint_pick.kind == PASS_INIT) last_init_pick = cycle;
    end
    held_prev = maint_pick_valid && !maint_pick_ready;
    held_pick = maint_pick;
    offered = maint_pick_valid;
    in_flight = flights.size() != 0;

    // Sweep
    done_event = 0;
    if (init_req_prev && init_done) fail("init_done still high the cycle after init_req");
    if (init_done && !init_done_prev) begin
      n_sweeps++;
      if (cycle - last_init_pick < sweep_lag_min) sweep_lag_min = cycle - last_init_pick;
      if (cycle - last_init_pick > sweep_lag_max) sweep_lag_max = cycle - last_init_pick;
      if (exp_job != EXP_SWEEP) fail("init_done rose with no sweep running");
      else if (!job_complete()) fail("init_done rose before every set was initialized once");
      else if (in_flight) fail("init_done rose with a sweep pass in flight");
      end_job();
      done_event = 1;
    end
    if (!init_done && init_done_prev && !init_req_prev) fail("init_done fell with no init_req");

    // Software operation
    if (maint_done) begin
      if (maint_done_prev) fail("maint_done longer than one cycle");
      if (exp_job != EXP_OP) begin
        fail("maint_done with no operation running");
      end else begin
        if (!job_complete())
          fail($sformatf(
               "operation done with %0d selected lines left or sets not visited", lines_left()));
        if (in_flight) fail("operation done with a pass in flight");
        if (exp_sel == MSEL_ALL && bis_live(1) != 0)
          fail($sformatf("operation 4 done with %0d of its BIs live", bis_live(1)));
        if (exp_sel == MSEL_ALL && writes_live() != 0)
          fail($sformatf("operation 4 done with %0d write-backs before their B response",
                         writes_live()));
        end_job();
      end
      done_event = 1;
    end

    // Drain
    if (drain_done && !drain_req) fail("drain_done high with no drain requested");
    if (drain_done && !drain_done_prev) begin
      n_drains++;
      if (exp_job != EXP_DRAIN || stopping) begin
        fail("drain_done rose with no drain running");
      end else begin
        if (!job_complete())
          fail($sformatf(
               "drain done with %0d lines left in its groups or sets not visited", lines_left()));
        if (in_flight) fail("drain done with a pass in flight");
        end_job();
      end
      done_event = 1;
    end
    if (drain_done_prev && drain_req && drain_req_prev && !drain_done)
      fail("drain_done dropped while the drain is requested");

    // Flush
    if (flush_done && !flush_req) fail("flush_done high with no flush requested");
    if (flush_done && !flush_done_prev) begin
      n_flushes++;
      if (exp_job != EXP_FLUSH || stopping) begin
        fail("flush_done rose with no flush running");
      end else begin
        if (!job_complete())
          fail($sformatf(
               "flush done with %0d lines left, SF entries left or sets not visited", lines_left()
               ));
        if (bis_live(0) != 0) fail($sformatf("flush done with %0d BIs live", bis_live(0)));
        if (in_flight) fail("flush done with a pass in flight");
        end_job();
      end
      done_event = 1;
    end
    if (flush_done_prev && flush_req && flush_req_prev && !flush_done)
      fail("flush_done dropped while the flush is requested");

    // A stopped job ends once its last pass is back
    if (stopping) begin
      if (done_event) fail("done flag raised by a stopped drain or flush");
      if (!offered && !in_flight) stop_quiet++;
      else stop_quiet = 0;
      if (!maint_busy && !done_prev_cycle) begin
        stopping = 0;
        exp_job  = EXP_IDLE;
        if (init_queued) end_job();
      end else if (stop_quiet > int'(StopSlack)) begin
        fail("stopped drain or flush still busy after its last pass");
        stop_quiet = -1000000;
      end
    end

    // A job with nothing left must end. Operation 4 must end within the
    // lives of the BIs and writes that were live when its walk ended.
    if (is_op4() && !offered && !in_flight && job_complete()) begin
      if (bis_live(1) != 0 || writes_live() != 0) n_flush_waits++;
      if (op4_walked < 0) begin
        op4_walked   = cycle;
        op4_deadline = cycle + Op4Slack + 2 * (bi_life_max + write_life_max);
      end
      if (!late_flagged && cycle > op4_deadline) begin
        late_flagged = 1;
        fail($sformatf("operation 4 still running %0d cycles after its walk ended",
                       cycle - op4_walked));
      end
    end
    if (exp_job != EXP_IDLE && !is_op4() && !stopping && !offered && !in_flight &&
        job_complete() && (exp_job != EXP_FLUSH || (bis_live(0) == 0 && !tracker_work)))
      quiet++;
    else quiet = 0;
    if (!late_flagged && quiet > int'(exp_job == EXP_FLUSH ? FlushSlack : DoneSlack)) begin
      late_flagged = 1;
      case (exp_job)
        EXP_SWEEP: fail("every set initialized but init_done is still low");
        EXP_OP:    fail("operation has nothing left but no maint_done");
        EXP_DRAIN: fail("drain groups clean but no drain_done");
        default:   fail("every set clean and the tracker table idle but no flush_done");
      endcase
    end

    // Busy flags
    if (!done_event && !stopping) begin
      bit want_busy;
      want_busy = exp_job inside {EXP_OP, EXP_DRAIN, EXP_FLUSH};
      if (maint_busy && !want_busy) fail("maint_busy high with no operation, drain or flush");
      if (!maint_busy && want_busy && cycle - job_start >= 2)
        fail($sformatf("maint_busy low %0d cycles into a job", cycle - job_start));
      if (sw_busy != (exp_job == EXP_OP) && (sw_busy || cycle - job_start >= 2))
        fail($sformatf("sw_busy %0d while the expected job is %s", sw_busy, exp_job.name()));
    end

    init_done_prev  = init_done;
    init_req_prev   = init_req;
    drain_req_prev  = drain_req;
    flush_req_prev  = flush_req;
    drain_done_prev = drain_done;
    flush_done_prev = flush_done;
    maint_done_prev = maint_done;
    done_prev_cycle = done_event;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      step();
      cycle++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Inputs change just after the rising edge, so each step sees them settled.
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic run_cycles(int n);
    repeat (n) next_cycle();
  endtask

  task automatic wait_idle(int limit, string what);
    int start;
    start = cycle;
    while ((exp_job != EXP_IDLE || stopping) && cycle - start < limit) next_cycle();
    if (exp_job != EXP_IDLE || stopping) begin
      fail($sformatf("%s did not end within %0d cycles", what, limit));
      exp_job  = EXP_IDLE;
      stopping = 0;
    end
    next_cycle();
  endtask

  task automatic pulse_init();
    init_req = 1'b1;
    next_cycle();
    init_req = 1'b0;
  endtask

  task automatic command(maint_op_e op, line_addr_t addr, set_t set, way_t way, int partition);
    maint_op    = op;
    maint_addr  = addr;
    maint_set   = set;
    maint_way   = way;
    maint_part  = PART_W'(partition);
    maint_start = 1'b1;
    next_cycle();
    maint_start = 1'b0;
    maint_op    = MAINT_NONE;
  endtask

  // A command that must be dropped, sent while a long walk is under way
  task automatic stray_command();
    int dropped;
    dropped = n_dropped;
    command(maint_op_e'($urandom_range(1, 4)), line_addr_t'({$urandom(), $urandom()}),
            set_t'($urandom()), way_t'($urandom()), $urandom_range(3));
    if (n_dropped != dropped + 1) fail("testbench sent a stray command that would be accepted");
  endtask

  task automatic random_op();
    int s, w, op;
    op = $urandom_range(1, 4);
    s  = $urandom_range(SETS - 1);
    w  = $urandom_range(WAYS - 1);
    unique case (op)
      1: begin
        // A resident line most of the time, else any address
        line_addr_t addr;
        if (pct(75)) begin
          for (int i = 0; i < 64 && !valid[s][w]; i++) begin
            s = $urandom_range(SETS - 1);
            w = $urandom_range(WAYS - 1);
          end
          addr = addr_of(tags[s][w], set_t'(s));
        end else begin
          addr = line_addr_t'({$urandom(), $urandom()});
        end
        command(MAINT_ADDR, addr, '0, '0, 0);
      end
      2: command(MAINT_SET_WAY, '0, set_t'(s), way_t'(w), 0);
      3: begin
        command(MAINT_PART, '0, '0, '0, $urandom_range(3));
        if (pct(40)) begin
          run_cycles($urandom_range(3, 40));
          stray_command();
        end
      end
      default: begin
        command(MAINT_FLUSH, '0, '0, '0, 0);
        if (pct(40)) begin
          run_cycles($urandom_range(3, 40));
          stray_command();
        end
      end
    endcase
  endtask

  // Requests keep allocating in the ways that do not drain
  task automatic drain_traffic(int cycles, logic [WAY_GROUPS-1:0] groups);
    repeat (cycles) begin
      if (pct(p_alloc)) begin
        int s, w;
        s = $urandom_range(SETS - 1);
        w = $urandom_range(WAYS - 1);
        if (!groups[w/GroupWays] && !valid[s][w]) begin
          valid[s][w] = 1;
          dirty[s][w] = pct(50);
          n_allocs++;
        end
      end
      next_cycle();
    end
  endtask

  task automatic drain_round(bit stop_early);
    logic [WAY_GROUPS-1:0] groups;
    int start;
    groups = WAY_GROUPS'($urandom_range(1, (1 << WAY_GROUPS) - 1));
    fill($urandom_range(5, 60), 4);
    drain_groups = groups;
    drain_req    = 1'b1;
    next_cycle();
    start = cycle;
    if (pct(50)) begin
      drain_traffic($urandom_range(2, 40), groups);
      stray_command();
    end
    if (stop_early) begin
      drain_traffic($urandom_range(2, 150), groups);
      drain_req = 1'b0;
      wait_idle(200, "stopped drain");
      return;
    end
    while ((!drain_done || exp_job == EXP_DRAIN) && cycle - start < 20 * SETS)
      drain_traffic(1, groups);
    if (!drain_done) fail("drain not done within its limit");

    // Held while requested; an operation meanwhile runs
    drain_traffic($urandom_range(1, 30), groups);
    if (pct(40)) begin
      random_op();
      wait_idle(40 * SETS, "operation during WAYS_REDUCED");
      if (!drain_done) fail("drain_done dropped by an operation");
    end
    drain_req = 1'b0;
    next_cycle();
    drain_groups = '0;
    run_cycles($urandom_range(1, 10));
  endtask

  task automatic flush_round(bit stop_early);
    int start;
    fill($urandom_range(5, 50), 4);
    p_work_on  = 5;
    p_work_off = 15;
    flush_req  = 1'b1;
    next_cycle();
    start = cycle;
    if (pct(50)) begin
      run_cycles($urandom_range(2, 40));
      stray_command();
    end
    if (stop_early) begin
      run_cycles($urandom_range(2, 150));
      flush_req = 1'b0;
      wait_idle(200, "stopped flush");
      p_work_on = 0;
      tracker_work = 0;
      return;
    end
    while ((!flush_done || exp_job == EXP_FLUSH) && cycle - start < 40 * SETS) next_cycle();
    if (!flush_done) fail("flush not done within its limit");
    run_cycles($urandom_range(1, 40));
    flush_req = 1'b0;
    p_work_on = 0;
    tracker_work = 0;
    run_cycles($urandom_range(1, 10));
  endtask

  function automatic void default_knobs();
    p_ready     = 70;
    p_replay    = 5;
    p_short     = 20;
    p_foreign   = 20;
    p_work_on   = 0;
    p_work_off  = 20;
    p_alloc     = 30;
    bi_life_max = 40;
    write_life_max = 40;
    p_launch    = 70;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ops_sweep";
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
    background       = 0;
    op4_walked       = -1;
    foreach (wbb_free_at[e]) wbb_free_at[e] = -10;
    foreach (wr_free_at[t]) wr_free_at[t] = -10;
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
    scrub_en         = 1'b0;
    scrub_interval   = '0;
    scrub_hold       = 1'b0;
    scrub_line       = '0;
    scrub_check      = '0;
    repair_ready     = 1'b1;
    tracker_work     = 0;
    foreach (idle_hist[i]) idle_hist[i] = 1;
    held_prev       = 0;
    stopping        = 0;
    init_queued     = 0;
    init_done_prev  = 0;
    init_req_prev   = 0;
    drain_req_prev  = 0;
    flush_req_prev  = 0;
    drain_done_prev = 0;
    flush_done_prev = 0;
    maint_done_prev = 0;
    done_prev_cycle = 0;
    foreach (n_ops_by[i]) n_ops_by[i] = 0;
    last_init_pick = 0;
    sweep_lag_min  = 1 << 30;
    sweep_lag_max  = 0;
    default_knobs();
    fill(30, 0);
    start_job(EXP_SWEEP, MSEL_INIT, '0, 0, SETS - 1);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The sweep after reset, with a command arriving during it
    run_cycles($urandom_range(5, 60));
    stray_command();
    wait_idle(20 * SETS, "sweep after reset");

    case (test_name)
      // Reruns at full rate and under back-pressure, one behind an operation
      "ops_sweep": begin
        run_cycles(300);
        p_ready  = 100;
        p_replay = 0;
        pulse_init();
        run_cycles(2);
        if (init_done) fail("init_done high during the sweep");
        wait_idle(SETS + 16, "full-rate sweep");
        run_cycles(300);
        default_knobs();
        fill(30, 10);
        pulse_init();
        run_cycles($urandom_range(10, 60));
        stray_command();
        wait_idle(20 * SETS, "sweep under back-pressure");
        fill(30, 10);
        command(MAINT_FLUSH, '0, '0, '0, 0);
        run_cycles($urandom_range(10, 100));
        pulse_init();
        wait_idle(40 * SETS, "operation with a sweep queued behind it");
        wait_idle(20 * SETS, "sweep after an operation");
        run_cycles(300);
      end

      // Operations 1 to 4 over random contents, with stray commands
      "ops_sw": begin
        for (int i = 0; i < 40; i++) begin
          fill($urandom_range(5, 60), 8);
          random_op();
          wait_idle(40 * SETS, "operation");
          run_cycles($urandom_range(0, 5));
        end
        foreach (n_ops_by[op])
        if (op != 0 && n_ops_by[op] == 0) fail($sformatf("operation %0d never ran", op));
      end

      // Drains of random groups, stopped now and then
      "ops_drain": begin
        for (int i = 0; i < 12; i++) drain_round(i % 4 == 3);
      end

      // Flushes for OFF with BIs and tracker work, one stopped and rerun
      "ops_flush": begin
        for (int i = 0; i < 8; i++) begin
          if (i == 2 || i == 5) flush_round(1);
          flush_round(0);
        end
      end

      // Operation 4 with long-lived BIs, slow write-backs and other tracker
      // work, which must all be over before maint_done
      "ops_full_flush": begin
        bi_life_max    = 300;
        write_life_max = 400;
        for (int i = 0; i < 10; i++) begin
          fill($urandom_range(5, 60), 8);
          p_work_on  = (i % 2 == 0) ? 0 : 3;
          p_work_off = 10;
          command(MAINT_FLUSH, '0, '0, '0, 0);
          wait_idle(40 * SETS, "operation 4");
          p_work_on    = 0;
          tracker_work = 0;
          run_cycles($urandom_range(0, 5));
        end
      end

      // Operation 4 while background BIs and write-backs keep the tracker
      // table and the memory port busy throughout
      "ops_full_flush_bg": begin
        bi_life_max    = 300;
        write_life_max = 400;
        background     = 1;
        run_cycles(200);
        n_bg_cycles  = 0;
        n_busy_slice = 0;
        for (int i = 0; i < 6; i++) begin
          fill($urandom_range(5, 60), 8);
          command(MAINT_FLUSH, '0, '0, '0, 0);
          wait_idle(40 * SETS + 2 * (bi_life_max + write_life_max) + Op4Slack, "operation 4");
          run_cycles($urandom_range(0, 20));
        end
        if (n_busy_slice * 100 < n_bg_cycles * 99)
          fail($sformatf("background left a BI, WBB entry or write tracker idle in %0d of %0d cycles",
                         n_bg_cycles - n_busy_slice, n_bg_cycles));
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    run_cycles(50);
    if (exp_job != EXP_IDLE || stopping) fail("a job was still expected at the end");
    if (flights.size() != 0) fail("passes still in flight at the end");

    $display("RESULT %s seed %0d picks %0d replays %0d cleaned %0d short %0d busy_left %0d bis %0d",
             test_name, seed, n_picks, n_replays, n_cleaned, n_short, n_busy_left, n_bis);
    $display("RESULT sweeps %0d ops %0d drains %0d flushes %0d stops %0d dropped %0d allocs %0d",
             n_sweeps, n_ops, n_drains, n_flushes, n_stops, n_dropped, n_allocs);
    $display("RESULT cycles %0d from_last_sweep_pick_to_init_done %0d to %0d", cycle,
             sweep_lag_min, sweep_lag_max);
    $display("RESULT op4_cycles_waiting_for_bis_and_writes %0d", n_flush_waits);
    if (background)
      $display("RESULT background_busy_cycles %0d of %0d", n_busy_slice, n_bg_cycles);
    if (n_sweeps == 0 || n_picks == 0 || n_replays == 0 || n_foreign == 0)
      fail("scenario not reached: a sweep with replays and foreign results");
    if (test_name == "ops_sw" && (n_ops < 40 || n_cleaned == 0 || n_busy_left == 0 || n_short == 0))
      fail("scenario not reached: operations with busy ways and short resources");
    if (test_name == "ops_drain" && (n_drains < 9 || n_stops < 3 || n_allocs == 0 || n_multi == 0))
      fail("scenario not reached: drains, stops and allocations");
    if (test_name == "ops_flush" && (n_flushes < 8 || n_stops < 2 || n_bis == 0))
      fail("scenario not reached: flushes with BIs and stops");
    if (test_name == "ops_full_flush" && (n_ops_by[4] < 10 || n_flush_waits == 0))
      fail("scenario not reached: operation 4 walks that end before their BIs and writes");
    if (test_name == "ops_full_flush_bg" && (n_ops_by[4] < 6 || n_flush_waits == 0))
      fail("scenario not reached: operation 4 under background traffic");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED (cycle watchdog at %0d cycles)", limit);
    $finish;
  end

endmodule
