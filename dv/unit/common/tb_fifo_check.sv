// =============================================================================
// tb_fifo_check.sv : random checker for one blr_fifo instance
// =============================================================================

module tb_fifo_check #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned STREAM = 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic              rst_n;
  logic              in_valid;
  logic              in_ready;
  logic [ WIDTH-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  blr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ===========================================================================
  // Queue model
  // ===========================================================================
  logic        [WIDTH-1:0] model       [$];
  bit                      after_reset;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_cycles;
  int unsigned             both_cycles;
  int unsigned             resets;

  function automatic logic [WIDTH-1:0] random_value();
    logic [WIDTH-1:0] value;
    for (int unsigned position = 0; position < WIDTH; position++) value[position] = 1'($urandom());
    return value;
  endfunction

  // Outputs between edges against the model, then the transfer at the edge
  task automatic check_and_step();
    bit expected_ready;
    bit push;
    bit pop;
    expected_ready = !after_reset && model.size() < DEPTH;
    if (in_ready !== expected_ready)
      $fatal(
          1, "%m: ready %b, expected %b with %0d queued", in_ready, expected_ready, model.size()
      );
    if (out_valid !== (model.size() != 0))
      $fatal(1, "%m: valid %b with %0d queued", out_valid, model.size());
    if (count !== CountW'(model.size()))
      $fatal(1, "%m: count %0d, expected %0d", count, model.size());
    if (model.size() != 0 && out_data !== model[0])
      $fatal(1, "%m: head %h, expected %h", out_data, model[0]);
    push = in_valid && expected_ready;
    pop  = out_ready && model.size() != 0;
    if (model.size() == DEPTH) full_cycles++;
    if (push && pop) both_cycles++;
    @(posedge clk_i);
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back(in_data);
      pushes++;
    end
    after_reset = 1'b0;
    #1;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin : stimulus
    int unsigned seed;
    int unsigned push_bias;
    int unsigned pop_bias;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));
    done_o      = 1'b0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    both_cycles = 0;
    resets      = 0;
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    rst_n       = 1'b1;
    after_reset = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Rates change every 500 cycles to reach full and empty
      if (cycle % 500 == 0) begin
        push_bias = $urandom_range(9);
        pop_bias  = $urandom_range(9);
      end

      // Reset in traffic, away from the edge, with a push offered in the
      // first cycle after it
      if (cycle % 4999 == 4998) begin
        rst_n = 1'b0;
        #1;
        if (in_ready !== 1'b0 || out_valid !== 1'b0 || count !== '0)
          $fatal(1, "%m: outputs not cleared by reset");
        model.delete();
        repeat (2) @(posedge clk_i);
        #2;
        rst_n       = 1'b1;
        after_reset = 1'b1;
        resets++;
        in_valid  = 1'b1;
        in_data   = random_value();
        out_ready = 1'b1;
        check_and_step();
        continue;
      end

      in_valid  = $urandom_range(9) < push_bias;
      in_data   = random_value();
      out_ready = $urandom_range(9) < pop_bias;
      check_and_step();
    end

    if (pushes < CYCLES / 10 || full_cycles == 0 || resets == 0 || (DEPTH > 1 && both_cycles == 0))
      $fatal(
          1,
          "%m: weak run: %0d pushes, %0d full cycles, %0d push-pop cycles, %0d resets",
          pushes,
          full_cycles,
          both_cycles,
          resets
      );
    $display("%m: depth %0d, %0d pushes, %0d pops, %0d full cycles, %0d push-pop cycles", DEPTH,
             pushes, pops, full_cycles, both_cycles);
    done_o = 1'b1;
  end

endmodule
