// =============================================================================
// tb_common_clock_reset.sv : clock gate and reset synchronizer test
// =============================================================================

module tb_common_clock_reset;

  localparam int unsigned Cycles = 5000;
  localparam int unsigned Half = 5;

  logic clk;
  logic enable;
  logic test_en;
  logic gated_clk;
  logic rst_n;
  logic sync_rst_n;

  blr_clock_gate u_gate (
      .clk_i    (clk),
      .enable_i (enable),
      .test_en_i(test_en),
      .clk_o    (gated_clk)
  );

  blr_reset_sync u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(sync_rst_n)
  );

  // ===========================================================================
  // Clock gate
  // ===========================================================================
  // The enable that counts is the one present just before the rising edge.
  // Enable also changes while the clock is high, which must not reach the
  // gated clock until the next low phase.
  int unsigned gated_edges;
  int unsigned expected_edges;
  int unsigned high_changes;

  task automatic gate_cycle();
    bit expected;
    // Low phase: enable settles at a random point
    clk = 1'b0;
    #1;
    if (gated_clk !== 1'b0) $fatal(1, "gated clock high while clock is low");
    #1;
    enable  = $urandom_range(1);
    test_en = $urandom_range(7) == 0;
    #(Half - 2);
    expected = enable || test_en;
    clk      = 1'b1;
    #1;
    if (gated_clk !== expected) $fatal(1, "gated clock %b, expected %b", gated_clk, expected);
    if (expected) expected_edges++;
    // High phase: enable toggles, the gated clock must hold
    enable  = !enable;
    test_en = 1'b0;
    high_changes++;
    #1;
    if (gated_clk !== expected)
      $fatal(1, "gated clock glitched to %b in the high phase", gated_clk);
    #(Half - 2);
    if (gated_clk !== expected) $fatal(1, "gated clock %b late in the high phase", gated_clk);
  endtask

  always @(posedge gated_clk) gated_edges++;

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================
  // Counts rising clock edges since rst_n rose
  int unsigned edges_since_release;
  always @(posedge clk) edges_since_release++;


  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    gated_edges    = 0;
    expected_edges = 0;
    high_changes   = 0;
    clk            = 1'b0;
    enable         = 1'b0;
    test_en        = 1'b0;
    rst_n          = 1'b0;

    // Clock gate from random latch state
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) gate_cycle();
    if (gated_edges != expected_edges)
      $fatal(1, "%0d gated edges, expected %0d", gated_edges, expected_edges);
    $display("clock gate: %0d of %0d cycles passed, %0d high-phase enable changes", gated_edges,
             Cycles, high_changes);

    // Reset synchronizer: release at random points, assert in mid-cycle
    for (int unsigned trial = 0; trial < 200; trial++) begin
      int unsigned release_offset;
      int unsigned assert_offset;
      int unsigned hold_cycles;
      release_offset = $urandom_range(1, 2 * Half - 1);
      assert_offset  = $urandom_range(1, 2 * Half - 1);
      hold_cycles    = $urandom_range(0, 5);

      // Reset held low for a few edges, output low throughout
      repeat (2) begin
        clk = 1'b1;
        #Half;
        clk = 1'b0;
        #Half;
        if (sync_rst_n !== 1'b0) $fatal(1, "reset output high while input is low");
      end

      // Release away from the edge; the output rises at the second edge
      #(release_offset);
      rst_n = 1'b1;
      edges_since_release = 0;
      #(2 * Half - release_offset);
      while (edges_since_release < 2 + hold_cycles) begin
        clk = 1'b1;
        #1;
        if (edges_since_release < 2 && sync_rst_n !== 1'b0)
          $fatal(1, "reset released after %0d edges", edges_since_release);
        if (edges_since_release >= 2 && sync_rst_n !== 1'b1)
          $fatal(1, "reset still low after %0d edges", edges_since_release);
        #(Half - 1);
        clk = 1'b0;
        #Half;
      end

      // Assert in mid-cycle, in either clock phase
      if (assert_offset < Half) begin
        #(assert_offset);
      end else begin
        clk = 1'b1;
        #(assert_offset - Half + 1);
      end
      rst_n = 1'b0;
      #1;
      if (sync_rst_n !== 1'b0) $fatal(1, "reset output did not fall with the input");
      clk = 1'b0;
      #Half;
    end
    $display("reset synchronizer: 200 release and assert trials");
    $display("TEST PASSED");
    $finish;
  end

endmodule
