// =============================================================================
// blr_ram_probe.sv : enable counts of the data-array RAM wrappers
// =============================================================================

// Bound into every blr_ram_sp. Only the data way groups (LINE_CW wide) report,
// under the slice index taken from the instance path.
module blr_ram_probe
  import blr_pkg::*;
#(
  parameter int unsigned WIDTH = 32
) (
  input logic             clk_i,
  input longint unsigned  access_count,
  input longint unsigned  read_count,
  input longint unsigned  write_count
);

  int id = -1;

  initial begin
    string path = $sformatf("%m");
    int    slice = -1;
    slice = blr_tb_pkg::slice_of_path(path);
    if (WIDTH == LINE_CW && slice >= 0) id = blr_tb_pkg::probe_register(slice);
  end

  // Copy on every change of the counts. The wrapper clock is the gated bank
  // clock, so an edge-triggered copy would miss the last access before the
  // gate closes until the bank is next clocked.
  always @(read_count or write_count)
    if (id >= 0) begin
      blr_tb_pkg::probe_reads[id]  = read_count;
      blr_tb_pkg::probe_writes[id] = write_count;
    end

endmodule
