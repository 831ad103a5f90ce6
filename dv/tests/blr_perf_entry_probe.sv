// =============================================================================
// blr_perf_entry_probe.sv : tracker states and life by phase
// =============================================================================

// Bound into every blr_tracker_entry of the four-slice testbench
module blr_perf_entry_probe
  import blr_pkg::*;
  import blr_tracker_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input trk_state_e state_i,
    input res_e       sleep_res_i,
    input logic       ack_i
);

  int slice = -1;
  int index = -1;

  longint alloc_at;
  longint pass_at;
  longint data_at;
  longint ack_at;
  trk_state_e last_state = TRK_FREE;

  initial begin
    string path = $sformatf("%m");
    slice = blr_tb_pkg::slice_of_path(path);
    for (int i = 0; i + 6 < path.len(); i++)
      if (path.substr(i, i + 5) == "g_trk[") begin
        index = 0;
        for (int j = i + 6; j < path.len() && path.getc(j) != "]"; j++)
          index = index * 10 + int'(path.getc(j) - "0");
      end
  end

  // ===========================================================================
  // Current state, for setup messages
  // ===========================================================================
  always @(posedge clk_i)
    if (slice >= 0 && index >= 0 && rst_ni === 1'b1) begin
      blr_test_pkg::rw_trk_state[slice][index] = int'(state_i);
      blr_test_pkg::rw_trk_res[slice][index]   = int'(sleep_res_i);
    end

  // ===========================================================================
  // State occupancy
  // ===========================================================================
  always @(posedge clk_i)
    if (slice >= 0 && rst_ni === 1'b1 && blr_test_pkg::perf_on)
      blr_test_pkg::perf_state[slice][state_i]++;

  // ===========================================================================
  // Life by phase
  // ===========================================================================
  // A tracker is counted when it retires inside the window. The memory phases
  // come from the AR and last R beat that the slice probe stamped with this
  // tracker's home ID, so only read misses fill them.
  always @(posedge clk_i) begin
    if (slice >= 0 && index >= 0 && rst_ni === 1'b1) begin
      longint now;
      now = blr_tb_pkg::tb_cycle;
      if (last_state == TRK_FREE && state_i != TRK_FREE) begin
        alloc_at = now;
        pass_at  = -1;
        data_at  = -1;
        ack_at   = -1;
        blr_test_pkg::perf_ar_at[slice][index] = -1;
        blr_test_pkg::perf_r_at[slice][index]  = -1;
      end
      if (last_state == TRK_PASS && state_i == TRK_GATHER) pass_at = now;
      if (last_state == TRK_RESPOND && state_i != TRK_RESPOND) data_at = now;
      if (ack_i) ack_at = now;
      if (last_state != TRK_FREE && state_i == TRK_FREE && blr_test_pkg::perf_on)
        blr_test_pkg::perf_life_add(slice, alloc_at, pass_at,
                                    blr_test_pkg::perf_ar_at[slice][index],
                                    blr_test_pkg::perf_r_at[slice][index], data_at, ack_at,
                                    now);
      last_state = state_i;
    end else begin
      last_state = TRK_FREE;
    end
  end

endmodule
