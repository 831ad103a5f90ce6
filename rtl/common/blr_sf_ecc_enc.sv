// =============================================================================
// blr_sf_ecc_enc.sv : Snoop-filter entry SECDED encoder
// =============================================================================

module blr_sf_ecc_enc (
    input  blr_pkg::sf_entry_t entry_i,
    output blr_pkg::sf_cw_t    codeword_o
);

  if (blr_pkg::SF_CW != blr_pkg::SF_ENTRY_W + blr_pkg::SF_ECC_W) begin : g_bad_width
    $error("blr_sf_ecc_enc: codeword width does not match the package");
  end

  blr_secded_enc #(
      .DATA_W(blr_pkg::SF_ENTRY_W)
  ) u_enc (
      .data_i    (entry_i),
      .codeword_o(codeword_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (codeword_o[blr_pkg::SF_ENTRY_W-1:0] == entry_i)
    else $error("%m: entry bits are not carried through");
  end
`endif

endmodule
