// =============================================================================
// blr_secded72_enc.sv : (72,64) granule encoder with poison
// =============================================================================

module blr_secded72_enc (
    input  logic [ blr_pkg::GRAN_W-1:0] data_i,
    input  logic                        poison_i,
    output logic [blr_pkg::GRAN_CW-1:0] codeword_o
);

  localparam int unsigned DataW = blr_pkg::GRAN_W;
  localparam int unsigned CheckW = blr_pkg::GRAN_CW - blr_pkg::GRAN_W;

  if (CheckW != blr_secded_pkg::GRAN_CHECK_W) begin : g_bad_width
    $error("blr_secded72_enc: granule check width %0d is not 8", CheckW);
  end

  // ===========================================================================
  // Encode, then poison
  // ===========================================================================
  logic [blr_pkg::GRAN_CW-1:0] clean;

  blr_secded_enc #(
      .DATA_W(DataW)
  ) u_enc (
      .data_i    (data_i),
      .codeword_o(clean)
  );

  assign codeword_o = {
    clean[DataW+:CheckW] ^ (poison_i ? blr_secded_pkg::POISON_SYNDROME : '0), clean[DataW-1:0]
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final (codeword_o[DataW-1:0] == data_i)
    else $error("%m: poison changed the data bits");
  end
`endif

endmodule
