// =============================================================================
// tb_rr_arb_check.sv : random checker for one blr_rr_arb instance
// =============================================================================

module tb_rr_arb_check #(
    parameter int unsigned N      = 8,
    parameter int unsigned GROUP  = 8,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned STREAM = 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic              rst_n;
  logic [     N-1:0] req;
  logic              advance;
  logic [     N-1:0] grant;
  logic [IndexW-1:0] grant_index;
  logic              grant_valid;

  blr_rr_arb #(
      .N    (N),
      .GROUP(GROUP)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_i        (req),
      .advance_i    (advance),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // ===========================================================================
  // Behavioural round robin
  // ===========================================================================
  // last is the index granted at the last advance. The search starts just
  // above it and wraps, so index 0 goes first after reset.
  int unsigned last;
  int unsigned grants[N];

  function automatic int model_pick(input logic [N-1:0] requests);
    for (int unsigned offset = 1; offset <= N; offset++) begin
      int unsigned index;
      index = (last + offset) % N;
      if (requests[index]) return index;
    end
    return -1;
  endfunction

  function automatic logic [N-1:0] random_requests(input int unsigned density);
    logic [N-1:0] value;
    for (int unsigned index = 0; index < N; index++) value[index] = $urandom_range(99) < density;
    return value;
  endfunction

  task automatic check();
    int expected;
    expected = model_pick(req);
    if (expected < 0) begin
      if (grant_valid !== 1'b0 || grant !== '0) $fatal(1, "%m: grant %h without requests", grant);
    end else begin
      if (grant_valid !== 1'b1 || grant !== (N'(1) << expected) ||
          grant_index !== IndexW'(expected))
        $fatal(
            1,
            "%m: req %h last %0d granted %h index %0d, expected %0d",
            req,
            last,
            grant,
            grant_index,
            expected
        );
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin : stimulus
    int unsigned seed;
    int unsigned density;
    int          picked;
    int unsigned held_cycles;
    int unsigned resets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));
    done_o      = 1'b0;
    last        = N - 1;
    held_cycles = 0;
    resets      = 0;
    density     = 50;
    for (int unsigned index = 0; index < N; index++) grants[index] = 0;
    req     = '0;
    advance = 1'b0;
    rst_n   = 1'b0;
    repeat (2) @(posedge clk_i);
    #1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) density = $urandom_range(100);

      // Reset in traffic, then a request set in the first cycle after it
      if (cycle % 6007 == 6006) begin
        rst_n = 1'b0;
        #1;
        last = N - 1;
        @(posedge clk_i);
        #2;
        rst_n = 1'b1;
        resets++;
      end

      // All requesters held high: every one is served within N grants
      if (cycle % 3000 < N && cycle >= 3000) begin
        req = '1;
        held_cycles++;
      end else begin
        req = random_requests(density);
      end
      advance = $urandom_range(9) < 8;
      #1;
      check();
      picked = model_pick(req);
      @(posedge clk_i);
      if (advance && picked >= 0) begin
        last = picked;
        grants[picked]++;
      end
      #1;
    end

    for (int unsigned index = 0; index < N; index++) begin
      if (grants[index] == 0) $fatal(1, "%m: requester %0d never granted", index);
    end
    if (resets == 0 || held_cycles == 0) $fatal(1, "%m: weak run");
    $display("%m: N %0d group %0d, %0d cycles checked", N, GROUP, CYCLES);
    done_o = 1'b1;
  end

endmodule
