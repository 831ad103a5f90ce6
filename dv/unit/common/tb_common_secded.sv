// =============================================================================
// tb_common_secded.sv : SECDED test at granule, tag, SF and other widths
// =============================================================================

module tb_common_secded;

  localparam int unsigned Checkers = 8;

  logic [Checkers-1:0] done;

  tb_secded_check #(
      .DATA_W(blr_pkg::GRAN_W),
      .KIND  (3),
      .STREAM(1)
  ) u_granule (
      .done_o(done[0])
  );

  tb_secded_check #(
      .DATA_W(blr_pkg::TAG_ENTRY_W),
      .KIND  (1),
      .STREAM(2)
  ) u_tag (
      .done_o(done[1])
  );

  tb_secded_check #(
      .DATA_W(blr_pkg::SF_ENTRY_W),
      .KIND  (2),
      .STREAM(3)
  ) u_sf (
      .done_o(done[2])
  );

  tb_secded_check #(
      .DATA_W(64),
      .STREAM(4)
  ) u_generic64 (
      .done_o(done[3])
  );

  tb_secded_check #(
      .DATA_W(1),
      .STREAM(5)
  ) u_generic1 (
      .done_o(done[4])
  );

  tb_secded_check #(
      .DATA_W(11),
      .STREAM(6)
  ) u_generic11 (
      .done_o(done[5])
  );

  tb_secded_check #(
      .DATA_W(26),
      .STREAM(7)
  ) u_generic26 (
      .done_o(done[6])
  );

  tb_secded_check #(
      .DATA_W(120),
      .WORDS (2),
      .STREAM(8)
  ) u_generic120 (
      .done_o(done[7])
  );

  initial begin
    #1;
    wait (done == '1);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog in simulated time, since there is no clock
  initial begin
    #100000000;
    $fatal(1, "watchdog: checkers done %b", done);
  end

endmodule
