// =============================================================================
// blr_dbuf_bank.sv : one parity bank of the data buffer
// =============================================================================

`include "blr_assert.svh"

module blr_dbuf_bank
  import blr_pkg::*;
#(
    parameter  int unsigned LINES    = HOME_IDS / 2,
    parameter  int unsigned CLIENTS  = 3,
    parameter  int unsigned CLEARS   = 2,
    localparam int unsigned ROW_ID_W = $clog2(LINES),
    localparam int unsigned CLIENT_W = $clog2(CLIENTS)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Fill state clear
    input  logic      [    CLEARS-1:0]               clear_i,
    input  logic      [    CLEARS-1:0][ROW_ID_W-1:0] clear_row_i,
    // Write data region, always accepted
    input  logic                                     write_valid_i,
    input  logic      [  ROW_ID_W-1:0]               write_row_i,
    input  logic      [LINE_BYTES-1:0]               write_be_i,
    input  logic      [  GRANULES-1:0]               write_poison_i,
    input  logic      [    LINE_W-1:0]               write_data_i,
    // Fill region, one client per cycle
    input  logic      [   CLIENTS-1:0]               fill_valid_i,
    input  logic      [   CLIENTS-1:0][ROW_ID_W-1:0] fill_row_i,
    input  fill_src_e [   CLIENTS-1:0]               fill_src_i,
    input  logic      [   CLIENTS-1:0][GRANULES-1:0] fill_poison_i,
    input  logic      [   CLIENTS-1:0][  LINE_W-1:0] fill_data_i,
    output logic      [   CLIENTS-1:0]               fill_ready_o,
    // Reads, one client per cycle
    input  logic      [   CLIENTS-1:0]               read_valid_i,
    input  logic      [   CLIENTS-1:0][ROW_ID_W-1:0] read_row_i,
    output logic      [   CLIENTS-1:0]               read_ready_o,
    output logic                                     data_valid_o,
    output logic      [  CLIENT_W-1:0]               data_client_o,
    output logic      [  GRANULES-1:0]               data_poison_o,
    output logic      [    LINE_W-1:0]               data_o
);

  localparam int unsigned RamW = LINE_W + GRANULES;
  localparam int unsigned WriteRamW = LINE_BYTES + RamW;

  typedef logic [ROW_ID_W-1:0] line_row_t;

  // ===========================================================================
  // Fill state
  // ===========================================================================
  // The byte mask of the write region is stored in the write RAM beside its
  // data. write_any_q and write_full_q say whether a line has some or all of
  // its bytes there, which decides the regions a read enables. snoop_q marks
  // a line whose fill region holds snoop data, which array and memory data
  // must not replace.
  logic      [   LINES-1:0]                 write_any_q;
  logic      [   LINES-1:0]                 write_full_q;
  logic      [   LINES-1:0]                 snoop_q;
  logic      [   LINES-1:0]                 line_cleared;

  // ===========================================================================
  // Fill region arbitration
  // ===========================================================================
  logic      [ CLIENTS-1:0]                 fill_grant;
  logic      [CLIENT_W-1:0]                 fill_index;
  logic                                     fill_any;
  line_row_t                                fill_row;
  fill_src_e                                fill_src;
  logic                                     fill_snoop_held;
  logic                                     fill_write;

  blr_rr_arb #(
      .N(CLIENTS)
  ) u_fill_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (fill_valid_i),
      .advance_i    (1'b1),
      .grant_o      (fill_grant),
      .grant_index_o(fill_index),
      .grant_valid_o(fill_any)
  );

  assign fill_ready_o = fill_grant;
  assign fill_row = fill_row_i[fill_index];
  assign fill_src = fill_src_i[fill_index];

  // Snoop data wins over array and memory data in either order. A clear in
  // the same cycle comes first, so the fill lands on an empty line.
  assign fill_snoop_held = snoop_q[fill_row] && !line_cleared[fill_row];
  assign fill_write = fill_any && (fill_src == FILL_SNOOP || !fill_snoop_held);

  // ===========================================================================
  // State update
  // ===========================================================================
  for (genvar line = 0; line < LINES; line++) begin : g_line
    logic clear_here;
    logic write_here;
    logic snoop_here;

    always_comb begin
      clear_here = 1'b0;
      for (int unsigned index = 0; index < CLEARS; index++) begin
        clear_here = clear_here || (clear_i[index] && clear_row_i[index] == line_row_t'(line));
      end
    end

    assign line_cleared[line] = clear_here;
    assign write_here = write_valid_i && write_row_i == line_row_t'(line);
    assign snoop_here = fill_any && fill_src == FILL_SNOOP && fill_row == line_row_t'(line);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_any_q[line]  <= 1'b0;
        write_full_q[line] <= 1'b0;
        snoop_q[line]      <= 1'b0;
      end else begin
        if (write_here) begin
          write_any_q[line]  <= write_be_i != '0;
          write_full_q[line] <= write_be_i == '1;
        end else if (clear_here) begin
          write_any_q[line]  <= 1'b0;
          write_full_q[line] <= 1'b0;
        end
        if (snoop_here) begin
          snoop_q[line] <= 1'b1;
        end else if (clear_here) begin
          snoop_q[line] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Read arbitration
  // ===========================================================================
  // A read waits while its row has a write requested in this cycle, so it
  // sees the write and the RAM never reads and writes one row together.
  logic      [   CLIENTS-1:0] read_request;
  logic      [   CLIENTS-1:0] read_grant;
  logic      [  CLIENT_W-1:0] read_index;
  logic                       read_any;
  line_row_t                  read_row;
  logic      [   CLIENTS-1:0] client_any_bytes;
  logic      [   CLIENTS-1:0] client_all_bytes;
  logic                       read_any_bytes;
  logic                       read_all_bytes;

  always_comb begin
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      read_request[client] = read_valid_i[client] &&
          !(write_valid_i && write_row_i == read_row_i[client]);
      for (int unsigned other = 0; other < CLIENTS; other++) begin
        if (fill_valid_i[other] && fill_row_i[other] == read_row_i[client]) begin
          read_request[client] = 1'b0;
        end
      end
    end
  end

  blr_rr_arb #(
      .N(CLIENTS)
  ) u_read_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (read_request),
      .advance_i    (1'b1),
      .grant_o      (read_grant),
      .grant_index_o(read_index),
      .grant_valid_o(read_any)
  );

  // The region flags are looked up for every client beside the arbiter and
  // picked by its grant. A lookup by the granted row would put a 56-way mux
  // after the arbiter, on the path from the data array's read request into
  // the RAM read enables.
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_bytes
    assign client_any_bytes[client] = write_any_q[read_row_i[client]];
    assign client_all_bytes[client] = write_full_q[read_row_i[client]];
  end

  assign read_ready_o   = read_grant;
  assign read_row       = read_row_i[read_index];
  assign read_any_bytes = (read_grant & client_any_bytes) != '0;
  assign read_all_bytes = (read_grant & client_all_bytes) != '0;

  // ===========================================================================
  // RAMs
  // ===========================================================================
  // Each region is read only when the line has bytes in it
  logic                  write_ram_read;
  logic                  write_ram_valid;
  logic                  fill_ram_valid;
  logic                  fill_ram_read;
  logic [ WriteRamW-1:0] write_ram_data;
  logic [      RamW-1:0] fill_ram_data;
  logic [LINE_BYTES-1:0] write_ram_mask;

  assign write_ram_read = read_any && read_any_bytes;
  assign fill_ram_read  = read_any && !read_all_bytes;
  assign write_ram_mask = write_ram_data[RamW+:LINE_BYTES];

  blr_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(WriteRamW)
  ) u_write_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (write_ram_read),
      .raddr_i (read_row),
      .rvalid_o(write_ram_valid),
      .rdata_o (write_ram_data),
      .we_i    (write_valid_i),
      .waddr_i (write_row_i),
      .wdata_i ({write_be_i, write_poison_i, write_data_i}),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  blr_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(RamW)
  ) u_fill_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (fill_ram_read),
      .raddr_i (read_row),
      .rvalid_o(fill_ram_valid),
      .rdata_o (fill_ram_data),
      .we_i    (fill_write),
      .waddr_i (fill_row),
      .wdata_i ({fill_poison_i[fill_index], fill_data_i[fill_index]}),
      .sleep_i (1'b0),
      .pgate_i (1'b0)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  logic [1:0]               stage_valid_q;
  logic [1:0][CLIENT_W-1:0] stage_client_q;
  logic [1:0]               stage_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], read_any};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_any) begin
      stage_client_q[0] <= read_index;
      stage_any_q[0]    <= read_any_bytes;
    end
    if (stage_valid_q[0]) begin
      stage_client_q[1] <= stage_client_q[0];
      stage_any_q[1]    <= stage_any_q[0];
    end
  end

  // ===========================================================================
  // Merge
  // ===========================================================================
  // A granule is poisoned when a region that supplies any of its bytes has
  // it poisoned.
  logic [LINE_BYTES-1:0] merge_mask;

  // The write RAM was not read for a line without written bytes
  assign merge_mask = stage_any_q[1] ? write_ram_mask : '0;

  for (genvar byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin : g_byte
    assign data_o[byte_index*8+:8] = merge_mask[byte_index] ?
        write_ram_data[byte_index*8+:8] : fill_ram_data[byte_index*8+:8];
  end

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    localparam int unsigned GranuleBytes = LINE_BYTES / GRANULES;
    logic [GranuleBytes-1:0] granule_mask;

    assign granule_mask = merge_mask[granule*GranuleBytes+:GranuleBytes];
    assign data_poison_o[granule] =
        ((granule_mask != '0) && write_ram_data[LINE_W+granule]) ||
        ((granule_mask != '1) && fill_ram_data[LINE_W+granule]);
  end

  assign data_valid_o  = stage_valid_q[1];
  assign data_client_o = stage_client_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT_KNOWN(ClearKnown, clear_i)
  `BLR_ASSERT_KNOWN(WriteKnown, write_valid_i)
  `BLR_ASSERT_KNOWN(FillKnown, fill_valid_i)
  `BLR_ASSERT_KNOWN(ReadKnown, read_valid_i)
  `BLR_ASSERT(OneWriteFlitPerLine,
              write_valid_i |-> !write_any_q[write_row_i] || line_cleared[write_row_i])
  `BLR_ASSERT(RowsInRange, write_valid_i |-> {1'b0, write_row_i} < (ROW_ID_W + 1)'(LINES))
  `BLR_ASSERT(FillSourceLegal, fill_any |-> fill_src != FILL_WRITE)
  `BLR_ASSERT(ReadSkipsWrittenRow, read_any && write_valid_i |-> read_row != write_row_i)
  `BLR_ASSERT(ReadSkipsFilledRow, read_any && fill_write |-> read_row != fill_row)
  `BLR_ASSERT(ReadFlagsOfRow,
              read_any |-> read_any_bytes == write_any_q[read_row] &&
                           read_all_bytes == write_full_q[read_row])
  `BLR_ASSERT(
      RegionsReturn,
      data_valid_o |-> (write_ram_valid || merge_mask == '0) && (fill_ram_valid || merge_mask == '1))
  `BLR_ASSERT(NoStrayReturn, write_ram_valid || fill_ram_valid |-> data_valid_o)
  `BLR_ASSERT(ReturnedMaskMatches, data_valid_o && stage_any_q[1] |-> write_ram_mask != '0)
  `BLR_COVER(FillDroppedBySnoop, fill_any && !fill_write)
  `BLR_COVER(PartialMerge, data_valid_o && merge_mask != '0 && merge_mask != '1)
  `BLR_COVER(ReadHeldByWrite, |(read_valid_i & ~read_request))
  /* verilator lint_on SYNCASYNCNET */

endmodule
