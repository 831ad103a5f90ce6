// =============================================================================
// blr_prio_enc.sv : lowest-set-bit priority encoder
// =============================================================================

module blr_prio_enc #(
    parameter  int unsigned N       = 8,
    parameter  int unsigned GROUP   = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] in_i,
    output logic [      N-1:0] onehot_o,
    output logic [INDEX_W-1:0] index_o,
    output logic               valid_o
);

  localparam int unsigned GroupSize = (GROUP < N) ? GROUP : N;
  localparam int unsigned Groups = (N + GroupSize - 1) / GroupSize;
  localparam int unsigned PaddedW = Groups * GroupSize;

  // Keeps the lowest set bit. The prefix OR is built in log2 steps, so no
  // carry chain runs across the word.
  function automatic logic [PaddedW-1:0] lowest_one(input logic [PaddedW-1:0] value);
    logic [PaddedW-1:0] below;
    below = value << 1;
    for (int unsigned shift = 1; shift < PaddedW; shift <<= 1) begin
      below = below | (below << shift);
    end
    return value & ~below;
  endfunction

  // ===========================================================================
  // Pick within each group, then the lowest group
  // ===========================================================================
  logic [PaddedW-1:0]                padded;
  logic [ Groups-1:0]                group_any;
  logic [ Groups-1:0]                group_pick;
  logic [ Groups-1:0][GroupSize-1:0] member_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  // Padding positions above N are always zero
  logic [PaddedW-1:0]                onehot_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign padded = PaddedW'(in_i);

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_any[g]   = |padded[g*GroupSize+:GroupSize];
    assign member_pick[g] = GroupSize'(lowest_one(PaddedW'(padded[g*GroupSize+:GroupSize])));

    for (genvar m = 0; m < GroupSize; m++) begin : g_member
      assign onehot_padded[g*GroupSize+m] = group_pick[g] && member_pick[g][m];
    end
  end

  assign group_pick = Groups'(lowest_one(PaddedW'(group_any)));
  assign onehot_o   = onehot_padded[N-1:0];
  assign valid_o    = |in_i;

  blr_onehot_to_bin #(
      .N(N)
  ) u_index (
      .onehot_i(onehot_o),
      .bin_o   (index_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final ((onehot_o & (onehot_o - 1'b1)) == '0)
    else $error("%m: output is not one-hot");
    assert final ((onehot_o & ~in_i) == '0)
    else $error("%m: output is not a subset of the input");
    assert final (valid_o == (onehot_o != '0))
    else $error("%m: valid does not match the output");
  end
`endif

endmodule
