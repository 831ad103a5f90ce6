// =============================================================================
// tb_data_array.sv : data array unit test
// =============================================================================

module tb_data_array;

  import blr_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned FillWrites = 640;
  localparam int unsigned StressCycles = 4000;
  localparam int unsigned MixedCycles = 8000;
  localparam int unsigned DrainLimit = 2000;
  localparam int unsigned ErrorLines = 48;
  localparam int unsigned DrainCases = 96;
  localparam int unsigned MinAllReturning = 1000;
  localparam int unsigned Ids = 1 << HOME_ID_W;
  localparam int unsigned WbbIds = 1 << WBB_W;
  localparam int unsigned GroupLsb = WAY_W - $clog2(WAY_GROUPS);

  // Return arbitration bound (Bolster-LLC Snoop Engine, Data Array and Data
  // Buffer, section 3.2): a bank holding a line waits while at most the other
  // three banks are served
  localparam int unsigned ReturnWaitBound = BANKS - 1;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic        [PASS_BANK_CMDS-1:0] pass_cmd_valid;
  bank_t                            pass_cmd_bank;
  bank_cmd_t   [PASS_BANK_CMDS-1:0] pass_cmd;
  bank_drain_t                      pass_drain;
  logic        [         BANKS-1:0] bankq_free;
  logic        [         BANKS-1:0] bank_drain_free;
  logic        [         BANKS-1:0] wr_cmd_valid;
  bank_cmd_t   [         BANKS-1:0] wr_cmd;
  logic        [         BANKS-1:0] wr_cmd_ready;
  logic                             dbuf_rd_valid;
  logic        [     HOME_ID_W-1:0] dbuf_rd_id;
  logic                             dbuf_rd_ready;
  logic                             dbuf_rd_data_valid;
  logic        [      GRANULES-1:0] dbuf_rd_poison;
  logic        [        LINE_W-1:0] dbuf_rd_data;
  logic                             dbuf_wr_valid;
  dbuf_wr_t                         dbuf_wr;
  logic                             dbuf_wr_ready;
  logic                             wbb_fill_valid;
  wbb_fill_t                        wbb_fill;
  logic                             wbb_fill_ready;
  id_pulse_t   [         BANKS-1:0] rd_done;
  id_pulse_t   [         BANKS-1:0] wr_done;
  err_report_t                      err;
  scrub_check_t                     check;
  logic        [  SLEEP_IDLE_W-1:0] sleep_idle;
  logic        [         BANKS-1:0] bank_wake;
  logic        [    WAY_GROUPS-1:0] group_gate;
  logic        [         BANKS-1:0] bank_clk_en;
  logic        [         BANKS-1:0] bank_asleep;

  blr_data_array u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pass_cmd_valid_i    (pass_cmd_valid),
      .pass_cmd_bank_i     (pass_cmd_bank),
      .pass_cmd_i          (pass_cmd),
      .pass_drain_i        (pass_drain),
      .bankq_free_o        (bankq_free),
      .bank_drain_free_o   (bank_drain_free),
      .wr_cmd_valid_i      (wr_cmd_valid),
      .wr_cmd_i            (wr_cmd),
      .wr_cmd_ready_o      (wr_cmd_ready),
      .dbuf_rd_valid_o     (dbuf_rd_valid),
      .dbuf_rd_id_o        (dbuf_rd_id),
      .dbuf_rd_ready_i     (dbuf_rd_ready),
      .dbuf_rd_data_valid_i(dbuf_rd_data_valid),
      .dbuf_rd_poison_i    (dbuf_rd_poison),
      .dbuf_rd_data_i      (dbuf_rd_data),
      .dbuf_wr_valid_o     (dbuf_wr_valid),
      .dbuf_wr_o           (dbuf_wr),
      .dbuf_wr_ready_i     (dbuf_wr_ready),
      .wbb_fill_valid_o    (wbb_fill_valid),
      .wbb_fill_o          (wbb_fill),
      .wbb_fill_ready_i    (wbb_fill_ready),
      .rd_done_o           (rd_done),
      .wr_done_o           (wr_done),
      .err_o               (err),
      .check_o             (check),
      .sleep_idle_i        (sleep_idle),
      .bank_wake_i         (bank_wake),
      .group_gate_i        (group_gate),
      .bank_clk_en_o       (bank_clk_en),
      .bank_asleep_o       (bank_asleep)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // A location is {bank, row, way}. Each granule keeps the number of bits
  // flipped through the RAM backdoor since its last write.
  typedef struct packed {
    logic [LINE_W-1:0]        data;
    logic [GRANULES-1:0]      poison;
    logic [GRANULES-1:0][1:0] flips;
  } stored_t;

  typedef struct packed {
    logic [LINE_W-1:0]   data;
    logic [GRANULES-1:0] poison;
    bank_t               bank;
  } expect_t;

  typedef struct packed {
    logic  valid;
    bank_t bank;
    logic [HOME_ID_W-1:0] id;
  } due_t;

  stored_t     model          [int unsigned];
  int unsigned written        [$];
  expect_t     read_expect    [int unsigned];
  expect_t     wbb_expect     [int unsigned];
  int unsigned report_expect  [int unsigned];
  int unsigned free_ids       [$];
  int unsigned free_wbb       [$];
  int unsigned pool           [$];

  // Writes by home ID: line, poison, location and whether the buffer read
  // has started
  logic        [LINE_W-1:0]   write_data   [Ids];
  logic        [GRANULES-1:0] write_poison [Ids];
  int unsigned                write_loc    [Ids];
  logic                       write_queued [Ids];
  logic                       write_started[Ids];

  // Pulses and buffer data due in later cycles, by cycle
  int unsigned                data_due     [longint unsigned];
  due_t                       rd_done_due  [longint unsigned];
  due_t                       wr_done_due  [longint unsigned];

  longint unsigned cycle;
  int unsigned     errors;
  logic [BANKS-1:0] free_seen;
  logic [BANKS-1:0] write_taken;
  bank_t           next_bank;

  // Drain command waiting for its bank, and the WBB entries of the drain
  // reads of each bank in the order they must return
  logic             drain_req;
  bank_t            drain_req_bank;
  bank_cmd_t        drain_req_cmd;
  bank_drain_t      drain_req_regs;
  logic [BANKS-1:0] drain_free_seen;
  int unsigned      drain_order [BANKS][$];
  logic             drain_entry [WbbIds];

  // Phase controls
  logic            writes_on;
  logic            reads_on;
  logic            full_ready;
  logic            fair_on;
  int unsigned     read_percent;
  int unsigned     write_percent;

  // Results
  int unsigned     lines_dbuf;
  int unsigned     lines_wbb;
  int unsigned     writes_done;
  int unsigned     reports_ce;
  int unsigned     reports_ue;
  int unsigned     poisoned_lines;
  int unsigned     all_returning;
  int unsigned     wait_q        [BANKS];
  int unsigned     wait_max;
  int unsigned     lines_drain;
  int unsigned     drains_behind;
  int unsigned     drains_beside;

  function automatic int unsigned loc_of(bank_t bank, row_t row, way_t way);
    return {bank, row, way};
  endfunction

  function automatic bank_t loc_bank(int unsigned loc);
    return bank_t'(loc >> (ROW_W + WAY_W));
  endfunction

  function automatic row_t loc_row(int unsigned loc);
    return row_t'(loc >> WAY_W);
  endfunction

  function automatic way_t loc_way(int unsigned loc);
    return way_t'(loc);
  endfunction

  function automatic int unsigned report_key(int unsigned loc, err_type_e etype);
    set_t set;
    set = {loc_row(loc), loc_bank(loc)};
    return (int'(set) << 8) | (int'(loc_way(loc)) << 4) | int'(etype);
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  `include "blr_unit_tb.svh"

  // Read result and error report expected from the stored line (section 3.3)
  function automatic expect_t predict(int unsigned loc, output err_type_e etype);
    stored_t   stored;
    expect_t result;
    logic    corrected;
    logic    uncorrectable;
    stored          = model[loc];
    result.data   = stored.data;
    result.poison = stored.poison;
    result.bank   = loc_bank(loc);
    corrected     = 1'b0;
    uncorrectable = 1'b0;
    for (int g = 0; g < GRANULES; g++) begin
      if (stored.flips[g] == 2'd1 && stored.poison[g]) uncorrectable = 1'b1;
      else if (stored.flips[g] == 2'd1) corrected = 1'b1;
      else if (stored.flips[g] == 2'd2) begin
        result.poison[g] = 1'b1;
        uncorrectable    = 1'b1;
      end
    end
    etype = uncorrectable ? ERR_DATA_UE : corrected ? ERR_DATA_CE : ERR_NONE;
    return result;
  endfunction

  function automatic void expect_read(int unsigned loc, bank_op_e op, int unsigned tag);
    err_type_e etype;
    expect_t   result;
    int unsigned key;
    result = predict(loc, etype);
    if (op == BANK_READ_WBB) wbb_expect[tag] = result;
    else read_expect[tag] = result;
    if (etype != ERR_NONE) begin
      key = report_key(loc, etype);
      if (report_expect.exists(key)) report_expect[key]++;
      else report_expect[key] = 1;
    end
  endfunction

  function automatic int unsigned pick(ref int unsigned list[$]);
    int unsigned index;
    int unsigned value;
    index = $urandom_range(list.size() - 1);
    value = list[index];
    list.delete(index);
    return value;
  endfunction

  // ===========================================================================
  // RAM backdoor
  // ===========================================================================
  // The macro row is {row, way[1:0]} in the way group way[3:2]
`define TB_FLIP(bank, group) \
      (bank) * WAY_GROUPS + (group): \
        u_dut.g_bank[bank].u_bank.g_group[group].u_macro.g_flop.backdoor_flip(row, position);

  task automatic flip_bit(int unsigned loc, int unsigned granule, int unsigned bit_index);
    int unsigned row;
    int unsigned position;
    int unsigned group;
    row      = {loc_row(loc), loc_way(loc)[GroupLsb-1:0]};
    group    = int'(loc_way(loc)[WAY_W-1:GroupLsb]);
    position = granule * GRAN_CW + bit_index;
    case (int'(loc_bank(loc)) * WAY_GROUPS + group)
      `TB_FLIP(0, 0) `TB_FLIP(0, 1) `TB_FLIP(0, 2) `TB_FLIP(0, 3)
      `TB_FLIP(1, 0) `TB_FLIP(1, 1) `TB_FLIP(1, 2) `TB_FLIP(1, 3)
      `TB_FLIP(2, 0) `TB_FLIP(2, 1) `TB_FLIP(2, 2) `TB_FLIP(2, 3)
      `TB_FLIP(3, 0) `TB_FLIP(3, 1) `TB_FLIP(3, 2) `TB_FLIP(3, 3)
      default: $fatal(1, "no macro for location %0h", loc);
    endcase
  endtask

`undef TB_FLIP

  // ===========================================================================
  // One cycle
  // ===========================================================================
  // Called at the falling edge. Registered outputs are checked first, then
  // the inputs of this cycle are driven, and the handshakes that the next
  // rising edge will take are applied to the model in queue order.
  task automatic check_pulses();
    due_t expected;

    // Completion pulses, exactly on their cycle (section 3.2)
    for (int b = 0; b < BANKS; b++) begin
      expected = rd_done_due.exists(cycle) ? rd_done_due[cycle] : '0;
      if (rd_done[b].valid && !(expected.valid && expected.bank == bank_t'(b) &&
                                expected.id == rd_done[b].id))
        fail($sformatf("unexpected rd_done on lane %0d, ID %0d", b, rd_done[b].id));
      if (expected.valid && expected.bank == bank_t'(b) && !rd_done[b].valid)
        fail($sformatf("missing rd_done on lane %0d for ID %0d", b, expected.id));

      expected = wr_done_due.exists(cycle) ? wr_done_due[cycle] : '0;
      if (wr_done[b].valid && !(expected.valid && expected.bank == bank_t'(b) &&
                                expected.id == wr_done[b].id))
        fail($sformatf("unexpected wr_done on lane %0d, ID %0d", b, wr_done[b].id));
      if (expected.valid && expected.bank == bank_t'(b) && !wr_done[b].valid)
        fail($sformatf("missing wr_done on lane %0d for ID %0d", b, expected.id));
    end
    if (rd_done_due.exists(cycle)) begin
      free_ids.push_back(int'(rd_done_due[cycle].id));
      rd_done_due.delete(cycle);
    end
    if (wr_done_due.exists(cycle)) begin
      free_ids.push_back(int'(wr_done_due[cycle].id));
      write_queued[wr_done_due[cycle].id]  = 1'b0;
      write_started[wr_done_due[cycle].id] = 1'b0;
      writes_done++;
      wr_done_due.delete(cycle);
    end

    // Error report
    if (check.valid) fail("check outcome without a check read");
    if (err.valid) begin
      int unsigned key;
      key = (int'(err.set) << 8) | (int'(err.way) << 4) | int'(err.etype);
      if (!report_expect.exists(key) || report_expect[key] == 0)
        fail($sformatf("unexpected %s report, set %0h way %0d", err.etype.name(), err.set, err.way));
      else report_expect[key]--;
      if (err.syndrome == '0) fail("error report with a zero syndrome");
      if (err.etype == ERR_DATA_CE) reports_ce++;
      if (err.etype == ERR_DATA_UE) reports_ue++;
    end
  endtask

  task automatic drive_inputs();
    bank_t bank;
    logic  found;

    // Buffer data two cycles after the accepted request
    dbuf_rd_data_valid = data_due.exists(cycle);
    if (dbuf_rd_data_valid) begin
      dbuf_rd_data   = write_data[data_due[cycle]];
      dbuf_rd_poison = write_poison[data_due[cycle]];
      data_due.delete(cycle);
    end else begin
      dbuf_rd_data   = '0;
      dbuf_rd_poison = '0;
    end

    dbuf_rd_ready  = full_ready || $urandom_range(99) < 70;
    dbuf_wr_ready  = full_ready || $urandom_range(99) < 60;
    wbb_fill_ready = full_ready || $urandom_range(99) < 60;

    // Tracker writes, held until taken
    for (int b = 0; b < BANKS; b++) begin
      if (write_taken[b]) begin
        wr_cmd_valid[b] = 1'b0;
        wr_cmd[b]       = '0;
        write_taken[b]  = 1'b0;
      end
      if (!wr_cmd_valid[b] && writes_on && free_ids.size() > 0 &&
          $urandom_range(99) < write_percent) begin
        int unsigned id;
        int unsigned loc;
        int unsigned tries;
        tries = 0;
        do begin
          loc = pool[$urandom_range(pool.size() - 1)];
          tries++;
        end while (loc_bank(loc) != bank_t'(b) && tries < 64);
        if (loc_bank(loc) == bank_t'(b)) begin
          id = pick(free_ids);
          write_data[id]   = random_line();
          write_poison[id] = ($urandom_range(7) == 0) ? GRANULES'(1 << $urandom_range(GRANULES - 1)) :
                                                       '0;
          write_loc[id]    = loc;
          wr_cmd_valid[b]  = 1'b1;
          wr_cmd[b]        = '{op: BANK_WRITE, row: loc_row(loc), way: loc_way(loc),
                               id: HOME_ID_W'(id), wbb_idx: '0, quiet: 1'b0};
        end
      end
    end

    // Pass reads, only to a bank that was free in the previous cycle
    pass_cmd_valid = '0;
    pass_cmd       = '0;
    pass_cmd_bank  = '0;
    found          = 1'b0;
    bank           = next_bank;
    if (reads_on && $urandom_range(99) < read_percent) begin
      for (int step = 0; step < BANKS && !found; step++) begin
        if (free_seen[bank]) found = 1'b1;
        else bank = bank + 1'b1;
      end
    end
    if (found) begin
      int unsigned loc;
      pass_cmd_bank = bank;
      next_bank     = bank + 1'b1;
      if (free_ids.size() > 0 && $urandom_range(9) != 0) begin
        loc               = written_in_bank(bank);
        pass_cmd_valid[0] = loc != '1;
        pass_cmd[0]       = '{op: BANK_READ_DBUF, row: loc_row(loc), way: loc_way(loc),
                              id: HOME_ID_W'(pick(free_ids)), wbb_idx: '0, quiet: 1'b0};
        if (!pass_cmd_valid[0]) free_ids.push_back(int'(pass_cmd[0].id));
      end
      if (free_wbb.size() > 0 && $urandom_range(9) < 6) begin
        loc               = written_in_bank(bank);
        pass_cmd_valid[1] = loc != '1;
        pass_cmd[1]       = '{op: BANK_READ_WBB, row: loc_row(loc), way: loc_way(loc),
                              id: '0, wbb_idx: WBB_W'(pick(free_wbb)), quiet: 1'b0};
        if (!pass_cmd_valid[1]) free_wbb.push_back(int'(pass_cmd[1].wbb_idx));
      end
    end

    // Drain command in slot 0, once its bank queue and drain register are free
    pass_drain = '0;
    if (drain_req && !found && free_seen[drain_req_bank] && drain_free_seen[drain_req_bank]) begin
      pass_cmd_bank     = drain_req_bank;
      pass_cmd_valid[0] = 1'b1;
      pass_cmd[0]       = drain_req_cmd;
      pass_drain        = drain_req_regs;
      drain_req         = 1'b0;
    end
  endtask

  // A written location of the phase's pool in one bank, or all ones
  function automatic int unsigned written_in_bank(bank_t bank);
    int unsigned loc;
    for (int tries = 0; tries < 64; tries++) begin
      loc = pool[$urandom_range(pool.size() - 1)];
      if (loc_bank(loc) == bank && model.exists(loc)) return loc;
    end
    return '1;
  endfunction

  task automatic take_handshakes();
    int unsigned loc;
    int unsigned id;

    // Queue order within a bank: P5 slot 0, P5 slot 1, then the write
    for (int slot = 0; slot < PASS_BANK_CMDS; slot++) begin
      if (pass_cmd_valid[slot] && pass_cmd[slot].op == BANK_READ_DRAIN) begin
        for (int w = 0; w < WAYS; w++) begin
          if (pass_drain.ways[w]) begin
            loc = loc_of(pass_cmd_bank, pass_cmd[slot].row, way_t'(w));
            expect_read(loc, BANK_READ_WBB, int'(pass_drain.idx[w]));
            drain_order[pass_cmd_bank].push_back(int'(pass_drain.idx[w]));
            drain_entry[pass_drain.idx[w]] = 1'b1;
          end
        end
      end else if (pass_cmd_valid[slot]) begin
        loc = loc_of(pass_cmd_bank, pass_cmd[slot].row, pass_cmd[slot].way);
        expect_read(loc, pass_cmd[slot].op,
                    pass_cmd[slot].op == BANK_READ_WBB ? int'(pass_cmd[slot].wbb_idx) :
                                                         int'(pass_cmd[slot].id));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (wr_cmd_valid[b] && wr_cmd_ready[b]) begin
        id  = int'(wr_cmd[b].id);
        loc = write_loc[id];
        if (!model.exists(loc)) written.push_back(loc);
        model[loc]       = '{data: write_data[id], poison: write_poison[id], flips: '0};
        write_queued[id] = 1'b1;
        write_taken[b]   = 1'b1;
      end
    end

    // Buffer read for a write
    if (dbuf_rd_valid && dbuf_rd_ready) begin
      id = int'(dbuf_rd_id);
      if (!write_queued[id] || write_started[id]) begin
        fail($sformatf("buffer read for ID %0d, which has no queued write", id));
      end else begin
        write_started[id]          = 1'b1;
        data_due[cycle+2]          = id;
        wr_done_due[cycle+4]       = '{valid: 1'b1, bank: loc_bank(write_loc[id]), id: dbuf_rd_id};
      end
    end

    // Read lines
    if (dbuf_wr_valid && dbuf_wr_ready) begin
      id = int'(dbuf_wr.id);
      if (!read_expect.exists(id)) begin
        fail($sformatf("line for ID %0d, which has no read outstanding", id));
      end else begin
        check_line("buffer", id, read_expect[id], dbuf_wr.data, dbuf_wr.poison);
        if (dbuf_wr.src != FILL_ARRAY || dbuf_wr.be != '1)
          fail($sformatf("ID %0d: source %s, byte enables %h", id, dbuf_wr.src.name(), dbuf_wr.be));
        rd_done_due[cycle+1] = '{valid: 1'b1, bank: read_expect[id].bank, id: dbuf_wr.id};
        read_expect.delete(id);
        lines_dbuf++;
      end
    end
    if (wbb_fill_valid && wbb_fill_ready) begin
      id = int'(wbb_fill.idx);
      if (!wbb_expect.exists(id)) begin
        fail($sformatf("line for WBB entry %0d, which has no read outstanding", id));
      end else begin
        check_line("WBB", id, wbb_expect[id], wbb_fill.data, wbb_fill.poison);
        if (drain_entry[id]) check_drain_order(id);
        wbb_expect.delete(id);
        free_wbb.push_back(id);
        lines_wbb++;
      end
    end
  endtask

  // A drain command reads its ways lowest first (section 3.2), and a bank
  // returns its lines in queue order
  function automatic void check_drain_order(int unsigned id);
    logic found;
    found = 1'b0;
    for (int b = 0; b < BANKS && !found; b++) begin
      if (drain_order[b].size() > 0 && drain_order[b][0] == id) begin
        void'(drain_order[b].pop_front());
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("drain line for WBB entry %0d returned out of way order", id));
    drain_entry[id] = 1'b0;
    lines_drain++;
  endfunction

  function automatic void check_line(string where, int unsigned tag, expect_t expected,
                                     logic [LINE_W-1:0] data, logic [GRANULES-1:0] poison);
    if (poison !== expected.poison)
      fail($sformatf("%s line %0d: poison %b, expected %b", where, tag, poison, expected.poison));
    for (int g = 0; g < GRANULES; g++)
      if (!expected.poison[g] && data[g*GRAN_W+:GRAN_W] !== expected.data[g*GRAN_W+:GRAN_W])
        fail($sformatf("%s line %0d granule %0d: %h, expected %h", where, tag, g,
                       data[g*GRAN_W+:GRAN_W], expected.data[g*GRAN_W+:GRAN_W]));
    if (poison != '0) poisoned_lines++;
  endfunction

  // Return arbitration: with both destination registers free every cycle, a
  // bank with a line in its return buffer is served within the bound
  task automatic check_return_wait();
    logic all_busy;
    all_busy = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (!u_dut.bank_return_valid[b]) all_busy = 1'b0;
      if (!fair_on || !u_dut.bank_return_valid[b] || u_dut.bank_return_pop[b]) begin
        wait_q[b] = 0;
      end else begin
        wait_q[b]++;
        if (wait_q[b] > wait_max) wait_max = wait_q[b];
        if (wait_q[b] > ReturnWaitBound)
          fail($sformatf("bank %0d has waited %0d cycles with a line to return", b, wait_q[b]));
      end
    end
    if (fair_on && all_busy) all_returning++;
  endtask

  task automatic step();
    check_pulses();
    drive_inputs();
    #1;
    free_seen = bankq_free;
    drain_free_seen = bank_drain_free;
    check_return_wait();
    take_handshakes();
    @(negedge clk);
    cycle++;
  endtask

  function automatic logic idle();
    return !drain_req && read_expect.size() == 0 && wbb_expect.size() == 0 && (wr_cmd_valid & ~write_taken) == '0 &&
           data_due.size() == 0 && rd_done_due.size() == 0 && wr_done_due.size() == 0 &&
           free_ids.size() == Ids && free_wbb.size() == WbbIds;
  endfunction

  task automatic drain(string phase);
    int unsigned waited;
    writes_on = 1'b0;
    reads_on  = 1'b0;
    waited    = 0;
    while (!idle()) begin
      step();
      waited++;
      if (waited > DrainLimit) $fatal(1, "%s: work still outstanding after %0d cycles", phase, waited);
    end
    repeat (4) step();
    foreach (report_expect[key])
      if (report_expect[key] != 0)
        fail($sformatf("%s: %0d reports missing for key %0h", phase, report_expect[key], key));
    report_expect.delete();
  endtask

  // ===========================================================================
  // Drain behind a write
  // ===========================================================================
  // A write to one way of a drain command enters the bank queue in the same
  // cycle as the drain (the drain goes first and reads the old line) or one
  // to three cycles before it (the drain must read the new line)
  task automatic drain_case(int unsigned lead, row_t row);
    bank_t       bank;
    way_t        target;
    int unsigned id;
    int unsigned waited;
    logic        ahead;
    bank_drain_t regs;

    bank   = bank_t'($urandom_range(BANKS - 1));
    target = way_t'($urandom_range(WAYS - 1));
    regs   = '0;
    regs.ways[target] = 1'b1;
    repeat ($urandom_range(3)) regs.ways[$urandom_range(WAYS - 1)] = 1'b1;
    for (int w = 0; w < WAYS; w++)
      if (regs.ways[w]) regs.idx[w] = WBB_W'(pick(free_wbb));

    id               = pick(free_ids);
    write_data[id]   = random_line();
    write_poison[id] = ($urandom_range(3) == 0) ? GRANULES'(1 << $urandom_range(GRANULES - 1)) : '0;
    write_loc[id]    = loc_of(bank, row, target);
    wr_cmd_valid[bank] = 1'b1;
    wr_cmd[bank]       = '{op: BANK_WRITE, row: row, way: target, id: HOME_ID_W'(id), wbb_idx: '0,
                           quiet: 1'b0};

    drain_req_bank = bank;
    drain_req_cmd  = '{op: BANK_READ_DRAIN, row: row, way: target, id: '0, wbb_idx: '0, quiet: 1'b0};
    drain_req_regs = regs;
    waited         = 0;
    if (lead > 0) begin
      while (!write_queued[id]) begin
        step();
        if (++waited > DrainLimit) $fatal(1, "drain case: write not taken");
      end
      repeat (lead - 1) step();
    end
    drain_req = 1'b1;
    while (drain_req) begin
      ahead = write_queued[id];
      step();
      if (++waited > DrainLimit) $fatal(1, "drain case: drain command not taken");
    end

    // The model takes the write into the line when the queue takes it, so a
    // drain taken after that cycle expects the new line
    if (ahead) drains_behind++;
    else drains_beside++;
    drain("drain");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int unsigned seed;
    int unsigned loc;
    int unsigned flipped[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors             = 0;
    cycle              = 0;
    next_bank          = '0;
    free_seen          = '0;
    write_taken        = '0;
    writes_on          = 1'b0;
    reads_on           = 1'b0;
    full_ready         = 1'b1;
    fair_on            = 1'b0;
    read_percent       = 0;
    write_percent      = 0;
    lines_dbuf         = 0;
    lines_wbb          = 0;
    writes_done        = 0;
    reports_ce         = 0;
    reports_ue         = 0;
    poisoned_lines     = 0;
    all_returning      = 0;
    wait_max           = 0;
    lines_drain        = 0;
    drains_behind      = 0;
    drains_beside      = 0;
    drain_req          = 1'b0;
    drain_free_seen    = '0;
    foreach (drain_entry[idx]) drain_entry[idx] = 1'b0;
    foreach (wait_q[b]) wait_q[b] = 0;
    for (int id = 0; id < Ids; id++) begin
      free_ids.push_back(id);
      write_queued[id]  = 1'b0;
      write_started[id] = 1'b0;
    end
    for (int idx = 0; idx < WbbIds; idx++) free_wbb.push_back(idx);

    rst_n              = 1'b0;
    pass_cmd_valid     = '0;
    pass_cmd_bank      = '0;
    pass_cmd           = '0;
    pass_drain         = '0;
    wr_cmd_valid       = '0;
    wr_cmd             = '0;
    dbuf_rd_ready      = 1'b0;
    dbuf_rd_data_valid = 1'b0;
    dbuf_rd_poison     = '0;
    dbuf_rd_data       = '0;
    dbuf_wr_ready      = 1'b0;
    wbb_fill_ready     = 1'b0;
    sleep_idle         = '0;
    bank_wake          = '0;
    group_gate         = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Locations: six rows of every way in every bank
    for (int b = 0; b < BANKS; b++)
      for (int r = 0; r < 6; r++)
        for (int w = 0; w < WAYS; w++)
          pool.push_back(loc_of(bank_t'(b), row_t'(r == 5 ? ROWS - 1 : r * 37), way_t'(w)));

    // Fill every location once, then more writes at random
    full_ready    = 1'b0;
    writes_on     = 1'b1;
    write_percent = 60;
    while (written.size() < pool.size() || writes_done < FillWrites) step();
    drain("fill");
    $display("fill: %0d writes, %0d locations", writes_done, written.size());

    // Reads into every bank at twice the return rate, destinations always free
    full_ready   = 1'b1;
    fair_on      = 1'b1;
    reads_on     = 1'b1;
    read_percent = 100;
    repeat (StressCycles) step();
    drain("stress");
    fair_on = 1'b0;
    $display("stress: %0d buffer lines, %0d WBB lines, all four banks returning in %0d cycles, longest wait %0d",
             lines_dbuf, lines_wbb, all_returning, wait_max);
    if (all_returning < MinAllReturning)
      fail($sformatf("all four banks held a return in only %0d cycles", all_returning));

    // Single errors, double errors and single errors on stored poison
    for (int n = 0; n < ErrorLines; n++) begin
      int unsigned granule;
      int unsigned first;
      int unsigned tries;
      tries = 0;
      do begin
        loc = written[$urandom_range(written.size() - 1)];
        tries++;
      end while ((model[loc].flips != '0 || (n % 3 == 2 && model[loc].poison == '0)) &&
                 tries < 10000);
      if (tries >= 10000) $fatal(1, "no location left for error %0d", n);
      flipped.push_back(loc);
      granule = $urandom_range(GRANULES - 1);
      if (n % 3 == 2) begin
        while (!model[loc].poison[granule]) granule = (granule + 1) % GRANULES;
      end else begin
        while (model[loc].poison[granule]) granule = (granule + 1) % GRANULES;
      end
      first = $urandom_range(GRAN_CW - 1);
      flip_bit(loc, granule, first);
      model[loc].flips[granule] = 2'd1;
      if (n % 3 == 1) begin
        flip_bit(loc, granule, (first + 1 + $urandom_range(GRAN_CW - 2)) % GRAN_CW);
        model[loc].flips[granule] = 2'd2;
      end
    end
    pool = flipped;
    full_ready   = 1'b0;
    reads_on     = 1'b1;
    read_percent = 50;
    repeat (600) step();
    drain("errors");
    $display("errors: %0d corrected and %0d uncorrectable reports, %0d poisoned lines", reports_ce,
             reports_ue, poisoned_lines);
    if (reports_ce == 0 || reports_ue == 0 || poisoned_lines == 0)
      fail("the error phase gave no corrected or no uncorrectable report or no poisoned line");

    // Reads and writes to a few locations per bank with random backpressure
    // and light sleep
    pool.delete();
    for (int b = 0; b < BANKS; b++)
      for (int w = 0; w < 3; w++) pool.push_back(loc_of(bank_t'(b), row_t'(w * 37), way_t'(w * 5)));
    sleep_idle    = SLEEP_IDLE_W'(3);
    writes_on     = 1'b1;
    reads_on      = 1'b1;
    write_percent = 20;
    read_percent  = 40;
    repeat (MixedCycles) begin
      step();
      if (cycle % 1000 == 0) read_percent = $urandom_range(5, 90);
    end
    drain("mixed");

    // Drain commands behind writes to one of their ways, with the buffer read
    // of the write taken at once or held at random
    sleep_idle = '0;
    for (int n = 0; n < DrainCases; n++) begin
      full_ready = n % 2 == 0;
      drain_case(n % 4, row_t'(n % 5 * 37));
    end
    $display("drain: %0d commands behind a write to their way, %0d beside it, %0d lines", drains_behind,
             drains_beside, lines_drain);
    if (drains_behind == 0 || drains_beside == 0)
      fail("the drain phase queued no drain behind a write or none beside it");

    $display("total: %0d buffer lines, %0d WBB lines, %0d writes, %0d cycles", lines_dbuf, lines_wbb,
             writes_done, cycle);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
