// =============================================================================
// tb_maint_held.sv : MAINT_CMD held through the entry to OFF
// =============================================================================

module tb_maint_held;

  import blr_pkg::*;
  import blr_regs_tb_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned PassLatency = 5;
  localparam int unsigned AnswerLimit = 20 * SETS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // ===========================================================================
  // Maintenance engine
  // ===========================================================================
  // The engine runs on the always-on clock here. It has no work while the
  // core clock of the slice would be stopped.
  `include "tb_maint_dut.svh"

  // ===========================================================================
  // Registers and power controller, wired as in the slice
  // ===========================================================================
  logic                    apb_psel;
  logic                    apb_penable;
  logic                    apb_pwrite;
  logic [  APB_ADDR_W-1:0] apb_paddr;
  logic [  APB_DATA_W-1:0] apb_pwdata;
  logic [  APB_DATA_W-1:0] apb_prdata;
  logic                    apb_pready;
  logic                    apb_pslverr;
  logic [  WAY_GROUPS-1:0] gate_groups;
  pwr_state_e              pwr_state;
  logic                    pmu_req;
  pwr_state_e              pmu_state;
  logic                    pmu_accept;
  logic                    pmu_deny;
  logic                    fabric_req;
  logic                    link_run;
  logic                    pick_block;
  logic                    core_run;

  assign core_run = link_run && !flush_req;

  /* verilator lint_off PINCONNECTEMPTY */
  blr_regs #(
      .ERR_PORTS(1)
  ) u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_paddr_i     (apb_paddr),
      .apb_pwdata_i    (apb_pwdata),
      .apb_pstrb_i     ('1),
      .apb_pprot_i     ('0),
      .apb_prdata_o    (apb_prdata),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr),
      .alloc_en_o      (),
      .stash_en_o      (),
      .scrub_en_o      (),
      .stash_part_o    (),
      .scrub_interval_o(),
      .gate_groups_o   (gate_groups),
      .sleep_idle_o    (),
      .node_map_o      (),
      .part_mask_o     (),
      .part_quota_o    (),
      .init_done_i     (init_done),
      .pwr_state_i     (pwr_state),
      .maint_start_o   (maint_start),
      .maint_op_o      (maint_op),
      .maint_part_o    (maint_part),
      .maint_addr_o    (maint_addr),
      .maint_set_o     (maint_set),
      .maint_way_o     (maint_way),
      .maint_ready_i   (maint_ready),
      .maint_busy_i    (maint_busy),
      .maint_done_i    (maint_done),
      .core_run_i      (core_run),
      .part_occ_i      ('0),
      .part_bw_rd_i    ('0),
      .part_bw_wr_i    ('0),
      .err_i           ('0),
      .evt_inc_i       ('0),
      .irq_o           ()
  );

  blr_power_ctrl u_power_ctrl (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .pmu_req_i        (pmu_req),
      .pmu_state_i      (pmu_state),
      .pmu_accept_o     (pmu_accept),
      .pmu_deny_o       (pmu_deny),
      .pmu_active_o     (),
      .pwr_state_o      (pwr_state),
      .gate_groups_i    (gate_groups),
      .trackers_idle_i  (1'b1),
      .mem_idle_i       (1'b1),
      .link_busy_i      (1'b0),
      .egress_busy_i    (1'b0),
      .maint_busy_i     (maint_busy),
      .fabric_req_i     (fabric_req),
      .banks_busy_i     ('0),
      .drain_req_o      (drain_req),
      .drain_groups_o   (drain_groups),
      .drain_done_i     (drain_done),
      .flush_req_o      (flush_req),
      .flush_done_i     (flush_done),
      .init_req_o       (init_req),
      .sw_busy_i        (sw_busy),
      .link_run_o       (link_run),
      .core_clk_en_o    (),
      .pick_block_o     (pick_block),
      .draining_groups_o(),
      .gated_groups_o   (),
      .array_sleep_o    (),
      .array_pgate_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Pick and tag pipeline
  // ===========================================================================
  // Every pass finds nothing to clean and comes back five cycles after the
  // pick. The pick takes nothing while it is blocked.
  typedef struct {
    int    due;
    pick_t pick;
  } flight_t;

  string   test_name;
  int      cycle;
  int      errors;
  flight_t flights        [$];
  int      op_first_pick;
  int      init_last_pick;
  int      init_rise;
  int      done_cycle;
  bit      init_done_prev;
  bit      drain_req_prev;
  int      drain_done_rise;
  int      race_hits;
  int      drain_rise;
  int      op_start;
  int      n_op_first;
  int      n_drain_first;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      pass_result = '0;
      if (flights.size() > 0 && flights[0].due == cycle) begin
        flight_t f;
        f = flights.pop_front();
        pass_result.valid = 1'b1;
        pass_result.id    = f.pick.id;
      end
      maint_pick_ready = !pick_block && ($urandom_range(3) != 0);
      #1;
      if (maint_pick_valid && maint_pick_ready) begin
        flight_t f;
        f.due  = cycle + PassLatency;
        f.pick = maint_pick;
        flights.push_back(f);
        if (maint_pick.kind == PASS_INIT) init_last_pick = cycle;
        if (maint_pick.kind == PASS_MAINT && maint_pick.id == maint_id(MSEL_PART) &&
            op_first_pick < 0)
          op_first_pick = cycle;
      end
      if (init_done && !init_done_prev) init_rise = cycle;
      if (maint_done) done_cycle = cycle;
      if (drain_done && drain_done_rise < 0) drain_done_rise = cycle;
      if (drain_req && drain_rise < 0) drain_rise = cycle;
      if (sw_busy && op_start < 0) op_start = cycle;

      // The register block would present the held command in this cycle,
      // by its own conditions, as the drain request rises
      if (drain_req && !drain_req_prev && u_regs.maint_pending_q && core_run && !maint_busy &&
          init_done)
        race_hits++;
      if (maint_start && maint_pick_valid && maint_pick.kind == PASS_MAINT &&
          maint_pick.id == maint_id(MSEL_GROUPS))
        fail("command presented while a drain pass is offered");
      init_done_prev = init_done;
      drain_req_prev = drain_req;
      cycle++;
    end
  end

  // A command presented to the engine is taken
  logic start_prev;

  always @(posedge clk) begin
    if (rst_n && start_prev && !sw_busy) fail("command presented to the engine and not taken");
    start_prev <= rst_n && maint_start;
  end

  // ===========================================================================
  // APB and PMU
  // ===========================================================================
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata);
    apb_psel    = 1'b1;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_penable = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    do next_cycle(); while (!apb_pready);
    rdata = apb_prdata;
    if (apb_pslverr) fail($sformatf("APB error at 0x%03h", addr));
    next_cycle();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    next_cycle();
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    apb(1'b0, addr, '0, data);
  endtask

  // Four-phase request; returns 1 on accept
  task automatic pmu(input pwr_state_e target, output bit accepted);
    int waited;
    pmu_state = target;
    pmu_req   = 1'b1;
    waited    = 0;
    while (!pmu_accept && !pmu_deny && waited < AnswerLimit) begin
      next_cycle();
      waited++;
    end
    if (!pmu_accept && !pmu_deny) fail($sformatf("no answer to %s", target.name()));
    accepted = pmu_accept;
    pmu_req  = 1'b0;
    next_cycle();
    next_cycle();
  endtask

  // A command written during the flush for OFF must read busy at once and
  // for as long as it is held
  task automatic expect_held(input string what);
    logic [APB_DATA_W-1:0] value;
    read_reg(MAINT_CMD_OFFSET, value);
    if (!value[31]) fail($sformatf("%s: MAINT_CMD.busy clear while the command is held", what));
    if (value[2:0] != 3'd3) fail($sformatf("%s: MAINT_CMD.op reads %0d, written 3", what,
                                           value[2:0]));
    read_reg(STATUS_OFFSET, value);
    if (!value[4]) fail($sformatf("%s: STATUS.maint_busy clear while the command is held", what));
    if (op_first_pick >= 0) fail($sformatf("%s: the held operation started", what));
  endtask

  // Waits for the operation's maint_done, then checks the interrupt and busy
  task automatic expect_ran(input string what, input int after);
    logic [APB_DATA_W-1:0] value;
    int start;
    start = cycle;
    while (done_cycle < 0 && cycle - start < 8 * SETS) next_cycle();
    if (done_cycle < 0) begin
      fail($sformatf("%s: the held operation never ended", what));
      return;
    end
    if (op_first_pick < 0) fail($sformatf("%s: operation ended without a pass", what));
    else if (op_first_pick <= after)
      fail($sformatf("%s: operation started in cycle %0d, not after cycle %0d", what,
                     op_first_pick, after));
    read_reg(IRQ_STATUS_OFFSET, value);
    if (!value[3]) fail($sformatf("%s: IRQ_STATUS[3] clear after the operation", what));
    write_reg(IRQ_STATUS_OFFSET, 32'h8);
    read_reg(MAINT_CMD_OFFSET, value);
    if (value[31]) fail($sformatf("%s: MAINT_CMD.busy set after the operation", what));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "held_off";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle            = 0;
    errors           = 0;
    apb_psel         = 1'b0;
    apb_penable      = 1'b0;
    apb_pwrite       = 1'b0;
    apb_paddr        = '0;
    apb_pwdata       = '0;
    pmu_req          = 1'b0;
    pmu_state        = PWR_ON;
    fabric_req       = 1'b0;
    maint_pick_ready = 1'b0;
    pass_result      = '0;
    tracker_idle     = 1'b1;
    bi_live          = '0;
    wbb_free         = '1;
    wr_live          = '0;
    scrub_en         = 1'b0;
    scrub_interval   = '0;
    scrub_hold       = 1'b0;
    scrub_line       = '0;
    scrub_check      = '0;
    repair_ready     = 1'b1;
    op_first_pick    = -1;
    init_last_pick   = -1;
    init_rise        = -1;
    done_cycle       = -1;
    init_done_prev   = 0;
    start_prev       = 0;
    drain_req_prev   = 0;
    drain_done_rise  = -1;
    race_hits        = 0;
    drain_rise       = -1;
    op_start         = -1;
    n_op_first       = 0;
    n_drain_first    = 0;

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    while (!init_done) next_cycle();
    run_test();

    $display("RESULT %s seed %0d op_first_pick %0d init_rise %0d init_last_pick %0d done %0d",
             test_name, seed, op_first_pick, init_rise, init_last_pick, done_cycle);
    $display("RESULT commands presented as the drain request rose %0d", race_hits);
    $display("RESULT rounds with the operation first %0d, the drain first %0d", n_op_first,
             n_drain_first);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  task automatic run_test();
    bit accepted;
    bit reduced;
    int deny_cycle;
    case (test_name)
      // Written during the flush, held through OFF, run after the sweep
      "held_off": begin
        for (int round = 0; round < 3; round++) begin
          op_first_pick = -1;
          done_cycle    = -1;
          pmu_state = PWR_OFF;
          pmu_req   = 1'b1;
          while (!maint_busy) next_cycle();
          repeat ($urandom_range(0, SETS / 2)) next_cycle();
          if (!flush_req) fail("flush for OFF over before the command was written");
          write_reg(MAINT_CMD_OFFSET, 32'h0000_0503);
          expect_held("during the flush");
          while (!pmu_accept && !pmu_deny) next_cycle();
          if (!pmu_accept || pwr_state != PWR_OFF) fail("OFF not accepted");
          pmu_req = 1'b0;
          repeat (50 + $urandom_range(0, 200)) next_cycle();
          expect_held("in OFF");
          pmu(PWR_ON, accepted);
          if (!accepted) fail("ON not accepted");
          expect_ran("after the wake", init_rise);
          if (init_last_pick >= op_first_pick && op_first_pick >= 0)
            fail("operation pass before the last pass of the sweep");
          repeat ($urandom_range(10, 100)) next_cycle();
        end
      end

      // Written during the flush, which a fabric request then stops
      "held_abort": begin
        for (int round = 0; round < 3; round++) begin
          op_first_pick = -1;
          done_cycle    = -1;
          pmu_state = PWR_OFF;
          pmu_req   = 1'b1;
          while (!maint_busy) next_cycle();
          repeat ($urandom_range(0, SETS / 4)) next_cycle();
          write_reg(MAINT_CMD_OFFSET, 32'h0000_0703);
          expect_held("during the flush");
          fabric_req = 1'b1;
          next_cycle();
          fabric_req = 1'b0;
          while (!pmu_accept && !pmu_deny) next_cycle();
          if (!pmu_deny) fail("OFF not denied after a fabric request during the flush");
          deny_cycle = cycle;
          pmu_req = 1'b0;
          expect_ran("after the denial", deny_cycle - 2);
          repeat ($urandom_range(10, 100)) next_cycle();
        end
      end

      // Written so that the command reaches the engine in or near the cycle in
      // which the drain for WAYS_REDUCED is requested. It must run once the
      // drain is done.
      "held_drain": begin
        for (int offset = 0; offset < 8; offset++) begin
          op_first_pick   = -1;
          done_cycle      = -1;
          drain_done_rise = -1;
          drain_rise      = -1;
          op_start        = -1;
          fork
            write_reg(MAINT_CMD_OFFSET, 32'h0000_0503);
            begin
              repeat (offset) next_cycle();
              pmu(PWR_WAYS_REDUCED, reduced);
            end
          join

          // A denial is right only when the operation had started first
          if (reduced && drain_done_rise < 0) fail("WAYS_REDUCED accepted with no drain");
          if (!reduced && op_first_pick < 0 && !sw_busy)
            fail($sformatf("offset %0d: WAYS_REDUCED denied with no operation running", offset));

          // A command taken in the cycle of the decode runs first and the
          // drain follows it. Otherwise it must wait until the drain is done.
          if (reduced && op_start >= 0 && op_start <= drain_rise) begin
            expect_ran($sformatf("offset %0d", offset), -1);
            n_op_first++;
          end else begin
            expect_ran($sformatf("offset %0d", offset), reduced ? drain_done_rise : -1);
            if (reduced) n_drain_first++;
          end
          if (reduced) begin
            pmu(PWR_ON, accepted);
            if (!accepted) fail($sformatf("offset %0d: return to ON not accepted", offset));
          end
          repeat ($urandom_range(10, 40)) next_cycle();
        end
        if (race_hits == 0 || n_drain_first == 0)
          fail("scenario not reached: no command presented as the drain request rose");
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED (cycle watchdog at %0d cycles)", limit);
    $finish;
  end

endmodule
