// =============================================================================
// blr_secded72_dec.sv : (72,64) granule decoder with poison
// =============================================================================

module blr_secded72_dec (
    input  logic [            blr_pkg::GRAN_CW-1:0] codeword_i,
    output logic [             blr_pkg::GRAN_W-1:0] data_o,
    output logic                                    corrected_o,
    output logic                                    uncorrectable_o,
    output logic                                    poison_o,
    output logic [blr_secded_pkg::GRAN_CHECK_W-1:0] syndrome_o
);

  localparam int unsigned DataW = blr_pkg::GRAN_W;
  localparam int unsigned CheckW = blr_pkg::GRAN_CW - blr_pkg::GRAN_W;

  if (CheckW != blr_secded_pkg::GRAN_CHECK_W) begin : g_bad_width
    $error("blr_secded72_dec: granule check width %0d is not 8", CheckW);
  end

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic              single_err;
  logic              double_err;
  logic [CheckW-1:0] syndrome;

  blr_secded_dec #(
      .DATA_W(DataW)
  ) u_dec (
      .codeword_i  (codeword_i),
      .data_o      (data_o),
      .single_err_o(single_err),
      .double_err_o(double_err),
      .syndrome_o  (syndrome)
  );

  // The poison syndrome matches no column, so the base decoder calls it
  // uncorrectable and passes the data bits through unchanged. A poisoned
  // granule with one more flipped bit reads as uncorrectable, not poison.
  assign poison_o        = syndrome == blr_secded_pkg::POISON_SYNDROME;
  assign corrected_o     = single_err;
  assign uncorrectable_o = double_err && !poison_o;
  assign syndrome_o      = syndrome;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (!(poison_o && (single_err || !double_err)))
    else $error("%m: poison syndrome decoded as a column");
    assert final ($countones({corrected_o, uncorrectable_o, poison_o}) <= 1)
    else $error("%m: more than one outcome flagged");
  end
`endif

endmodule
