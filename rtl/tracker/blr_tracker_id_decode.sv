// =============================================================================
// blr_tracker_id_decode.sv : home ID to one strobe per node
// =============================================================================

`include "blr_assert.svh"

module blr_tracker_id_decode
  import blr_pkg::*;
#(
    parameter int unsigned N = HOME_IDS
) (
    input  logic                 valid_i,
    input  logic [HOME_ID_W-1:0] id_i,
    output logic [        N-1:0] onehot_o
);

  localparam int unsigned LowW = 3;
  localparam int unsigned HighW = HOME_ID_W - LowW;

  // ===========================================================================
  // Two-level predecode
  // ===========================================================================
  logic [ 2**LowW-1:0] low;
  logic [2**HighW-1:0] high;

  for (genvar i = 0; i < 2 ** LowW; i++) begin : g_low
    assign low[i] = id_i[LowW-1:0] == LowW'(i);
  end

  for (genvar j = 0; j < 2 ** HighW; j++) begin : g_high
    assign high[j] = valid_i && (id_i[HOME_ID_W-1:LowW] == HighW'(j));
  end

  for (genvar k = 0; k < N; k++) begin : g_out
    assign onehot_o[k] = high[k/(2**LowW)] && low[k%(2**LowW)];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef BLR_NO_SVA
  always_comb begin
    assert final ($onehot0(onehot_o))
    else $error("%m: more than one strobe");
    assert final (!valid_i || int'(id_i) >= N || onehot_o[id_i])
    else $error("%m: strobe missing");
  end
`endif

endmodule
