// =============================================================================
// fakeram7_64x256.v : ASAP7 fakeram7_64x256 port blackbox
// =============================================================================

// Port declarations only, so Verilator lint sees undriven and unused pins.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
