// =============================================================================
// tb_power_ctrl.sv : power controller and array sleep unit test
// =============================================================================

module tb_power_ctrl;

  import blr_pkg::*;
  import blr_power_pkg::*;

  localparam int unsigned Requests = 600;
  localparam int unsigned AnswerLimit = 3000;
  localparam int unsigned SleepCycles = 40000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned HotRounds = 8;
  localparam int unsigned HotDrainMax = 40;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                        init_done;
  logic                        pmu_req;
  pwr_state_e                  pmu_state;
  logic                        pmu_accept;
  logic                        pmu_deny;
  logic                        pmu_active;
  pwr_state_e                  pwr_state;
  logic       [WAY_GROUPS-1:0] gate_groups;
  logic                        trackers_idle;
  logic                        mem_idle;
  logic                        link_busy;
  logic                        egress_busy;
  logic                        maint_busy;
  logic                        fabric_req;
  logic       [     BANKS-1:0] banks_busy;
  logic                        drain_req;
  logic       [WAY_GROUPS-1:0] drain_groups;
  logic                        drain_done;
  logic                        flush_req;
  logic                        flush_done;
  logic                        init_req;
  logic                        sw_busy;
  logic                        link_run;
  logic                        core_clk_en;
  logic                        pick_block;
  logic       [     BANKS-1:0] settle_block;
  logic       [WAY_GROUPS-1:0] draining_groups;
  logic       [WAY_GROUPS-1:0] gated_groups;
  logic                        array_sleep;
  logic                        array_pgate;

  blr_power_ctrl u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .pmu_req_i        (pmu_req),
      .pmu_state_i      (pmu_state),
      .pmu_accept_o     (pmu_accept),
      .pmu_deny_o       (pmu_deny),
      .pmu_active_o     (pmu_active),
      .pwr_state_o      (pwr_state),
      .gate_groups_i    (gate_groups),
      .trackers_idle_i  (trackers_idle),
      .mem_idle_i       (mem_idle),
      .link_busy_i      (link_busy),
      .egress_busy_i    (egress_busy),
      .maint_busy_i     (maint_busy),
      .fabric_req_i     (fabric_req),
      .banks_busy_i     (banks_busy),
      .drain_req_o      (drain_req),
      .drain_groups_o   (drain_groups),
      .drain_done_i     (drain_done),
      .flush_req_o      (flush_req),
      .flush_done_i     (flush_done),
      .init_req_o       (init_req),
      .sw_busy_i        (sw_busy),
      .link_run_o       (link_run),
      .core_clk_en_o    (core_clk_en),
      .pick_block_o     (pick_block),
      .settle_block_o   (settle_block),
      .draining_groups_o(draining_groups),
      .gated_groups_o   (gated_groups),
      .array_sleep_o    (array_sleep),
      .array_pgate_o    (array_pgate)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================
  pwr_state_e                   model_state;
  pwr_state_e                   model_ret_from;
  logic        [WAY_GROUPS-1:0] model_groups;
  int unsigned                  cycle;
  int unsigned                  errors;
  bit                           in_sequence;
  bit                           hold_status;
  bit                           quiesce_busy;
  bit                           expect_drain;
  bit                           expect_flush;
  bit                           expect_init;
  int unsigned                  link_stopped_cycles;
  int unsigned                  inits_seen;
  int unsigned                  drains_done;
  int unsigned                  flushes_done;
  int unsigned                  flushes_aborted;
  int unsigned                  active_cycles;

  // Outcome counts by transition, for the coverage check at the end
  int unsigned                  accepts             [4][4];
  int unsigned                  denies              [4][4];
  int unsigned                  deny_busy;
  int unsigned                  deny_sw;
  int unsigned                  deny_abort_flush;
  int unsigned                  deny_abort_settle;
  int unsigned                  deny_quiesce;
  int unsigned                  sweep_requests;

  function automatic void fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Slice status model
  // ===========================================================================
  // While the link front is stopped the core takes no new work, so its
  // trackers, memory port and egress stay idle and the banks empty out.
  always @(posedge clk) begin
    if (!rst_n) begin
      trackers_idle <= 1'b1;
      mem_idle      <= 1'b1;
      egress_busy   <= 1'b0;
      maint_busy    <= 1'b0;
      banks_busy    <= '0;
      link_busy     <= 1'b0;
    end else begin
      if (!link_run) begin
        trackers_idle <= !quiesce_busy;
        mem_idle      <= 1'b1;
        egress_busy   <= 1'b0;
        maint_busy    <= 1'b0;
        banks_busy    <= banks_busy & BANKS'($urandom());
        if ($urandom_range(99) < 3) link_busy <= 1'b1;
      end else if (!hold_status) begin
        if ($urandom_range(9) == 0) trackers_idle <= $urandom_range(2) != 0;
        if ($urandom_range(9) == 0) mem_idle <= $urandom_range(2) != 0;
        if ($urandom_range(9) == 0) egress_busy <= $urandom_range(3) == 0;
        if ($urandom_range(19) == 0) maint_busy <= $urandom_range(4) == 0;
        if ($urandom_range(4) == 0) banks_busy <= BANKS'($urandom()) & BANKS'($urandom());
        if ($urandom_range(9) == 0) link_busy <= $urandom_range(3) == 0;
      end
    end
  end

  // Saturating hits: a hot bank never empties while its pick is open, and
  // empties 1 to HotDrainMax cycles after its pick is blocked
  logic        [BANKS-1:0] hot_banks;
  int unsigned             hot_left   [BANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      hot_banks <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (hot_banks[bank]) begin
          if (!settle_block[bank]) begin
            banks_busy[bank] <= 1'b1;
            hot_left[bank]   <= 1 + $urandom_range(HotDrainMax - 1);
          end else if (hot_left[bank] != 0) begin
            banks_busy[bank] <= 1'b1;
            hot_left[bank]   <= hot_left[bank] - 1;
          end else begin
            banks_busy[bank] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Maintenance engine model
  // ===========================================================================
  int unsigned drain_wait;
  int unsigned flush_wait;
  int unsigned sweep_wait;
  bit          sweep_on;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_done <= 1'b0;
      flush_done <= 1'b0;
      drain_wait <= 0;
      flush_wait <= 0;
    end else begin
      // Drain: done after a delay, held while the request stays
      if (!drain_req) begin
        drain_done <= 1'b0;
        drain_wait <= 1 + $urandom_range(150);
      end else if (drain_wait != 0) begin
        drain_wait <= drain_wait - 1;
      end else begin
        if (!drain_done) drains_done++;
        drain_done <= 1'b1;
      end

      // Flush: the same, and dropping the request aborts it
      if (!flush_req) begin
        flush_done <= 1'b0;
        flush_wait <= 1 + $urandom_range(200);
      end else if (flush_wait != 0) begin
        flush_wait <= flush_wait - 1;
      end else begin
        if (!flush_done) flushes_done++;
        flush_done <= 1'b1;
      end
    end
  end

  // Initialization sweep after reset and after each init_req pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      sweep_on   <= 1'b1;
      sweep_wait <= 20 + $urandom_range(40);
    end else if (init_req) begin
      init_done  <= 1'b0;
      sweep_on   <= 1'b1;
      sweep_wait <= 5 + $urandom_range(60);
      inits_seen++;
    end else if (sweep_on) begin
      if (sweep_wait != 0) begin
        sweep_wait <= sweep_wait - 1;
      end else begin
        init_done <= 1'b1;
        sweep_on  <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  logic                  past_resting;
  logic                  past_link_busy;
  logic [     BANKS-1:0] past_banks_busy;
  logic                  past_core_clk_en;
  logic [WAY_GROUPS-1:0] drain_groups_seen;

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      // pmu_active_o follows a queued flit in RETENTION or OFF
      if (pmu_active !== (past_resting && past_link_busy))
        fail($sformatf("pmu_active %b, expected %b", pmu_active, past_resting && past_link_busy));
      if (pmu_active) active_cycles++;

      if (pmu_accept && pmu_deny) fail("accept and deny together");

      // Maintenance requests only where a transition needs them
      if (drain_req && !expect_drain) fail("drain request outside ON to WAYS_REDUCED");
      if (drain_req && drain_groups !== drain_groups_seen)
        fail($sformatf("drain groups %b, sampled %b", drain_groups, drain_groups_seen));
      if (drain_req && draining_groups !== drain_groups) fail("draining groups differ in drain");
      if (!drain_req && draining_groups != '0 && !expect_drain)
        fail("draining groups outside a drain");
      if (flush_req && !expect_flush) fail("flush request outside a transition to OFF");
      if (init_req && !expect_init) fail("initialization request outside OFF to ON");

      // The core clock stops only after the quiesce with empty banks
      if (past_core_clk_en && !core_clk_en) begin
        if (link_stopped_cycles < QUIESCE_CYCLES + 1)
          fail($sformatf("core clock stopped %0d cycles after the link", link_stopped_cycles));
        if (past_banks_busy != '0) fail("core clock stopped with a busy bank");
      end
      if (!core_clk_en && (link_run || !pick_block)) fail("core clock off with the link running");

      link_stopped_cycles = link_run ? 0 : link_stopped_cycles + 1;
    end
  end

  // Inputs as the controller samples them at the next edge
  always @(negedge clk) begin
    past_resting     = (pwr_state == PWR_RETENTION || pwr_state == PWR_OFF);
    past_link_busy   = link_busy;
    past_banks_busy  = banks_busy;
    past_core_clk_en = core_clk_en;
  end

  // ===========================================================================
  // PMU
  // ===========================================================================
  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic check_resting_outputs();
    logic [WAY_GROUPS-1:0] expected_gates;
    if (pwr_state !== model_state)
      fail($sformatf("state %s, expected %s", pwr_state.name(), model_state.name()));
    expected_gates = (model_state == PWR_OFF) ? '1 : (model_state == PWR_ON) ? '0 : model_groups;
    if (gated_groups !== expected_gates)
      fail($sformatf(
           "gated groups %b in %s, expected %b", gated_groups, model_state.name(), expected_gates));
    unique case (model_state)
      PWR_ON, PWR_WAYS_REDUCED: begin
        if (!core_clk_en || !link_run || pick_block || array_sleep || array_pgate)
          fail($sformatf(
               "%s with clock %b link %b block %b sleep %b pgate %b",
               model_state.name(),
               core_clk_en,
               link_run,
               pick_block,
               array_sleep,
               array_pgate
               ));
      end
      PWR_RETENTION: begin
        if (core_clk_en || link_run || !pick_block || !array_sleep || array_pgate)
          fail($sformatf(
               "RETENTION with clock %b link %b block %b sleep %b pgate %b",
               core_clk_en,
               link_run,
               pick_block,
               array_sleep,
               array_pgate
               ));
      end
      PWR_OFF: begin
        if (core_clk_en || link_run || !pick_block || array_sleep || !array_pgate)
          fail($sformatf(
               "OFF with clock %b link %b block %b sleep %b pgate %b",
               core_clk_en,
               link_run,
               pick_block,
               array_sleep,
               array_pgate
               ));
      end
      default: fail("model state unknown");
    endcase
    if (draining_groups != '0) fail("draining groups at rest");
  endtask

  // One request from the current state, checked against the transition table
  task automatic request(input pwr_state_e target, input bit make_idle, input int unsigned abort);
    bit                           idle;
    bit                           accept_expected;
    bit                           is_deny;
    int unsigned                  waited;
    int unsigned                  flush_cycles;
    int unsigned                  settle_stage;
    int unsigned                  inits_before;
    pwr_state_e                   from;
    logic        [WAY_GROUPS-1:0] groups_at_arrival;

    from         = model_state;
    inits_before = inits_seen;

    // Status at the arrival, held for the decode
    hold_status  = 1'b1;
    if (make_idle && link_run) begin
      trackers_idle = 1'b1;
      mem_idle      = 1'b1;
      link_busy     = 1'b0;
      egress_busy   = 1'b0;
      maint_busy    = 1'b0;
      sw_busy       = 1'b0;
    end else if (link_run) begin
      sw_busy = $urandom_range(2) == 0;
      unique case ($urandom_range(
          4
      ))
        0: trackers_idle = 1'b0;
        1: mem_idle = 1'b0;
        2: link_busy = 1'b1;
        3: egress_busy = 1'b1;
        default: maint_busy = 1'b1;
      endcase
    end
    gate_groups = WAY_GROUPS'($urandom());
    groups_at_arrival = gate_groups;
    idle = trackers_idle && mem_idle && !link_busy && !egress_busy && !maint_busy && !sw_busy;

    // Transition table
    accept_expected = 1'b0;
    if (target == from) begin
      accept_expected = 1'b1;
    end else begin
      unique case (from)
        PWR_ON: begin
          if (target == PWR_WAYS_REDUCED) accept_expected = !sw_busy;
          else accept_expected = idle && abort == 0;
        end
        PWR_WAYS_REDUCED: begin
          if (target == PWR_ON) accept_expected = 1'b1;
          else accept_expected = idle && abort == 0;
        end
        PWR_RETENTION: accept_expected = (target == model_ret_from);
        PWR_OFF:       accept_expected = (target == PWR_ON);
        default:       ;
      endcase
    end

    expect_drain = (from == PWR_ON && target == PWR_WAYS_REDUCED && !sw_busy);
    expect_flush = (from == PWR_ON || from == PWR_WAYS_REDUCED) && target == PWR_OFF && idle;
    expect_init = (from == PWR_OFF && target == PWR_ON);
    drain_groups_seen = groups_at_arrival;

    pmu_state = target;
    pmu_req = 1'b1;
    next_cycle();
    hold_status  = 1'b0;
    sw_busy      = 1'b0;

    // Wait for the answer, with a request from the fabric during the flush
    // or after it when asked for
    waited       = 0;
    flush_cycles = 0;
    settle_stage = 0;
    while (!pmu_accept && !pmu_deny) begin
      if (waited > AnswerLimit) $fatal(1, "no answer to %s from %s", target.name(), from.name());
      fabric_req = 1'b0;
      // PWR_CFG counts only at the arrival
      if ($urandom_range(9) == 0) gate_groups = WAY_GROUPS'($urandom());
      // A tracker taken during the quiesce, as by a scrub repair
      if (abort == 3 && !link_run && core_clk_en && !array_sleep && !array_pgate)
        quiesce_busy = 1'b1;
      if (expect_flush && abort == 1 && flush_req) begin
        flush_cycles++;
        if (flush_cycles == 1) fabric_req = 1'b1;
      end
      // After flush_done the controller waits for empty banks, so one bank
      // is held busy while the request arrives
      if (expect_flush && abort == 2) begin
        if (settle_stage == 0 && flush_req && flush_done) begin
          hold_status   = 1'b1;
          banks_busy[0] = 1'b1;
          settle_stage  = 1;
        end else if (settle_stage == 1) begin
          fabric_req   = 1'b1;
          settle_stage = 2;
        end
      end
      next_cycle();
      waited++;
    end
    fabric_req = 1'b0;
    hold_status = 1'b0;
    quiesce_busy = 1'b0;

    is_deny = pmu_deny;
    if ($test$plusargs("verbose"))
      $display(
          "cycle %0d: %s -> %s %s after %0d cycles (idle %b, abort %0d, groups %b)",
          cycle,
          from.name(),
          target.name(),
          is_deny ? "denied" : "accepted",
          waited,
          idle,
          abort,
          groups_at_arrival
      );
    if (is_deny == accept_expected)
      fail($sformatf(
           "%s to %s: %s, expected %s (idle %b, abort %0d)",
           from.name(),
           target.name(),
           is_deny ? "deny" : "accept",
           accept_expected ? "accept" : "deny",
           idle,
           abort
           ));

    // Model update on accept
    if (!is_deny) begin
      accepts[int'(from)][int'(target)]++;
      if (target != from) begin
        if (from == PWR_ON && target == PWR_WAYS_REDUCED) model_groups = groups_at_arrival;
        if (target == PWR_ON) model_groups = '0;
        if (target == PWR_RETENTION) model_ret_from = from;
        if (target == PWR_OFF) model_groups = '0;
        model_state = target;
      end
    end else begin
      denies[int'(from)][int'(target)]++;
      if (from == PWR_ON && target == PWR_WAYS_REDUCED) deny_sw++;
      else if (expect_flush && abort == 1) deny_abort_flush++;
      else if (expect_flush && abort == 2) deny_abort_settle++;
      else if (idle && abort == 3) deny_quiesce++;
      else if (!idle) deny_busy++;
    end
    if (expect_init && !is_deny && inits_seen != inits_before + 1)
      fail($sformatf("OFF to ON accepted after %0d sweeps", inits_seen - inits_before));

    check_resting_outputs();

    // Four-phase end
    repeat ($urandom_range(
        3
    )) begin
      next_cycle();
      if (pmu_accept == is_deny || pmu_deny != is_deny) fail("answer not held");
    end
    pmu_req = 1'b0;
    next_cycle();
    if (pmu_accept || pmu_deny) fail("answer held after the request dropped");
    expect_drain = 1'b0;
    expect_flush = 1'b0;
    expect_init  = 1'b0;
    repeat ($urandom_range(8)) next_cycle();
    check_resting_outputs();
  endtask

  // ON to WAYS_REDUCED with hot banks. The accept must follow 2 cycles after
  // every bank has been empty once since the cycle after drain_done, and a
  // bank's pick is blocked from SETTLE_PATIENCE cycles after that cycle until
  // it has been empty.
  int unsigned hot_blocked_rounds;

  task automatic hot_drain(input logic [BANKS-1:0] hot);
    int          done_cycle;
    int          first_empty    [BANKS];
    int          last_empty;
    int unsigned waited;
    bit          want_block;

    hold_status   = 1'b1;
    trackers_idle = 1'b1;
    mem_idle      = 1'b1;
    link_busy     = 1'b0;
    egress_busy   = 1'b0;
    maint_busy    = 1'b0;
    sw_busy       = 1'b0;
    banks_busy    = '0;
    gate_groups   = WAY_GROUPS'($urandom_range(1, (1 << WAY_GROUPS) - 1));
    drain_groups_seen = gate_groups;
    expect_drain  = 1'b1;
    hot_banks     = hot;
    repeat (3) next_cycle();

    pmu_state  = PWR_WAYS_REDUCED;
    pmu_req    = 1'b1;
    done_cycle = -1;
    foreach (first_empty[bank]) first_empty[bank] = -1;
    waited = 0;
    while (!pmu_accept && !pmu_deny) begin
      next_cycle();
      waited++;
      if (waited > AnswerLimit) $fatal(1, "no answer to WAYS_REDUCED with hot banks %b", hot);
      if (pmu_accept || pmu_deny) break;
      if (done_cycle < 0 && drain_req && drain_done) begin
        done_cycle = cycle;
        continue;
      end
      if (done_cycle < 0) begin
        if (settle_block != '0) fail("pick blocked in a bank before drain_done");
        continue;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        want_block = cycle >= done_cycle + 1 + SETTLE_PATIENCE &&
            (first_empty[bank] < 0 || cycle <= first_empty[bank]);
        if (settle_block[bank] != want_block)
          fail($sformatf("bank %0d pick block %b, expected %b, %0d cycles after drain_done",
                         bank, settle_block[bank], want_block, cycle - done_cycle));
        if (first_empty[bank] < 0 && !banks_busy[bank]) first_empty[bank] = cycle;
      end
    end

    if (pmu_deny) fail("WAYS_REDUCED with hot banks denied");
    last_empty = done_cycle + 1;
    foreach (first_empty[bank]) begin
      if (first_empty[bank] < 0) fail($sformatf("bank %0d never empty before the accept", bank));
      else if (first_empty[bank] > last_empty) last_empty = first_empty[bank];
    end
    if (done_cycle < 0) fail("no drain_done before the accept");
    else if (cycle != last_empty + 2)
      fail($sformatf("WAYS_REDUCED accepted %0d cycles after drain_done, expected %0d",
                     cycle - done_cycle, last_empty + 2 - done_cycle));
    if (cycle > done_cycle + 1 + SETTLE_PATIENCE + HotDrainMax + 3)
      fail($sformatf("WAYS_REDUCED accepted %0d cycles after drain_done, beyond the bound",
                     cycle - done_cycle));
    if (last_empty >= done_cycle + 1 + SETTLE_PATIENCE) hot_blocked_rounds++;
    if ($test$plusargs("verbose"))
      $display("cycle %0d: hot banks %b, WAYS_REDUCED accepted %0d cycles after drain_done",
               cycle, hot, cycle - done_cycle);

    accepts[int'(PWR_ON)][int'(PWR_WAYS_REDUCED)]++;
    model_groups = drain_groups_seen;
    model_state  = PWR_WAYS_REDUCED;
    hot_banks    = '0;
    hold_status  = 1'b0;
    pmu_req      = 1'b0;
    next_cycle();
    expect_drain = 1'b0;
    repeat (4) next_cycle();
    check_resting_outputs();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin : pmu
    int unsigned seed;
    int unsigned abort;
    pwr_state_e  target;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle               = 0;
    errors              = 0;
    model_state         = PWR_ON;
    model_ret_from      = PWR_ON;
    model_groups        = '0;
    hold_status         = 1'b0;
    expect_drain        = 1'b0;
    expect_flush        = 1'b0;
    expect_init         = 1'b0;
    inits_seen          = 0;
    drains_done         = 0;
    flushes_done        = 0;
    deny_busy           = 0;
    deny_sw             = 0;
    deny_abort_flush    = 0;
    deny_abort_settle   = 0;
    sweep_requests      = 0;
    active_cycles       = 0;
    link_stopped_cycles = 0;
    pmu_req             = 1'b0;
    pmu_state           = PWR_ON;
    gate_groups         = 4'hC;
    fabric_req          = 1'b0;
    sw_busy             = 1'b0;
    deny_quiesce        = 0;
    quiesce_busy        = 1'b0;

    rst_n               = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // A request during the first sweep is answered after it
    pmu_state = PWR_ON;
    pmu_req = 1'b1;
    while (!init_done) begin
      next_cycle();
      if (pmu_accept || pmu_deny) fail("answer during the initialization sweep");
    end
    repeat (2) next_cycle();
    if (!pmu_accept) fail("request for ON not accepted after the sweep");
    pmu_req = 1'b0;
    next_cycle();
    sweep_requests++;

    for (int unsigned index = 0; index < Requests; index++) begin
      unique case ($urandom_range(
          9
      ))
        0, 1:    target = PWR_ON;
        2, 3:    target = PWR_WAYS_REDUCED;
        4, 5, 6: target = PWR_RETENTION;
        default: target = PWR_OFF;
      endcase
      if (model_state == PWR_RETENTION && $urandom_range(3) != 0) target = model_ret_from;
      if (model_state == PWR_OFF && $urandom_range(2) != 0) target = PWR_ON;
      abort = 0;
      if (target == PWR_OFF && $urandom_range(3) == 0) abort = 1 + $urandom_range(2);
      if (target == PWR_RETENTION && $urandom_range(7) == 0) abort = 3;
      request(target, $urandom_range(3) != 0, abort);
    end

    // Coverage of the transition table
    if (accepts[0][1] == 0 || accepts[1][0] == 0 || accepts[0][2] == 0 || accepts[1][2] == 0 ||
        accepts[2][0] == 0 || accepts[2][1] == 0 || accepts[0][3] == 0 || accepts[1][3] == 0 ||
        accepts[3][0] == 0 || accepts[0][0] == 0)
      fail("an accepted transition was never reached");
    if (deny_busy == 0 || deny_sw == 0 || deny_abort_flush == 0 || deny_abort_settle == 0 ||
        deny_quiesce == 0 ||
        denies[3][2] + denies[3][1] == 0 || denies[2][3] == 0)
      fail($sformatf(
           "deny cases: busy %0d, software %0d, flush abort %0d, settle abort %0d",
           deny_busy,
           deny_sw,
           deny_abort_flush,
           deny_abort_settle
           ));
    if (active_cycles == 0) fail("pmu_active never raised");

    // WAYS_REDUCED under saturating hits
    hot_blocked_rounds = 0;
    for (int unsigned round = 0; round < HotRounds; round++) begin
      if (model_state == PWR_RETENTION) request(model_ret_from, 1, 0);
      if (model_state != PWR_ON) request(PWR_ON, 1, 0);
      hot_drain((round % 2 == 0) ? '1 : BANKS'($urandom_range(1, (1 << BANKS) - 1)));
    end
    if (hot_blocked_rounds != HotRounds)
      fail($sformatf("the pick was blocked in only %0d of %0d hot rounds", hot_blocked_rounds,
                     HotRounds));

    $display(
        "power: %0d requests, %0d drains, %0d flushes, %0d sweeps, denies busy %0d sw %0d abort %0d/%0d quiesce %0d",
        Requests, drains_done, flushes_done, inits_seen, deny_busy, deny_sw, deny_abort_flush,
        deny_abort_settle, deny_quiesce);
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        $display("power: %-16s -> %-16s accepted %0d, denied %0d", pwr_state_e'(from),
                 pwr_state_e'(to), accepts[from][to], denies[from][to]);
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    sleep_check_go = 1'b1;
    wait (sleep_check_done);
    $display("TEST PASSED");
    $finish;
  end

  // ===========================================================================
  // Array sleep
  // ===========================================================================
  logic                    sleep_check_go;
  logic                    sleep_check_done;
  logic [SLEEP_IDLE_W-1:0] sleep_idle;
  logic                    activity;
  logic                    sleep_force;
  logic                    array_sleep_out;
  logic                    array_block;

  blr_power_sleep u_sleep (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sleep_idle_i(sleep_idle),
      .activity_i  (activity),
      .force_i     (sleep_force),
      .sleep_o     (array_sleep_out),
      .block_o     (array_block)
  );

  initial begin : sleep_check
    int unsigned quiet_run;
    int unsigned threshold;
    int unsigned sleeps;
    int unsigned picks;
    int unsigned blocked;
    bit          expected;
    bit          pick_now;
    int unsigned quiesce;
    bit          sleep_history[$];
    bit          pick_due     [int unsigned];

    sleep_check_go   = 1'b0;
    sleep_check_done = 1'b0;
    sleep_idle       = 8'd64;
    activity         = 1'b0;
    sleep_force      = 1'b0;
    wait (sleep_check_go);

    // Start awake
    activity = 1'b1;
    @(posedge clk);
    #1;

    quiet_run = 0;
    expected  = 1'b0;
    sleeps    = 0;
    picks     = 0;
    blocked   = 0;
    quiesce   = 0;
    for (int unsigned step = 0; step < SleepCycles; step++) begin
      // Inputs for this cycle
      if ($urandom_range(999) == 0) sleep_idle = SLEEP_IDLE_W'($urandom_range(20));
      if ($urandom_range(499) == 0) sleep_idle = 8'd0;
      // Forced sleep follows a quiesce with the pick blocked, as in the slice
      if (quiesce != 0) begin
        quiesce--;
        if (quiesce == 0) sleep_force = 1'b1;
      end else if ($urandom_range(199) == 0) begin
        if (sleep_force) sleep_force = 1'b0;
        else quiesce = QUIESCE_CYCLES;
      end

      #1;

      // A pass is picked only while work is active and the pick is open
      pick_now = 1'b0;
      activity = $urandom_range(99) < ((step / 2000) % 2 == 0 ? 30 : 2);
      if (activity && !array_block && quiesce == 0 && $urandom_range(1) == 0) begin
        pick_now = 1'b1;
        picks++;
        // The macro is read one cycle later and written five cycles later
        pick_due[step+1] = 1'b1;
        pick_due[step+5] = 1'b1;
      end
      if (activity && array_block) blocked++;
      #1;

      // Sleep rule: asleep after the idle wait, awake on activity
      threshold = (sleep_idle < ARRAY_SLEEP_MIN) ? ARRAY_SLEEP_MIN : sleep_idle;
      if (array_sleep_out !== (expected || sleep_force))
        $fatal(
            1,
            "sleep step %0d: sleep %b, expected %b",
            step,
            array_sleep_out,
            expected || sleep_force
        );
      sleep_history.push_back(array_sleep_out);
      if (sleep_history.size() > 3) void'(sleep_history.pop_front());

      // Macro accesses of earlier picks need sleep low now and in the two
      // cycles before
      if (pick_due.exists(step)) begin
        pick_due.delete(step);
        foreach (sleep_history[i])
        if (sleep_history[i])
          $fatal(1, "sleep step %0d: a picked pass meets a sleeping macro", step);
      end

      @(posedge clk);
      #1;
      if (activity || sleep_idle == 0) begin
        quiet_run = 0;
        expected  = 1'b0;
      end else if (!expected) begin
        quiet_run++;
        if (quiet_run >= threshold) begin
          expected  = 1'b1;
          quiet_run = 0;
          sleeps++;
        end
      end
    end
    if (sleeps == 0 || picks == 0 || blocked == 0)
      $fatal(1, "sleep: %0d sleeps, %0d picks, %0d blocked", sleeps, picks, blocked);
    $display("sleep: %0d sleeps, %0d picks, %0d activity cycles blocked", sleeps, picks, blocked);
    sleep_check_done = 1'b1;
  end

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
