// =============================================================================
// blr_secded_enc.sv : Hsiao SECDED encoder
// =============================================================================

module blr_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = blr_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] codeword_o
);

  localparam blr_secded_pkg::column_table_t Columns = blr_secded_pkg::secded_columns(CHECK_W);
  localparam int unsigned RowIndexW = $clog2(blr_secded_pkg::MAX_CHECK_W);

  if (CHECK_W > blr_secded_pkg::MAX_CHECK_W) begin : g_too_wide
    $error("blr_secded_enc: DATA_W %0d needs more check bits than the table holds", DATA_W);
  end

  // Data bits covered by check bit k
  function automatic logic [DATA_W-1:0] row_mask(input logic [RowIndexW-1:0] row);
    logic [DATA_W-1:0] mask;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      mask[index] = Columns[index][row];
    end
    return mask;
  endfunction

  // ===========================================================================
  // Check bits
  // ===========================================================================
  logic [CHECK_W-1:0] check;

  for (genvar k = 0; k < CHECK_W; k++) begin : g_check
    localparam logic [DATA_W-1:0] RowMask = row_mask(RowIndexW'(k));
    assign check[k] = ^(data_i & RowMask);
  end

  assign codeword_o = {check, data_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (codeword_o[DATA_W-1:0] == data_i)
    else $error("%m: codeword is not systematic");
  end
`endif

endmodule
