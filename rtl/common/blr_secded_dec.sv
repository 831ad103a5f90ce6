// =============================================================================
// blr_secded_dec.sv : Hsiao SECDED decoder, combinational
// =============================================================================

module blr_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = blr_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] codeword_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               single_err_o,
    output logic               double_err_o,
    output logic [CHECK_W-1:0] syndrome_o
);

  localparam blr_secded_pkg::column_table_t Columns = blr_secded_pkg::secded_columns(CHECK_W);
  localparam int unsigned RowIndexW = $clog2(blr_secded_pkg::MAX_CHECK_W);

  if (CHECK_W > blr_secded_pkg::MAX_CHECK_W) begin : g_too_wide
    $error("blr_secded_dec: DATA_W %0d needs more check bits than the table holds", DATA_W);
  end

  function automatic logic [DATA_W-1:0] row_mask(input logic [RowIndexW-1:0] row);
    logic [DATA_W-1:0] mask;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      mask[index] = Columns[index][row];
    end
    return mask;
  endfunction

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] syndrome;

  assign data  = codeword_i[DATA_W-1:0];
  assign check = codeword_i[CODE_W-1:DATA_W];

  for (genvar k = 0; k < CHECK_W; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] RowMask = row_mask(RowIndexW'(k));
    assign syndrome[k] = ^(data & RowMask) ^ check[k];
  end

  // ===========================================================================
  // Correction
  // ===========================================================================
  logic [ DATA_W-1:0] flip;
  logic [CHECK_W-1:0] check_hit;

  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [CHECK_W-1:0] Column = Columns[i][CHECK_W-1:0];
    assign flip[i] = syndrome == Column;
  end

  for (genvar k = 0; k < CHECK_W; k++) begin : g_check_hit
    assign check_hit[k] = syndrome == CHECK_W'(1 << k);
  end

  // A nonzero syndrome that matches no column is uncorrectable. Even
  // weight means two flips, odd weight three or more.
  assign data_o       = data ^ flip;
  assign single_err_o = |flip || |check_hit;
  assign double_err_o = |syndrome && !single_err_o;
  assign syndrome_o   = syndrome;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final ((flip & (flip - 1'b1)) == '0)
    else $error("%m: syndrome matches more than one column");
    assert final (!(single_err_o && double_err_o))
    else $error("%m: single and double error flagged together");
  end
`endif

endmodule
