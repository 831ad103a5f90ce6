// =============================================================================
// fakeram7_256x34.v : ASAP7 fakeram7_256x34 port blackbox
// =============================================================================

// Port declarations only, so Verilator lint sees undriven and unused pins.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeram7_256x34 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [33:0] wd_in,
    output [33:0] rd_out
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
