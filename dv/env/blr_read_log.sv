// =============================================================================
// blr_read_log.sv : data-array reads and writes at the wrapper ports
// =============================================================================

// Bound into every blr_ram_sp. Only the data way groups (four rows per set
// of a bank, LINE_CW wide) report. The slice comes from g_slice[n] in the
// instance path, and the bank and group are the last two indices.
module blr_read_log
  import blr_pkg::*;
#(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk_i,
  input logic              req_i,
  input logic              we_i,
  input logic [ADDR_W-1:0] addr_i
);

  localparam bit IS_DATA = (WIDTH == LINE_CW) && (DEPTH == ROWS * 4);

  int slice = -1;
  int bank  = -1;
  int group = -1;

  initial begin
    string path = $sformatf("%m");
    int    index[$];
    slice = blr_tb_pkg::slice_of_path(path);
    for (int i = 0; i + 2 < path.len(); i++)
      if (path.getc(i) == "[" && path.getc(i + 2) == "]" && path.getc(i + 1) >= "0"
          && path.getc(i + 1) <= "9")
        index.push_back(path.getc(i + 1) - "0");
    if (IS_DATA && slice >= 0 && index.size() >= 3) begin
      bank  = index[index.size()-2];
      group = index[index.size()-1];
    end
  end

  if (IS_DATA) begin : g_data
    always @(posedge clk_i)
      if (group >= 0 && req_i === 1'b1) begin
        if (we_i === 1'b1) blr_tb_pkg::data_write_seen(slice, bank, group, int'(addr_i));
        else if (we_i === 1'b0) blr_tb_pkg::data_read_seen(slice, bank, group, int'(addr_i));
      end
  end

endmodule
