// =============================================================================
// tb_common_arb.sv : arbiter and encoder test against behavioural models
// =============================================================================

module tb_common_arb;

  localparam int unsigned Checkers = 12;
  localparam int unsigned WatchdogCycles = 30000;

  logic                clk;
  logic [Checkers-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Round robin
  // ===========================================================================
  tb_rr_arb_check #(
      .N     (1),
      .STREAM(1)
  ) u_arb1 (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_rr_arb_check #(
      .N     (5),
      .STREAM(2)
  ) u_arb5 (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_rr_arb_check #(
      .N     (16),
      .STREAM(3)
  ) u_arb16 (
      .clk_i (clk),
      .done_o(done[2])
  );

  tb_rr_arb_check #(
      .N     (13),
      .GROUP (4),
      .STREAM(4)
  ) u_arb13 (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_rr_arb_check #(
      .N     (112),
      .STREAM(5)
  ) u_arb112 (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_rr_arb_check #(
      .N     (96),
      .GROUP (16),
      .STREAM(6)
  ) u_arb96 (
      .clk_i (clk),
      .done_o(done[5])
  );

  // ===========================================================================
  // Priority encoder
  // ===========================================================================
  tb_prio_enc_check #(
      .N     (1),
      .STREAM(7)
  ) u_enc1 (
      .done_o(done[6])
  );

  tb_prio_enc_check #(
      .N     (7),
      .GROUP (3),
      .STREAM(8)
  ) u_enc7 (
      .done_o(done[7])
  );

  tb_prio_enc_check #(
      .N     (12),
      .STREAM(9)
  ) u_enc12 (
      .done_o(done[8])
  );

  tb_prio_enc_check #(
      .N     (14),
      .GROUP (4),
      .STREAM(10)
  ) u_enc14 (
      .done_o(done[9])
  );

  tb_prio_enc_check #(
      .N     (112),
      .STREAM(11)
  ) u_enc112 (
      .done_o(done[10])
  );

  tb_prio_enc_check #(
      .N     (48),
      .GROUP (5),
      .STREAM(12)
  ) u_enc48 (
      .done_o(done[11])
  );

  initial begin
    int unsigned cycles;
    cycles = 0;
    @(posedge clk);
    while (done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) $fatal(1, "watchdog: checkers done %b", done);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
