// =============================================================================
// icg_cells.v : ASAP7 clock-gate cell for gate-level simulation
// =============================================================================

// Yosys reads no statetable, so the integrated clock gate has no function in
// the Liberty files and is written here from its statetable instead. The
// latch is open while CLK is low and holds ENA or SE (latch_posedge_precontrol).
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg IQ;

  always @*
    if (!CLK) IQ = ENA | SE;

  assign GCLK = CLK & IQ;

endmodule
