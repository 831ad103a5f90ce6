// =============================================================================
// blr_perf_entry_probe.sv : tracker state occupancy for the throughput tests
// =============================================================================

// Bound into every blr_tracker_entry of the four-slice testbench
module blr_perf_entry_probe
  import blr_tracker_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input trk_state_e state_i
);

  int slice = -1;

  initial begin
    string path = $sformatf("%m");
    for (int i = 0; i + 9 < path.len(); i++)
      if (path.substr(i, i + 7) == "g_slice[") slice = path.getc(i + 8) - "0";
  end

  always @(posedge clk_i)
    if (slice >= 0 && rst_ni === 1'b1 && blr_test_pkg::perf_on)
      blr_test_pkg::perf_state[slice][state_i]++;

endmodule
