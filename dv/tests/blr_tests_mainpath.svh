// =============================================================================
// blr_tests_mainpath.svh : partition monitor tests
// =============================================================================

// =============================================================================
// Bandwidth and occupancy monitors
// =============================================================================
// Reads, no-allocate writes, WriteBacks that miss and dirty victims of known
// partitions on slice 0. Each monitor is checked against the stimulus, and
// the sums of the bandwidth monitors against the memory model's own transfer
// counts. A WriteBack carries the PartID of the request that filled the line.
class blr_test_part_bw extends blr_test;
  localparam int unsigned LinesPerCluster = 4;
  localparam int unsigned NoAllocLines = 3;
  localparam int unsigned VictimLines = 4;
  localparam int unsigned WriteBackLines = 3;

  int unsigned exp_rd[PARTS];
  int unsigned exp_wr[PARTS];
  int unsigned exp_occ[PARTS];

  task settle();
    env.wait_quiet();
    env.cycles(500);
  endtask

  task check_monitors(string phase);
    logic [31:0] d;
    longint      rd_sum = 0;
    longint      wr_sum = 0;
    for (int p = 0; p < PARTS; p++) begin
      env.apb[0].read(PART_BW_RD_OFFSET + 12'(PART_BW_RD_STRIDE * p), d);
      rd_sum += d;
      check(d == exp_rd[p], $sformatf("%s: PART_BW_RD[%0d] reads %0d, expected %0d", phase, p, d,
                                      exp_rd[p]));
      env.apb[0].read(PART_BW_WR_OFFSET + 12'(PART_BW_WR_STRIDE * p), d);
      wr_sum += d;
      check(d == exp_wr[p], $sformatf("%s: PART_BW_WR[%0d] reads %0d, expected %0d", phase, p, d,
                                      exp_wr[p]));
      env.apb[0].read(PART_OCC_OFFSET + 12'(PART_OCC_STRIDE * p), d);
      check(d == exp_occ[p], $sformatf("%s: PART_OCC[%0d] reads %0d, expected %0d", phase, p, d,
                                       exp_occ[p]));
    end
    check(rd_sum == env.mem[0].reads, $sformatf("%s: PART_BW_RD sums to %0d, memory saw %0d reads",
                                                phase, rd_sum, env.mem[0].reads));
    check(wr_sum == env.mem[0].writes, $sformatf(
          "%s: PART_BW_WR sums to %0d, memory saw %0d writes", phase, wr_sum, env.mem[0].writes));
  endtask

  virtual task body();
    line_addr_t q[$];
    start();

    // Read misses of clusters 0 to 3, each in its own partition
    for (int c = 0; c < 4; c++) begin
      lines_in_set(0, set_t'(300 + c), LinesPerCluster, q);
      foreach (q[i]) load(c, q[i]);
      exp_rd[c] += LinesPerCluster;
      exp_occ[c] += LinesPerCluster;
    end
    settle();
    check_monitors("read misses");

    // Full WriteUniques of the I/O agent (partition 1) that miss with
    // allocation off go to memory
    env.apb[0].write(CTRL_OFFSET, 32'h2);
    lines_in_set(0, set_t'(400), NoAllocLines, q);
    foreach (q[i]) io_write(q[i], '1);
    exp_wr[1] += NoAllocLines;
    settle();
    check_monitors("no-allocate writes");

    // Stores of clusters 2 and 3 with allocation off, then their WriteBacks,
    // which miss and go to memory in the cluster's own partition
    for (int c = 2; c < 4; c++) begin
      lines_in_set(0, set_t'(420 + c), WriteBackLines, q);
      foreach (q[i]) begin
        store(c, q[i]);
        evict(c, q[i]);
      end
      exp_rd[c] += WriteBackLines;
      exp_wr[c] += WriteBackLines;
    end
    settle();
    env.apb[0].write(CTRL_OFFSET, 32'h3);
    check_monitors("WriteBacks that miss");

    // Dirty lines of partition 0 in ways 0 to 3, then replaced by partition 1.
    // Every old line has RRPV 0 after its write-back hit and every new line
    // is inserted at RRPV 2, so each fill takes one old line. The slice may
    // pass a WriteBack after a later request for another line of the set, so
    // every WriteBack is let finish before the new lines are read.
    env.apb[0].write(PART_MASK_OFFSET, 32'h0000_000F);
    env.apb[0].write(PART_MASK_OFFSET + 12'(PART_MASK_STRIDE * 1), 32'h0000_000F);
    lines_in_set(0, set_t'(500), VictimLines, q);
    foreach (q[i]) begin
      store(0, q[i]);
      evict(0, q[i]);
    end
    exp_rd[0] += VictimLines;
    settle();
    lines_in_set(0, set_t'(500), VictimLines, q, 16'h6000);
    foreach (q[i]) load(1, q[i]);
    exp_rd[1] += VictimLines;
    exp_wr[0] += VictimLines;
    exp_occ[1] += VictimLines;
    settle();
    check_monitors("dirty victims");

    env.apb[0].write(PART_MASK_OFFSET, 32'h0000_FFFF);
    env.apb[0].write(PART_MASK_OFFSET + 12'(PART_MASK_STRIDE * 1), 32'h0000_FFFF);
    env.final_check();
  endtask
endclass
