// =============================================================================
// tb_common_ram.sv : RAM wrapper test, simulation model view
// =============================================================================

module tb_common_ram;

  localparam int unsigned Checkers = 8;
  localparam int unsigned WatchdogCycles = 40000;

  logic                clk;
  logic [Checkers-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Instances at the slice's array sizes
  // ===========================================================================
  tb_ram_sp_check #(
      .DEPTH (16),
      .WIDTH (32),
      .STREAM(1)
  ) u_sp_flop (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_ram_sp_check #(
      .DEPTH (512),
      .WIDTH (752),
      .STREAM(2)
  ) u_sp_tag (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_ram_sp_check #(
      .DEPTH (2048),
      .WIDTH (576),
      .STREAM(3)
  ) u_sp_data (
      .clk_i (clk),
      .done_o(done[2])
  );

  tb_ram_1r1w_check #(
      .DEPTH (56),
      .WIDTH (584),
      .STREAM(4)
  ) u_1r1w_dbuf (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_ram_1r1w_check #(
      .DEPTH (96),
      .WIDTH (37),
      .STREAM(5)
  ) u_1r1w_payload (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_ram_1r1w_check #(
      .DEPTH (16),
      .WIDTH (520),
      .STREAM(6)
  ) u_1r1w_wbb (
      .clk_i (clk),
      .done_o(done[5])
  );

  tb_ram_1r1w_check #(
      .DEPTH(2),
      .WIDTH(1),
      .CHECK_LOSS(1'b0),
      .STREAM(7)
  ) u_1r1w_tiny (
      .clk_i (clk),
      .done_o(done[6])
  );

  // Backdoor
  tb_ram_backdoor_check #(
      .DEPTH (24),
      .WIDTH (70),
      .STREAM(8)
  ) u_backdoor (
      .clk_i (clk),
      .done_o(done[7])
  );

  // ===========================================================================
  // Watchdog and verdict
  // ===========================================================================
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
