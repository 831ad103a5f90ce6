// =============================================================================
// blr_unit_tb.svh : random line and watchdog of the unit testbenches
// =============================================================================

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int word = 0; word < LINE_W / 32; word++) line[word*32+:32] = $urandom();
    return line;
  endfunction

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog");
  end
