// =============================================================================
// tb_common_fifo.sv : FIFO test against a queue model
// =============================================================================

module tb_common_fifo;

  localparam int unsigned Checkers = 6;
  localparam int unsigned WatchdogCycles = 30000;

  logic                clk;
  logic [Checkers-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_fifo_check #(
      .WIDTH (8),
      .DEPTH (1),
      .STREAM(1)
  ) u_depth1 (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_fifo_check #(
      .WIDTH (1),
      .DEPTH (2),
      .STREAM(2)
  ) u_depth2 (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_fifo_check #(
      .WIDTH (16),
      .DEPTH (3),
      .STREAM(3)
  ) u_depth3 (
      .clk_i (clk),
      .done_o(done[2])
  );

  tb_fifo_check #(
      .WIDTH (33),
      .DEPTH (4),
      .STREAM(4)
  ) u_depth4 (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_fifo_check #(
      .WIDTH (70),
      .DEPTH (7),
      .STREAM(5)
  ) u_depth7 (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_fifo_check #(
      .WIDTH (600),
      .DEPTH (16),
      .STREAM(6)
  ) u_depth16 (
      .clk_i (clk),
      .done_o(done[5])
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
