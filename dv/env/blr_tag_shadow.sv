// =============================================================================
// blr_tag_shadow.sv : shadow of tag and SF rows from wrapper writes
// =============================================================================

// Bound into every blr_ram_sp. Only the tag and SF banks (one row per set of
// a bank, TAG_ROW_W or SF_ROW_W wide) and the data way groups (four rows per
// set of a bank, LINE_CW wide) report. The rows are rebuilt from the writes
// at the wrapper ports, so nothing inside the RAM model is read. The slice
// comes from g_slice[n] in the instance path. The bank is the last index in
// the path of a tag or SF bank, and the data group's bank and group are the
// last two.
module blr_tag_shadow
  import blr_pkg::*;
#(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk_i,
  input logic              req_i,
  input logic              we_i,
  input logic [ADDR_W-1:0] addr_i,
  input logic [WIDTH-1:0]  wdata_i
);

  localparam bit IS_TAG = (WIDTH == TAG_ROW_W) && (DEPTH == ROWS);
  localparam bit IS_SF  = (WIDTH == SF_ROW_W) && (DEPTH == ROWS);
  localparam bit IS_DATA = (WIDTH == LINE_CW) && (DEPTH == ROWS * 4);

  int slice = -1;
  int bank  = -1;
  int group = -1;

  initial begin
    string path = $sformatf("%m");
    int    index[$];
    for (int i = 0; i + 9 < path.len(); i++)
      if (path.substr(i, i + 7) == "g_slice[") slice = path.getc(i + 8) - "0";
    for (int i = 0; i + 2 < path.len(); i++)
      if (path.getc(i) == "[" && path.getc(i + 2) == "]" && path.getc(i + 1) >= "0"
          && path.getc(i + 1) <= "9")
        index.push_back(path.getc(i + 1) - "0");
    if ((IS_TAG || IS_SF) && slice >= 0 && index.size() >= 2) begin
      bank = index[index.size()-1];
      blr_tb_pkg::shadow_register(IS_TAG ? 0 : 1, slice, bank, path);
    end
    if (IS_DATA && slice >= 0 && index.size() >= 3) begin
      bank  = index[index.size()-2];
      group = index[index.size()-1];
      blr_tb_pkg::shadow_register(2 + group, slice, bank, path);
    end
  end

  if (IS_TAG) begin : g_tag
    always @(posedge clk_i)
      if (slice >= 0 && req_i === 1'b1 && we_i === 1'b1)
        blr_tb_pkg::tag_shadow_write(slice, bank, int'(addr_i), tag_row_t'(wdata_i));
  end

  if (IS_SF) begin : g_sf
    always @(posedge clk_i)
      if (slice >= 0 && req_i === 1'b1 && we_i === 1'b1)
        blr_tb_pkg::sf_shadow_write(slice, bank, int'(addr_i), sf_row_t'(wdata_i));
  end

  if (IS_DATA) begin : g_data
    always @(posedge clk_i)
      if (group >= 0 && req_i === 1'b1 && we_i === 1'b1)
        blr_tb_pkg::data_shadow_write(slice, bank, group, int'(addr_i), LINE_CW'(wdata_i));
    always @(posedge clk_i)
      if (group >= 0 && req_i === 1'b1 && we_i === 1'b0) blr_tb_pkg::data_read_seen(slice, bank, group, int'(addr_i));
  end

endmodule
