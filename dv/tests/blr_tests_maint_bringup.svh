// =============================================================================
// blr_tests_maint_bringup.svh : maintenance command bring-up smoke
// =============================================================================

class blr_test_maint_bringup extends blr_test;
  localparam int unsigned MaintDoneBit = 3;
  localparam int unsigned BusyBit = 31;

  // ===========================================================================
  // Register helpers
  // ===========================================================================
  task run_command(int unsigned s, logic [31:0] cmd, string what);
    logic [31:0] d;
    longint t0;
    env.apb[s].write(IRQ_STATUS_OFFSET, 32'h1 << MaintDoneBit);
    env.apb[s].write(MAINT_CMD_OFFSET, cmd);
    t0 = tb_cycle;
    do begin
      env.apb[s].read(MAINT_CMD_OFFSET, d);
      if (tb_cycle - t0 > 400000) begin
        tb_error($sformatf("slice %0d: %s still busy after 400000 cycles", s, what));
        return;
      end
    end while (d[BusyBit]);
    env.apb[s].read(IRQ_STATUS_OFFSET, d);
    check(d[MaintDoneBit], $sformatf("slice %0d: %s ended without IRQ_STATUS[3]", s, what));
  endtask

  task read_occ(int unsigned s, output int unsigned occ[PARTS]);
    logic [31:0] d;
    for (int p = 0; p < PARTS; p++) begin
      env.apb[s].read(PART_OCC_OFFSET + 12'(PART_OCC_STRIDE * p), d);
      occ[p] = d;
    end
  endtask

  function int unsigned total(int unsigned occ[PARTS]);
    int unsigned sum = 0;
    foreach (occ[p]) sum += occ[p];
    return sum;
  endfunction

  function void expect_memory(line_addr_t la, string what);
    int unsigned s = cfg.slice_of(la);
    check(env.mem[s].peek(la) === env.sb.get(la).data,
          $sformatf("%s: memory does not hold the newest data of 0x%011h", what, la));
  endfunction

  // ===========================================================================
  // Body
  // ===========================================================================
  virtual task body();
    line_addr_t written[4][$];
    line_addr_t held[4][$];
    int unsigned occ_before[PARTS], occ_after[PARTS];
    line_addr_t la;
    set_t set;
    int part;
    start();

    // Dirty LLC lines from full I/O writes, and clean lines held by clusters
    for (int s = 0; s < 4; s++) begin
      for (int n = 0; n < 24; n++) begin
        la = line_of(s, 200 + n);
        written[s].push_back(la);
        io_write(la, '1, -1, 0);
      end
      for (int c = 0; c < 4; c++) begin
        la = line_of(s, 300 + c);
        held[s].push_back(la);
        load(c + 4 * s, la);
      end
    end
    foreach (written[s]) foreach (written[s][n]) io_wait(written[s][n]);
    env.cycles(200);

    // By address
    la = written[0][0];
    read_occ(0, occ_before);
    env.apb[0].write(MAINT_ADDR_LO_OFFSET, la[31:0]);
    env.apb[0].write(MAINT_ADDR_HI_OFFSET, 32'(la[LA_W-1:32]));
    run_command(0, 32'd1, "clean and invalidate by address");
    read_occ(0, occ_after);
    check(total(occ_after) + 1 == total(occ_before), "by address: PART_OCC did not drop by one");
    expect_memory(la, "by address");

    // By set and way, every way of the set of one written line
    la  = written[1][0];
    set = set_of(la);
    read_occ(1, occ_before);
    for (int w = 0; w < WAYS; w++) begin
      env.apb[1].write(MAINT_ADDR_HI_OFFSET, (32'(set) << 16) | (32'(w) << 28));
      run_command(1, 32'd2, $sformatf("clean and invalidate set %0d way %0d", set, w));
    end
    read_occ(1, occ_after);
    check(total(occ_after) < total(occ_before), "by set and way: PART_OCC did not drop");
    expect_memory(la, "by set and way");

    // By partition: the first partition with lines in slice 2
    read_occ(2, occ_before);
    part = -1;
    for (int p = PARTS - 1; p >= 0; p--) if (occ_before[p] != 0) part = p;
    check(part >= 0, "slice 2 holds no line");
    if (part >= 0) begin
      run_command(2, 32'd3 | (32'(part) << 8), $sformatf("clean and invalidate partition %0d", part));
      read_occ(2, occ_after);
      for (int p = 0; p < PARTS; p++) begin
        if (p == part) check(occ_after[p] == 0, "by partition: lines of the partition remain");
        else check(occ_after[p] == occ_before[p], "by partition: another partition changed");
      end
    end

    // Full flush of every slice. The operation ends with its walk, and the
    // BIs it created finish afterwards.
    for (int s = 0; s < 4; s++) begin
      run_command(s, 32'd4, "full flush");
      env.wait_quiet();
      read_occ(s, occ_after);
      check(total(occ_after) == 0, $sformatf("slice %0d: lines remain after the full flush", s));
      foreach (written[s][n]) expect_memory(written[s][n], "full flush");
      foreach (held[s][c]) expect_state(c + 4 * s, held[s][c], ST_I, "after the full flush");
    end
    env.final_check();
  endtask
endclass
