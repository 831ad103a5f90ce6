// =============================================================================
// tb_prio_enc_check.sv : priority encoder and one-hot encoder checker
// =============================================================================

module tb_prio_enc_check #(
    parameter int unsigned N       = 8,
    parameter int unsigned GROUP   = 8,
    parameter int unsigned SAMPLES = 20000,
    parameter int unsigned STREAM  = 1
) (
    output logic done_o
);

  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1;
  localparam bit Exhaustive = N <= 14;

  logic [     N-1:0] value;
  logic [     N-1:0] onehot;
  logic [IndexW-1:0] index;
  logic              valid;
  logic [IndexW-1:0] bin;

  blr_prio_enc #(
      .N    (N),
      .GROUP(GROUP)
  ) u_dut (
      .in_i    (value),
      .onehot_o(onehot),
      .index_o (index),
      .valid_o (valid)
  );

  blr_onehot_to_bin #(
      .N(N)
  ) u_bin (
      .onehot_i(N'(1) << index),
      .bin_o   (bin)
  );

  task automatic check();
    int lowest;
    #1;
    lowest = -1;
    for (int position = N - 1; position >= 0; position--) begin
      if (value[position]) lowest = position;
    end
    if (lowest < 0) begin
      if (valid !== 1'b0 || onehot !== '0) $fatal(1, "%m: %h gives %h", value, onehot);
    end else begin
      if (valid !== 1'b1 || onehot !== (N'(1) << lowest) || index !== IndexW'(lowest))
        $fatal(1, "%m: %h gives %h index %0d, expected %0d", value, onehot, index, lowest);
      if (bin !== index) $fatal(1, "%m: one-hot of %0d encodes as %0d", index, bin);
    end
  endtask

  initial begin : stimulus
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));
    done_o = 1'b0;
    if (Exhaustive) begin
      for (longint unsigned pattern = 0; pattern < (64'd1 << N); pattern++) begin
        value = N'(pattern);
        check();
      end
    end else begin
      // Every single bit, then random words of varied density
      value = '0;
      check();
      for (int unsigned position = 0; position < N; position++) begin
        value = N'(1) << position;
        check();
      end
      for (int unsigned sample = 0; sample < SAMPLES; sample ++) begin
        int unsigned density;
        int unsigned floor;
        density = $urandom_range(1, 60);
        floor   = $urandom_range(N - 1);
        for (int unsigned position = 0; position < N; position++) begin
          value[position] = position >= floor && $urandom_range(99) < density;
        end
        check();
      end
    end
    if (Exhaustive) $display("%m: N %0d group %0d checked exhaustively", N, GROUP);
    else $display("%m: N %0d group %0d checked on %0d random words", N, GROUP, SAMPLES);
    done_o = 1'b1;
  end

endmodule
