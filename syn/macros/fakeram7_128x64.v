// =============================================================================
// fakeram7_128x64.v : ASAP7 fakeram7_128x64 port blackbox
// =============================================================================

// Port declarations only, so Verilator lint sees undriven and unused pins.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
