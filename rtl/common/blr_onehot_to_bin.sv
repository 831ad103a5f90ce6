// =============================================================================
// blr_onehot_to_bin.sv : one-hot to binary index
// =============================================================================

module blr_onehot_to_bin #(
    parameter  int unsigned N     = 8,
    localparam int unsigned BIN_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] onehot_i,
    output logic [BIN_W-1:0] bin_o
);

  // Inputs whose index has bit b set
  function automatic logic [N-1:0] index_mask(input int unsigned bit_position);
    logic [N-1:0] mask;
    for (int unsigned index = 0; index < N; index++) begin
      mask[index] = ((index >> bit_position) & 1) != 0;
    end
    return mask;
  endfunction

  // ===========================================================================
  // Encoder
  // ===========================================================================
  for (genvar b = 0; b < BIN_W; b++) begin : g_bit
    localparam logic [N-1:0] Mask = index_mask(b);
    assign bin_o[b] = |(onehot_i & Mask);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final ((onehot_i & (onehot_i - 1'b1)) == '0)
    else $error("%m: input is not one-hot");
  end
`endif

endmodule
