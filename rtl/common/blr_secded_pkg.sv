// =============================================================================
// blr_secded_pkg.sv : Hsiao SECDED column table and poison code
// =============================================================================

package blr_secded_pkg;

  // Each importing module uses only some of these items
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Table limits
  // ===========================================================================
  localparam int unsigned MAX_CHECK_W = 10;
  localparam int unsigned MAX_DATA_W = (1 << (MAX_CHECK_W - 1)) - MAX_CHECK_W;

  typedef logic [MAX_CHECK_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] column_table_t;

  // ===========================================================================
  // (72,64) granule poison
  // ===========================================================================
  // Poison inverts check bits 0 to 6, so a clean poisoned granule has syndrome
  // 7'h7f. That weight-7 value is no column of the code (columns have weight
  // 1, 3 or 5) and has odd weight, so no single or double error produces it.
  // Inverting all eight check bits would not work, because every weight-5
  // column is the complement of a weight-3 column and a double error on such
  // a pair gives syndrome 8'hff.
  localparam int unsigned GRAN_CHECK_W = 8;
  localparam logic [GRAN_CHECK_W-1:0] POISON_SYNDROME = 8'h7f;

  // ===========================================================================
  // Data bit columns
  // ===========================================================================
  // Column i of the parity-check matrix for data bit i. Columns are taken in
  // order of weight (3, 5, 7 and so on) and, within a weight, in increasing
  // value. Check bit k has the weight-1 column with only bit k set.
  function automatic column_table_t secded_columns(input int unsigned check_w);
    column_table_t table_out;
    int unsigned   count;
    int unsigned   ones;
    table_out = '0;
    count     = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        ones = 0;
        for (int unsigned position = 0; position < check_w; position++) begin
          ones += (value >> position) & 1;
        end
        if (ones == weight && count < MAX_DATA_W) begin
          table_out[count] = column_t'(value);
          count++;
        end
      end
    end
    return table_out;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
