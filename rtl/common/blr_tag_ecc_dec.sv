// =============================================================================
// blr_tag_ecc_dec.sv : Tag entry SECDED decoder, combinational
// =============================================================================

module blr_tag_ecc_dec (
    input  blr_pkg::tag_cw_t                             codeword_i,
    output blr_pkg::tag_entry_t                          entry_o,
    output logic                                         single_err_o,
    output logic                                         double_err_o,
    output logic                [blr_pkg::TAG_ECC_W-1:0] syndrome_o
);

  blr_secded_dec #(
      .DATA_W(blr_pkg::TAG_ENTRY_W)
  ) u_dec (
      .codeword_i  (codeword_i),
      .data_o      (entry_o),
      .single_err_o(single_err_o),
      .double_err_o(double_err_o),
      .syndrome_o  (syndrome_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (!(single_err_o && double_err_o))
    else $error("%m: single and double error flagged together");
  end
`endif

endmodule
