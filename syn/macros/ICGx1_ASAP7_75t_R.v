// =============================================================================
// ICGx1_ASAP7_75t_R.v : ASAP7 clock-gate cell port blackbox
// =============================================================================

// Port declarations only, so Verilator lint sees undriven and unused pins.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
